Maribo-NVMe microarchitecture
=============================

The block is a set of units joined by valid-ready handshakes and a few broadcast vectors. Every unit
runs on the one 575 MHz clock and is reset by the synchronized ``rst_n``. The port payloads are the
packed structs of ``mbo_pkg``, and the top level ``mbo_nvme`` does nothing but wire the units
together, so the unit boundaries below are exactly the module boundaries.

Command path
------------

A BAR0 write to a doorbell enters ``mbo_regs``, which checks it against the queue's existence and
size and stores it in the pending-tail table. The table drains into ``mbo_qctx``, whose SQ pipeline
applies the tail and raises the SQ's ready bit. ``mbo_sq_arb`` picks a ready SQ and sends a claim
to ``mbo_qctx``, which caps it at the tail, the ring end and the next 4 KiB boundary and hands the
result to ``mbo_sq_fetch``. The fetcher reads the entries, returns them in ring order to
``mbo_cmd_parse`` and retires the claim, which advances the consumed head. The parser checks each
entry, allocates a tag, writes the command table, registers the PRPs with ``mbo_prp_walk`` and
releases the command to the command stream or the admin mailbox.

Data and completion path
------------------------

``mbo_rd_mover`` serves released H2D commands in release order. It asks the walker for chunks of at
most 512 bytes, reads them into its reassembly buffer and sends them on the H2D stream.
``mbo_wr_mover`` buffers D2H beats, asks the walker to translate them and writes them to host
memory. ``mbo_cpl`` takes each completion request, drains and closes its tag, reads the consumed
SQ head, posts to the CQ and writes the CQE. The acknowledged CQE is handed to ``mbo_intr``, which
sends the MSI-X message. ``mbo_host_port`` merges every host access onto the AXI4 manager port.
``mbo_ctrl`` owns the firmware control port and the enable, disable and shutdown sequences.

Units
-----

Register and doorbell block
~~~~~~~~~~~~~~~~~~~~~~~~~~~

AW, W and AR each enter a two-entry buffer, so AW and W can arrive in either order, and credit
counters on the response buffers let the block take one write and one read a cycle. Writes pass a
four-stage pipeline. The first stage decodes and applies register writes. CC writes and writes to
the interrupt window wait there until older writes have left the pipeline. The second stage reads
the queue size, the third checks the doorbell, and the fourth stores the value, sets the pending bit
and pushes the response and any error record.

The pending-tail table keeps the newest value and the queue size of every SQ tail and CQ head in two
1R1W RAMs, and the exists and pending bits in flops. The drain is a two-level round robin, with a
register between a first level of 32 entries per group and the arbiter over the groups. The drained
position is registered as a one-hot vector, so the group picks mask it without a decode. A write
that lands on its entry in the drain cycle leaves the entry pending, and the drain sends the older
value.

Queue context store
~~~~~~~~~~~~~~~~~~~

Each side (SQ and CQ) keeps its contexts in one 1R1W RAM. The SQ side holds the base page, size,
tail, fetch pointer, consumed head and bound CQ. The CQ side holds the base page, size, tail, head,
phase, vector and interrupt enable. The valid, failed, deleting and ready bits and the priority class
are flops. The function and queue ID of a queue are derived from its global index with constant
compares, so they are not stored.

Both sides run the same six-stage pipeline without stalls. S0 accepts one operation by fixed
priority and issues the RAM read. S1 receives the RAM data and reads the flags. S2 computes, taking
the context from the youngest of the operations in S3, S4 and S5 that target the same queue, because
the RAM returns old data when a read meets a write. On the SQ side the three queue matches are
compared in S1 against the operations that will stand in S3, S4 and S5 one cycle later, and held in
flops, so S2 only selects. S3 writes the RAM and the flags. Results leave
through output registers four cycles after the accept, in the same cycle as the flag update, so the
arbiter never sees a claim's result beside a stale ready bit. The address of the first claimed entry
is added in two parts, the low page offset in S2 and the upper carry in S3.

Submission arbiter
~~~~~~~~~~~~~~~~~~

Ready SQs are sorted into per-class vectors, a class stage picks the class, and a round-robin pick
runs in groups of 64 with a register before the pick over the groups. Admin SQs go first, round robin
over functions. With CC.AMS = 0 every I/O SQ is placed in one class. With CC.AMS = 1 the urgent class
is strict and high, medium and low share by weight plus one, counted in fetched commands, with each
claim capped at the class's remaining credit and the unused part of a short claim given back. The
arbiter grants at most every other cycle, so the first level always sees the in-flight bits, tag
promises and credits of the previous grant. A ready I/O SQ is granted within NUM_IO − 1 grants to
other I/O SQs under round robin (127 in the PF build, 255 in the SR-IOV build).

Submission fetcher
~~~~~~~~~~~~~~~~~~

A claim with a non-zero count takes the next slot and queues one read, so a claim is never refused.
The slots that share an ID are issued in order, so a two-bit counter per ID finds the slot of an
arriving beat. Beats are written into the 16 KiB single-port fetch buffer, where fills always win.
The head slot drains once all its beats have arrived, two reads per entry, into a small queue to the
parser. The retire leaves with the slot's first entry, before any entry of the slot reaches the
parser. A head read for one of its commands comes later and has lower priority in the context
pipeline, so every CQE reports a head past its own entry. The slot credit returns when the parser
takes the slot's last entry, and an empty claim returns its credit without a slot.

Command parser
~~~~~~~~~~~~~~

An entry passes six stages without a stall, and is accepted only when room in the dispatch queue is
already reserved for it. S0 reads the opcode table, S1 the namespace table and checks FUSE and PSDT,
S2 computes the length and the PRP offsets, S3 adds the PRP1 offset to the length, S4 counts pages
and picks the first failing check, and S5 allocates the tag and writes the command table. The free
counts and the arbiter's entry-done pulse change on the same edge. Tag pools are free-list FIFOs
that hand out never-used tags from a counter first, so no initialization sweep is needed, and the
next free tag of each pool waits in a register so allocation never reads through a FIFO pointer.

Tag ownership is held as two bit arrays of 34 groups of 32. The open bit is set at allocation and
cleared by an owned completion claim, and the out bit is set at release and cleared when the tag is
freed, so FREE, FRONT, BACK and CPL are the four combinations and every port sets or clears one bit.
Each port registers its tag as a group and a member one-hot before it writes. A claim reads one
member of every group into registers, then picks the group and decides ownership a cycle later,
comparing its tag against the two claims ahead of it so that a duplicate is refused. The claim
answer comes three cycles after the claim. The
dispatch stage sends the error record, then the walker registration, then the release, with the
command stream, mailbox and read mover release pushed together so they keep one order. The list path
(a 32-slot free list, a held-entry buffer indexed by list slot, release on the walker's pulse) is
built behind the check that reports list transfers.

Controller
~~~~~~~~~~

CC events enter a FIFO deep enough for every function, and one engine serves them in order. The
engine and the firmware control port share the queue context port through a lock that an enable or
disable holds for its whole sequence, so a firmware create cannot slip in behind a disable. Disable
deletes every queue the block created, SQs first. The shutdown wait runs per function beside the
engine.

PRP walker
~~~~~~~~~~

PRP1 and PRP2 are kept in a single-port RAM, because they change only at registration. The per-tag
chunk state (cursor, end, function, page shift, list flag and list slot) is kept in a 1R1W RAM,
because every chunk request reads and writes it back. The valid bits are flops. A chunk passes a
five-stage pipeline with a bypass, so requests for one tag can follow each other every cycle. The
cursor counts from the base of PRP1's page, which keeps the loop that carries it from one request to
the next to a 10-bit add, a compare and a select. The host address is the page base ORed with the
page offset, so no 64-bit add is needed. Registration takes priority, and the two movers alternate.

Host read mover
~~~~~~~~~~~~~~~

The mover keeps a release FIFO of 64 commands, 48 slots of 512 bytes retired in issue order, an AR
FIFO of 8 and a drain FIFO of 48 commands. The reassembly buffer is built from 1R1W tiles (768 words
of 256 bits), so R beats and the drain never conflict. The drain starts a slot once all of its beats
have arrived and passes them through a dword rotator with a carry register, with the rotation taken
from the first chunk's address. The head slot's entry and the one after it are kept in flops, and
the buffer read address comes from a register, so no 48-way select or add stands in front of the
RAM. A busy bit per tag, set at release and cleared when the command's
last beat leaves, answers the completion engine's close. The mover always asks the walker for one
chunk more than it needs and drops the closed answer, because the release does not carry PRP1.

Host write mover
~~~~~~~~~~~~~~~~

D2H beats enter a buffer of 128 beats in two 1R1W banks by beat parity, so an unaligned chunk reads
two adjacent beats in one cycle and the input never yields. Consecutive beats of one tag form a
run, and a run ends when another tag's beat arrives or when a drain for its tag arrives. A walker
request for at most the buffered bytes of the run is sent once 512 bytes are buffered or the run has
ended, and exactly the returned length is taken. Each write is rotated to the host alignment and
its strobes are set, and it takes the lowest free of 48 IDs. A drain records the tag's runs still in
the buffer and its IDs in flight, and answers when both are empty.

Completion engine
~~~~~~~~~~~~~~~~~

A completion is claimed at the command table, kept in a per-tag context RAM, drained, closed at the
walker and read mover, given its SQ head, and appended to its CQ's list. Every completion passes
through its CQ's list, which is a linked list with head and tail flops per CQ and next links in a
1,088-entry RAM. Each CQ has one post in flight and CQs are served round robin, so a full CQ blocks
only itself until its head doorbell arrives. CQE writes use eight IDs. The retire stage frees the tag
at the parser and the arbiter together and then sends the interrupt event.

The per-tag data-error flags are set from registered reports. Each port decodes its tag once into a
row of 34 and a column of 32, and each flag is set by the AND of its row and column. A clear at the
free wins over a set in the same cycle. The flags are read when a completion is picked for posting,
which follows the drain and the close by many cycles, and the read also checks the registered update
stage, so every error reported before the drain or the close reaches the CQE status.

Interrupt block
~~~~~~~~~~~~~~~

Register window accesses are served one at a time. The MSI-X table is a single-port RAM written by
read-modify-write with byte strobes, with the mask bits and a written bit per entry in flops, so
entries never written read as zero without a sweep after reset. CQE events enter a four-entry FIFO.
The head event is dropped, parked in the PBA or sent. A two-level round-robin pick over the
registered pending and unmasked bits sends parked vectors once they are unmasked. Each message
reserves an ID, an output slot and an error slot before it starts, so its pipeline never stalls.

Host port
~~~~~~~~~

Reads and writes are merged by round-robin arbiters into register slices on the AXI side. A
16-entry FIFO of granted bursts steers W, and a burst's W beats reach the bus only after its AW has
been accepted. R and B are routed by ID range through one register stage. An access of a function
with bus master enable clear is answered inside the block, in cycles with no real beat for that
client, and a real access waits while its ID has a blocked one pending so that responses stay in
order per ID. Each ID tracks up to four real accesses, and a counter per function drives the idle
outputs.

Shared blocks
~~~~~~~~~~~~~

``mbo_fifo`` is a first-word-fall-through FIFO in flops, or in a 1R1W RAM with a three-entry
prefetch stage above 4,096 bits. ``mbo_ram_sp`` and ``mbo_ram_1r1w`` keep arrays up to 4,096 bits in
flops and tile larger ones from ASAP7 fakeram and fakeregfile macros, taking the fewest macros that
pad at most a quarter of the bits. ``mbo_err_merge`` gives every tagless source a two-entry holding
register and drops a tagless record only when that register is full.

Storage
-------

.. list-table::
   :header-rows: 1

   * - array
     - unit
     - size
     - kind
   * - pending-tail values and sizes
     - regs
     - 2 × queues × 16 bits each
     - 1R1W
   * - SQ and CQ contexts
     - qctx
     - one entry per queue
     - 1R1W
   * - fetch buffer
     - sq_fetch
     - 32 × 512 B
     - single-port, fills first
   * - command table
     - cmd_parse
     - 1,088 entries
     - RAM
   * - PRP contexts
     - prp_walk
     - 1,088 entries
     - single-port (PRPs) and 1R1W (chunk state)
   * - reassembly buffer
     - rd_mover
     - 48 × 512 B
     - 1R1W tiles
   * - chunk buffer
     - wr_mover
     - 8 × 512 B
     - two 1R1W banks
   * - completion contexts and CQ links
     - cpl
     - 1,088 entries
     - RAM
   * - MSI-X table
     - intr
     - one entry per vector
     - single-port

Timing rules
------------

Every 64-bit address add is split across two stages or avoided. Selection over more than 64
requesters is a two-level tree with a register between levels. A RAM output passes through no more
than a compare and a select before a flop. Nothing divides, and multiplies are by constants only.

Maribo-NVMe microarchitecture
=============================

The block is a set of units joined by valid-ready handshakes and a few broadcast vectors. Every unit
runs on the one 575 MHz clock and is reset by the synchronized ``rst_n``. The port payloads are the
packed structs of ``mbo_pkg``, and the top level ``mbo_nvme`` does nothing but wire the units
together, so the unit boundaries below are exactly the module boundaries. The PF build
(``mbo_nvme_pf``) has 1 function, 129 queues, 129 vectors and 1,088 tags. The SR-IOV build
(``mbo_nvme_sriov``) has 32 functions, 288 queues, 288 vectors and 1,280 tags.

Command path
------------

A BAR0 write to a doorbell enters ``mbo_regs``, which checks it against the queue's existence and
size and stores it in the pending-tail table. The table drains into ``mbo_qctx``, whose SQ pipeline
applies the tail and raises the SQ's ready bit. ``mbo_sq_arb`` picks a ready SQ and sends a claim
to ``mbo_qctx``, which caps it at the tail, the ring end and the next 4 KiB boundary and hands the
result to ``mbo_sq_fetch``. The fetcher reads the entries, returns them in ring order to
``mbo_cmd_parse``, admin and I/O entries independently, and retires the claim, which advances the consumed head. The parser checks each
entry, allocates a tag, writes the command table, registers the PRPs with ``mbo_prp_walk`` and
releases the command to the command stream or the admin mailbox. A list command is held in the
parser until the walker has read its first group of list entries.

Data and completion path
------------------------

``mbo_rd_mover`` serves released H2D commands in release order. It asks the walker for chunks of at
most 512 bytes, reads them into its reassembly buffer and sends them on the H2D stream.
``mbo_wr_mover`` collects D2H beats per tag, asks the walker to translate them and writes them to
host memory. ``mbo_cpl`` takes each completion request, drains the tag at the write mover, closes it
at the walker and read mover, reads the consumed SQ head, posts to the CQ and writes the CQE. The
acknowledged CQE is handed to ``mbo_intr``, which counts it toward its vector and sends the MSI-X
message when the vector is due. ``mbo_host_port`` merges every host access onto the AXI4 manager
port. ``mbo_ctrl`` owns the firmware control port and the enable, disable, shutdown and
function-level reset sequences.

Function state
--------------

``mbo_ctrl`` broadcasts ``ctrl_all_fn_state``, one ``mbo_fn_state_t`` per function with the bits
``ready``, ``disabling``, ``quiesce`` and ``resetting`` and a 4-bit ``epoch``. A disable clears
``ready``, sets ``disabling`` and advances the epoch in one cycle. Each unit reacts as the table
shows, and most of them report back on an idle vector that the controller waits for before it
finishes the disable.

.. list-table::
   :header-rows: 1

   * - unit
     - reaction to a disable
     - idle output
   * - sq_arb
     - no grant, outstanding count reduced to the entries still to be parsed
     - none
   * - sq_fetch
     - held slots and queued entries marked dropped and their claims retired once read, entries
       stamped with the claim's epoch
     - none
   * - cmd_parse
     - entries discarded, unreleased tags closed, stale mark swept onto released tags
     - ``parse_ctrl_fn_idle``
   * - prp_walk
     - list slots killed, per-tag valid bits swept clear
     - ``walk_ctrl_fn_idle``
   * - cpl
     - completions freed without a CQE, no posts, no CQE event to ``mbo_intr``
     - ``cpl_ctrl_fn_idle``
   * - intr
     - events dropped, counts, timers and pending bits cleared
     - ``intr_ctrl_fn_idle``
   * - host_port
     - none
     - ``hport_ctrl_fn_idle``

The fetcher has no idle output. Entries it still holds for a disabled function are marked dropped,
their claims retire as soon as their reads are back, and the entries are discarded by the parser
whenever they arrive.

Units
-----

Register and doorbell block
~~~~~~~~~~~~~~~~~~~~~~~~~~~

AW, W and AR each enter a two-entry buffer, so AW and W can arrive in either order, and credit
counters on the response buffers let the block take one write and one read a cycle. Writes pass a
four-stage pipeline. The first stage decodes and applies register writes. CC writes and writes to
the interrupt window wait there until older writes have left the pipeline. The second stage reads
the queue size, the third checks the doorbell, and the fourth stores the value, sets the pending bit
and pushes the response and any error record. A write to a function under reset is decoded as a
write to a reserved offset, so it completes with OKAY and changes nothing.

The pending-tail table keeps the newest value and the queue size of every SQ tail and CQ head in two
1R1W RAMs, and the exists and pending bits in flops. Queue sizes from the context store are
registered before they reach the table. The drain is a two-level round robin, with a
register between a first level of 32 entries per group and the arbiter over the groups. The drained
position is registered as a one-hot vector, so the group picks mask it without a decode. A write
that lands on its entry in the drain cycle leaves the entry pending, and the drain sends the older
value. A tagless record that finds the block's record FIFO full is dropped and reported on
``regs_err_drop``, which the error merge adds to the overflow count.

``mbo_regs`` holds the AXI4-Lite buffers, the first write stage and the read stage. The rest of the
block is split by function, with shared offsets, fixed values and decode functions in
``mbo_regs_pkg``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``mbo_regs_file``
     - CC, AQA, ASQ and ACQ per function, the CC field rule, the CC event and the register read
       select
   * - ``mbo_regs_doorbell``
     - write stages 2 to 4, the doorbell existence and value checks, error records and their FIFO
   * - ``mbo_regs_db``
     - pending-tail table and its drain to the queue context store
   * - ``mbo_regs_window``
     - forwarding of one interrupt window access at a time, reads and writes taking turns

Queue context store
~~~~~~~~~~~~~~~~~~~

Each side (SQ and CQ) keeps its contexts in one 1R1W RAM. The SQ side holds the base page, size,
tail, fetch pointer, consumed head and bound CQ. The CQ side holds the base page, size, tail, head,
phase, vector and interrupt enable. The SQ valid, failed and deleting bits, the SQ ready bits and
the priority classes are flops, and so is the CQ valid bit. The function and queue ID of a queue are
derived from its global index with constant compares, so they are not stored.

Each side accepts one operation a cycle by fixed priority.

.. list-table::
   :header-rows: 1

   * - side
     - priority, highest first
   * - SQ
     - finish of a waiting delete, controller create or delete, fetch retire, tail commit,
       completion head read, arbiter claim
   * - CQ
     - controller create or delete, head commit, completion post

The controller has one operation outstanding at a time, so the two sides never answer it together.
The CQ side takes a post whenever neither higher client is present and qualifies it with the post
valid, which the completion engine forms late from the disabling flags. That valid therefore drives
only the stage valid and the RAM read enable, and never the select of the operation fields.

Both sides run the same six-stage pipeline without stalls. S0 issues the RAM read, S1 receives the
data, S2 computes, and S3 writes the RAM and the flags. The RAM returns old data when a read meets a
write, so S2 takes the context from the youngest of the operations in S3, S4 and S5 that target the
same queue. Both sides use the shared ``mbo_qctx_bypass`` module for this. It compares the queue in
S1 against the operations that will stand in S3, S4 and S5 one cycle later and keeps the match bits
in flops, so S2 only selects. Results leave through output registers four cycles after the accept,
in the same cycle as the flag update, so the arbiter never sees a claim's result beside a stale
ready bit. The address of the first claimed entry is added in two parts, the low page offset in S2
and the upper carry in S3. The wrapped consumed head is formed beside the plain sum, and the sign of
the wrapped sum picks between them, so no compare waits for the add.

Each CQ has a four-bit generation in flops beside its valid bit, which a create increments and a
delete leaves unchanged. The generations and the bound CQ of every SQ (flops written at the SQ's
create) go to the command parser, which binds each command to its SQ's CQ and that CQ's generation.
A post compares its generation in S2 like any other context field, so the answer follows the
creates and deletes accepted ahead of it.

An SQ delete sets the deleting bit and finishes once the consumed head reaches the fetch pointer
and no entry of the SQ is left ahead of the parser's queue check, so every fetched entry meets the
deleting bit there and is reported with ``ERR_CMD_SQ_DELETING``. A counter per SQ
(``mbo_qctx_sq_flight``) rises by the count of each claim and falls by one for every entry that the
parser reports on ``parse_qctx_checked_valid``, which it does for each entry in the cycle after its
check. The delete that waits is held in one register, because the controller has one operation
outstanding. A retire that brings the head to the fetch pointer finishes it when the counter is
zero, and otherwise the counter reaching zero sends one finish operation down the pipeline ahead of
every client. A delete of a disabling function does not wait for the counter, because the parser
discards those entries anyway, so the deletes of a disable never wait for entries held behind other
functions. Such entries are still counted when the function is enabled again and the SQ is
created anew, so a flop per SQ notes whether the SQ has claimed any entry since its create. An SQ
that has not is idle whatever its counter holds. Once it has, its own entries reach the parser
after the older ones, because the entries of one SQ are checked in claim order, and it is idle
when the counter is zero. A CQ delete clears the valid bit at once and pulses ``qctx_cpl_cq_deleted_valid`` with the queue, so
the completion engine can discard what it holds for that CQ. Doorbell records from S3 enter a
four-entry FIFO, and a tagless record that finds it full is reported on ``qctx_err_drop``.

Submission arbiter
~~~~~~~~~~~~~~~~~~

The arbiter keeps per function the settings from ``FWC_SET_ARB``, the copy of them in force for the
current round, and a credit for each weighted class. Ready SQs are placed in four class vectors.
Under CC.AMS = 0 every I/O SQ of the function is placed in the urgent vector, which is served
without weights. Under CC.AMS = 1 each SQ goes to the vector of its own class. An SQ is placed
when it is ready, has no claim in flight and its function is ready and not quiescing, disabling or
resetting. The free tags of the pool and the function's outstanding limit hold back every I/O SQ
of the function alike, so they are applied to the function's group picks and not to each SQ,
which keeps the late pool count out of the class choice and the picks.

The pick has two levels with a register between them. The first level runs one
``mbo_rr_arb_core`` per group and class, with groups of up to 64 SQs of one function (two groups
per function in the PF build, one group of 8 in the SR-IOV build). Each pick offers the first
requesting SQ at or past its pointer, wrapping to the lowest one, and also offers the lowest
requesting SQ on its own. The second level picks the function round robin among those with a
waiting admin SQ or I/O group, then the admin SQ of the winning function if it waits, and otherwise
the group ring inside that function. In the SR-IOV build the head of the admin wait list, described
below, goes ahead of that round robin. The pick that granted is advanced a cycle after the grant with
only the winner requesting, so its pointer moves past the granted SQ. The group then sits out the
next grant in that class only.

The group ring keeps, for each class, the group of the class's last grant. It stays on that group
while the group has a requesting SQ at or past its pointer, and otherwise hands over to the next
group with a request, which is served from its lowest SQ. A class is therefore served in the order
of one round robin over every SQ of the function. While the group of the last grant sits out, the
class is not offered at all, because that group's next SQ is not known yet. A function with two
groups therefore gets at most one I/O grant in a class every four cycles, as a function with one
group does.

The class choice, claim sizing, settings and credits of each function are held in
``mbo_sq_arb_class``, and the grant notes, in-flight bits, fetch slot credits and tag promises in
``mbo_sq_arb_claim``. Inside a function the urgent class is strict. The weighted classes are
served in the order high, medium and low while they hold credit, and each claim is charged against
its class's credit in entries. The claim limit is the smallest of ``2^AB``, the unpromised tags of the pool, the
function's room below its outstanding limit and, for a weighted claim, the class's credit. The
unused part of a short claim is given back when the claim is done. A round ends when no class with
a waiting SQ holds credit and no weighted claim of the function is in flight. The arbiter then
copies the stored settings (HPW, MPW, LPW and AB) into the active copy and reloads the credits with
weight plus one, so new settings are taken only at the next round. An SQ that waits only for tags or
for the outstanding limit keeps its class in the round.

In the SR-IOV build a function round robin sits above this order. Each function has a credit of
weight plus one grants a round from ``FWC_SET_FN_ARB``, and admin and I/O grants both spend it. A
function without a candidate is left out of the request, and a new round starts when no function
with work that can be granted has credit. A function with a claim in flight counts as having work,
so a function that waits only for its own claims keeps its credit and the round does not end early. The outstanding
limit masks only the I/O candidates, so a function at its limit is still offered for its admin SQ.
``FWC_SET_FN_ARB`` settings apply at once. The function credits, settings and outstanding counts
are placed in ``mbo_sq_arb_fn``, which only the SR-IOV build instantiates.

The function pick decides the grant late in the cycle, so ``mbo_sq_arb_fn`` registers the grant
and updates the function credits, the claims in flight and both counts in the following cycle. The
next grant comes two cycles after a grant at the earliest, so it still sees every update of the
one before. The room below the outstanding limit adds the registered claim to the count, so the
limit is exact in the cycle between. The class credits of ``mbo_sq_arb_class`` are updated in the
cycle of the grant, from the claim size and class that the first level registered for the
function, and the grant only selects the result. The tag promises of ``mbo_sq_arb_claim`` work the
same way. Each pool adds the claim of the picked function's offer ahead of the grant, and the
grant selects between the counts with and without it, because the grant waits on the function
state inputs.

The outstanding count of a function rises by the claim limit at an I/O grant, falls by the unused
part when the claim is done, falls by one for every entry the parser retires without a tag (a
failed fetch read or a discarded entry), and falls by one when one of its I/O tags is freed with a
clear stale mark. The arbiter holds each free from ``cpl_arb_tag_free`` for two cycles, so that it
meets the parser's answer on ``parse_arb_free_stale``. A second count per function holds its I/O
entries that are claimed and not yet parsed. While the function is disabling or resetting the
outstanding count is loaded with that second count, because the parser frees the tags it still owns
itself, and entries fetched before the disable can still reach the parser after the next enable. A
tag that was still out at the disable carries the stale mark until it is freed, so its free never
comes off the count of a later enable. The bound checker asserts that the count never goes below
zero outside a disable (``a_outstanding_underflow``) and never below the entries still to be parsed
(``a_outstanding_entries``). A limit lowered below the count is legal, so the count may stay above
the limit until commands end, and the checker instead asserts that no I/O grant of the function is
made while its count is at or above the limit (``a_outstanding``). A grant in the first cycle of a
new limit was picked in the cycle before, so it is checked against the old limit.

The function state (``ready``, ``quiesce``, ``disabling`` and ``resetting``) enters the pick only at
the first level, which keeps the state input out of the function pick. The second level still
offers a function in the first cycle of its stop, so no grant is issued in a cycle in which a
function with work stops. That cycle moves no pointer or credit. The bound checker asserts that no
grant goes to a function that is stopped in the grant's cycle (``a_grant_fn_ok``).

The arbiter keeps one fetch slot credit for I/O claims (32 slots) and one for admin claims (4
slots). An admin SQ without an admin credit is left out at the first level, so its function offers
its I/O SQs instead. The I/O credit masks the I/O offers at the second level. In the SR-IOV build
it also masks the I/O work that holds a function round open, so while the I/O slots are all taken
a function with I/O SQs and credit left does not keep the admin SQ of a function with spent credit
waiting. With every I/O slot taken no I/O SQ is offered, so a round can end there only at an admin
grant, and I/O traffic alone keeps its function shares.

In the SR-IOV build the 32 admin SQs share the 4 admin slots through the admin wait list
(``g_admin_wait``), which is held in three parts. The PF build has one admin SQ and no list.

.. list-table:: Admin wait list
   :header-rows: 1

   * - part
     - contents
   * - ``admin_head``
     - one-hot register of the function at the head, zero while the list is empty
   * - ``u_queue``
     - ``mbo_fifo`` of 32 function numbers queued behind the head, in joining order
   * - ``admin_listed``
     - one bit per function on the list, head included

The first level marks an admin SQ as stalled when it could be granted except that no admin credit
is free or the list holds an SQ, and its function is not listed yet. The stalled bits and the
admin requests are registered, and a round robin (``u_join``) takes one stalled function a cycle
onto the list, into the head register if it is empty and into the queue otherwise. The list thus
sees the late pool count only through registers. While the list holds an SQ, ``admin_turn``
(registered with the head) masks every other admin request at the first level and every other
admin candidate at the second, so no other admin SQ is offered. The head leaves at its grant, or
when its registered request shows that it no longer waits, and the queue's oldest entry moves into
the head register at the same clock edge. The bound checker asserts that the three parts agree
(``a_admin_list_state``), that every admin grant goes to the head while the list holds an SQ
(``a_admin_list_head``), and that no admin SQ is granted twice while another function's admin SQ is
listed (``a_admin_list_order``).

The head is passed to ``mbo_sq_arb_fn`` as ``fn_first``. While its function has credit, or when a
round starts, ``fn_first_go`` requests that function alone, so it is granted ahead of the round
robin. That grant spends its credit as any other but leaves the round-robin pointer in place, so
the order of the other functions is kept. A head whose function has spent its credit waits for the
next round and holds the free admin slot meanwhile. Functions on the list keep offering their I/O
SQs, and the list itself never masks an I/O offer.

The admin wait bound of the interface specification (Arbitration) is kept by a hold in
``mbo_sq_arb_fn``, described in the table below. Each function has a count of the grants to other
functions while its registered admin request is set, which is cleared when the request drops. The
count takes the registered grant, so it sees each grant two cycles late, and one more grant can
pass before the hold. Once a count reaches its limit, ``fn_io_hold`` masks the I/O candidates and
the I/O round work of every other function from the next cycle, and ``admin_list_force`` sends
every waiting admin SQ through the wait list, where only the SQs listed ahead are granted.

.. list-table:: Admin wait hold
   :header-rows: 1

   * - register
     - contents
   * - ``weight_part``, ``weight_sum``
     - sum of ``weight + 1`` in groups of four functions, then over all functions (*S*)
   * - ``wait_limit``
     - per function ``S − weight − 3``, the bound less 31 admin grants listed ahead, the late grant
       and one spare
   * - ``wait_count``
     - per function, grants to other functions during the admin wait, saturating
   * - ``held_run``, ``admin_held``
     - cycles in a row of ``fetch_arb_admin_held`` up to 64, and the held admin class with every
       admin slot taken
   * - ``fn_io_hold``
     - per function, I/O held for another function's admin wait

A new weight reaches the limits three cycles after it is written. While ``admin_held`` is set no
count is over its limit, so the I/O of every function goes on while firmware holds the mailbox.
``fetch_arb_admin_held`` is the fetcher's flag that its admin output queue holds an entry and the
parser has no admin room.

A grant needs a free fetch slot of its class and a free claim port, and it is followed by one idle
cycle, so the first level always sees the in-flight bits, tag promises and credits of the previous
grant. The bound checker of the arbiter (assertion ``a_grant_wait``) counts the grants to other SQs
of the same function and class while an SQ is eligible and fails above ``IOQ_PER_FUNC − 1`` (127
in the PF build, 7 in the SR-IOV build).

Submission fetcher
~~~~~~~~~~~~~~~~~~

A claim with a non-zero count takes the next slot of its class and queues one read, so a claim is
never refused. I/O claims take slots 0 to 31 in ring order and read on the fetch ID of the slot
number modulo 8, so each of the 8 fetch IDs carries 4 I/O reads, the most that the host port keeps
outstanding on one ID. Admin claims take slots 32 to 35 in a ring of their own and read on fetch ID
7 (ARID 55), which they share with I/O slots 7, 15, 23 and 31. The slot records the function's
epoch at the claim, and a slot claimed for a function that is not ready or is disabling is marked
dropped at once.

Reads leave the fetcher through three queues. Admin reads wait in a queue of 4 places
(``u_ar_admin``), the reads of I/O slots 7, 15, 23 and 31, which also use ID 7, in a queue of 4
places (``u_ar_shared``), and the reads of IDs 0 to 6 in a queue of 28 places (``u_ar_low``). The
two queues of ID 7 store no ID, because it is the same for all of their reads. The fetcher counts
its reads outstanding on ID 7, from the grant until the last beat is registered, and offers a read
of ID 7 only while that count is below 4. The admin head is offered first, then the I/O head of ID
7, and otherwise the head of ``u_ar_low``. An offer is held with its payload until the host port
takes it, even if another queue becomes eligible in the meantime. Each queue keeps claim order, so
the reads of one class on one ID leave in claim order, while on ID 7 admin reads can pass I/O
reads.

Reads of one ID are answered in the order they were issued. The I/O reads of an ID leave in claim
order, so a two-bit round counter per ID finds the I/O slot of an arriving beat. On ID 7 a bit per
read, queued at the grant (``u_shared``, 4 places), tells whether the next answer belongs to an
admin or an I/O slot, and a counter of its own finds the admin slot. The count of that queue is
the count of reads outstanding on ID 7. Beats are written into the 18 KiB single-port fetch
buffer, where fills always win. The buffer is placed in two RAMs, 16 KiB for the I/O slots in two
256 × 256 macros and 2 KiB for the admin slots in one 64 × 256 macro, because one RAM of 576 lines
would be tiled from nine of the small macro.

A claim for an admin SQ (QID 0) is admin class, every other claim is I/O class. Each class keeps
the slots of its claims in claim order in a 36-place slot list, and its head slot drains once all
its beats have arrived, two reads per entry, into the two-entry output queue of the class. The two
classes take turns at the buffer port entry by entry. The parser reports whether each class has
room (``parse_fetch_io_ready``, ``parse_fetch_admin_ready``), and the fetcher offers the head of a
class only while that class has room, taking turns when both can go. An offer is therefore always
taken, and a class whose parser queue is full never holds entries of the other class. Entries of
one SQ belong to one class, so they still reach the parser in ring order.

A slot is freed when its last entry leaves for the parser. The slots of a class reach the parser in
the ring order of the class, so the freed slot is always the oldest of its class. A class whose
parser queue stays full holds at most its own slots, and the other class keeps its slots turning.
Apart from an offer that the host port has not yet taken, an admin read waits at the head of its
queue only while 4 reads of ID 7 are outstanding. Those reads are answered whether or not the
parser takes their entries, so its wait is bounded by one host read latency. An I/O read of ID 7
at the head of its queue can be passed by at most 4 admin reads, one per admin slot (assertion
``a_admin_passes``). It leaves at the latest when the first admin read that passed it is answered.
Every other read then out on ID 7 has passed it as well, and an admin slot is claimed again only
after its entries have left, so no admin read can be queued at that point. The wait of an I/O read
at the head of its queue is therefore bounded by two host read latencies. Reads of IDs 0 to 6 do
not wait behind ID 7 for room. An offer of ID 7 that the host port has already refused for another
reason (a read blocked at a bus master stop waiting at the head of the blocked queue, for example)
is held until it is taken, and the reads of IDs 0 to 6 wait behind that offer for the same bounded
time. Note that an I/O slot of ID 7 whose read waits still holds the later I/O slots at the drain,
because the I/O class drains in claim order. With 4 admin reads outstanding, 28 I/O reads are at
the host at once and the other 4 follow as the admin reads are answered.

The fetcher registers the rising edge of each function's ``disabling`` bit. That pulse marks every
slot of the function and every entry in the output queues as dropped. An entry that slips past the
mark in the cycle of the start still meets the disabling bit in the parser.

The retire leaves with the slot's first entry, before any entry of the slot reaches the parser. A
head read for one of its commands comes later and has lower priority in the context pipeline, so
every CQE reports a head past its own entry. A failed read is reported once, with the first entry.
The slot credit returns when the slot is freed, and an empty claim returns its credit without a
slot. Credits go back to the arbiter one a cycle for each class, I/O on bit 0 of
``fetch_arb_slot_free`` and admin on bit 1. ``fetch_arb_admin_held`` is set while the admin output
queue holds an entry and ``parse_fetch_admin_ready`` is low, which tells the arbiter's admin wait
hold that the admin class is held downstream and not waiting for reads.

A slot that is marked dropped retires as soon as its read has returned, without waiting for its
turn at the parser, because its entries are discarded anyway. Each slot has a bit that is set at
the claim and cleared by whichever retire leaves first, and the first entry of a slot retires only
while the bit is still set, so every claim retires exactly once. The lowest such slot is picked
each cycle. A first entry is offered only while the retire queue has room, one entry leaves a
cycle, and an early retire never takes the last place of the queue. The deletes of a disable can
then finish while entries of other functions hold the buffer, and the dropped entries still reach
the parser in claim order within their class. Claims of live functions retire in claim order within
each class, so ring order and the consumed head are unchanged for every SQ.

Command parser
~~~~~~~~~~~~~~

An entry passes six stages without a stall, and is accepted only when room in the dispatch queue
of its class is already reserved for it. S0 reads the opcode table, S1 the namespace table and
checks FUSE and PSDT, S2 computes the length and the PRP offsets, S3 adds the PRP1 offset to the length, S4
counts pages, picks the first failing check and applies the discard rule, and S5 allocates the tag
and writes the command table. The table entry also holds the CQ that the entry's SQ is bound to,
looked up in S3, and that CQ's generation, looked up in S4, which the completion engine uses to
post the command's CQE. An entry is discarded when it is marked dropped, when its SQ is not
valid, or when its function is not ready, is disabling or has an epoch other than the entry's.
A discarded entry takes no tag and sends ``ERR_ENTRY_DISCARDED`` without a tag. An entry of a failed
fetch read leaves at S5 without a record, because the fetcher has reported the read.

I/O entries and admin entries wait in two separate six-entry queues (``mbo_cmd_parse_queue``), so
an admin entry for firmware never waits behind I/O entries that the back end is holding. Each queue
has its own head stage (``mbo_cmd_parse_head``), which takes the head through its steps in order:
the error record, the walker registration and the release. The heads share the error stream, the
walker port, the read mover release queue and the tag free queue. Each of these has a turn bit
that passes to the other head whenever a head is served, so a continuous stream of one class never
holds the other back, and a head that loses once is served next. A held list release still goes
first on the error stream, the read mover queue and the free queue. A walker offer stays with its
head until the walker takes it, and the turn moves when it is taken. The walker port goes to the
head whose turn it is whenever both want it, and a turn's head whose function began a disable
registers nothing and keeps the port until it is closed. A tagged head whose function
began a disable after its allocation is never released. Its tag is closed at the pools by the front end, after any
registration already offered to the walker has been taken, because the offer cannot be withdrawn.
A list command whose registration was taken is cancelled through the walker instead.

Entries behind a head are closed without waiting for it. Every slot of a queue registers whether
its tagged entry is of an older epoch than its function, and the lowest such slot other than the
head is drained one a cycle. Its tag goes to a separate two-entry free queue and the slot is marked
dead, so it leaves on its own in one cycle when it reaches the head. The compare is registered, so
a drain never lengthens the head path, and it closes an entry one cycle after its disable at the
earliest. A discarded entry owns no tag and is never drained, so its ``ERR_ENTRY_DISCARDED`` record
keeps its place. The per-function entry count of the parser falls when a tagged entry is retired or
drained and when a discarded entry leaves S5, so a disable waits only for its own tags.

The drain covers the parser only. The disable deletes the function's SQs, and a delete finishes
only when every claim of the SQ has retired (see Queue context store). The fetcher retires the claims of a disabling function
itself (see Submission fetcher), so a claim that sits in the fetch buffer behind held entries of
another function does not hold up the disable.

The command stream and the mailbox each leave through an offer stage (``mbo_cmd_parse_offer``), a
one-entry register slice that takes a new entry only when it is empty. A second entry therefore
never waits behind the offered one, where a disable could no longer withdraw it, and each output
still carries one command every two cycles. The stage keeps the epoch of its entry's release, and
an offered entry whose function begins a disable is counted as handed over at once, so the disable
does not wait for the back end or firmware to take it. Both heads and a held list entry can release
in one cycle as long as they go to different outputs. A command and its read mover release are
pushed together, and one read mover release enters its queue a cycle, so the H2D data order is the
release order. The release waits for the read mover in a single register that takes a new release
when it is empty or when the read mover takes the one it holds, so releases still enter at one a
cycle. A command can be handed over and completed while its release still waits there, and because
nothing waits behind the offered release, the read mover can see that release and hold the close of
its tag.

A list command takes the lowest free of 32 list slots, registers with the walker under that slot and
writes its release into the held-entry RAM at the slot (``mbo_cmd_parse_held``), and its queue
moves on. The held entry keeps the epoch of the command's fetch. The walker later sends a release,
a release with error or a free for the slot, and a free of a slot that was never released is a
cancel. The parser notes the event in flops of the slot, beside the slot's class, direction and
function, so every waiting entry is sorted by the output it needs:

* the mailbox for an admin release or an admin release with error,
* the command stream for an I/O release,
* the error stream for an I/O release with error,
* the free queue for a cancel or a stale entry.

A release with error sends an I/O command to firmware as an error record with its tag
(``ERR_LIST_READ`` or ``ERR_LIST_ENTRY``), which counts as its release, and sends an admin command
to the mailbox with the code in ``check`` and no data path. A cancel closes the tag at the pools.

In each cycle a round robin picks one of these outputs that is empty and has an entry waiting for
it, and a round robin of that output picks the entry. The entry is read from the RAM and goes to
its output in the next cycle. The heads leave the picked output alone in the cycle of the read, so
a held entry still goes out ahead of the head of its own class. An output is picked only while its
stage is empty, so no entry waits on a held output, and a held command stream or mailbox stops only
the list releases of its own class. The command stream and the mailbox each take a held entry at
most every third cycle, because the entry is read only while the offer stage is empty.

Every change of a function's epoch is registered once and sets the stale flag of each slot of that
function, and a slot whose command is already of an older epoch when the walker takes it starts
with the flag set. A stale entry goes to the free queue as soon as the walker has sent its event,
whatever waits before it, and its tag is closed at the pools without a record. The flag lags the
epoch by two cycles, so the entry read back is checked again against the changes since its flag
was read, and a release of an older epoch is never offered. A slot is reused only when the walker
has freed it and its held entry has been read. A head that needs a list slot waits when all 32
slots are in use, which holds up every command of its class behind it.

Tag pools are free-list FIFOs that hand out never-used tags from a counter first, so no
initialization sweep is needed, and the next free tag of each pool waits in a register so allocation
never reads through a FIFO pointer. There is one I/O pool of 1,024 tags. The admin pool has 64 tags
for function 0 in the PF build, and the SR-IOV build has one pool of eight tags per function
(``1024 + 8f`` to ``1031 + 8f``). Frees from the completion engine and from the front end share one
port, and the front end holds the completion engine off for the cycle it frees a tag itself. The
merged free is registered per pool, so the pools and the free counts see it a cycle later.

The admin tag of an entry is picked in S4 from the head of its function's pool and registered for
S5, so the allocation itself reads no mux over the 32 pools. When that pool allocates in S5 or has
an empty head, the pick takes the value the head loads in that cycle instead.

Tag ownership is held as two bit arrays of groups of 32 (34 groups in the PF build, 40 in the SR-IOV
build). The open bit is set at allocation and cleared by an owned completion claim, and the out bit
is set at release and cleared when the tag is freed, so FREE, FRONT, BACK and CPL are the four
combinations and every port sets or clears one bit. Each port registers its tag as a group and a
member one-hot before it writes. The allocation registers its tag first and writes two cycles after
S5. A claim reads one member of every group into registers, then picks the group and decides
ownership a cycle later, comparing its tag against the two claims ahead of it so that a duplicate is
refused. The claim answer comes three cycles after the claim and carries the tag's stale mark.

A third bit array holds the stale mark per tag. After a disable starts, the parser
(``mbo_cmd_parse_sweep``) waits until the function has no front-end tag left and then sweeps every
tag, one a cycle, one function at a time.
An I/O tag's function is read from a 1,024-entry function table (SR-IOV build only), and an admin
tag names its function by its number. The mark is set a cycle later and only on a tag that is still
out, so a tag freed during the sweep is never marked. The mark is cleared when the tag is freed and
again when it is allocated. A completion free also reads the mark of its tag, through the decoded
select of the free port and one register per group, and the answer goes to the arbiter two cycles
after the free. ``parse_ctrl_fn_idle`` is high when the function has no front-end tag, no entry
in the pipeline and no tagged entry in a dispatch queue, no sweep is pending or running for it,
and its disable did not start in this cycle.

Controller
~~~~~~~~~~

The controller keeps one state record per function.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``en``
     - CC.EN as last served
   * - ``ready``, ``disabling``, ``quiesce``, ``resetting``, ``epoch``
     - the broadcast function state
   * - ``flr_pending``
     - a function-level reset request waiting to start
   * - ``rdy``, ``cfs``, ``shst``
     - CSTS
   * - ``shutdown``
     - none, waiting for the firmware acknowledgement, or waiting for idle
   * - ``settle``
     - 3-bit count of cycles since the last disable start or acknowledgement

CC events enter a FIFO of 4 entries in the PF build and 32 in the SR-IOV build, and one engine
serves them in order. The engine and the firmware control port share the
queue context port through a lock. The owner keeps it from its first operation to its release, so a
firmware create cannot slip in behind a disable, and a create checks the function's readiness again
while it holds the lock.

An enable checks CC and AQA, takes the lock and creates the admin CQ and then the admin SQ. A clear
of CC.EN sets ``disabling``, clears ``ready``, advances the epoch and restarts the settle count. A
scan visits one function a cycle over registered copies of the idle inputs. A disabling function is
finished once its settle count has reached seven and all five idle inputs are high, because the
other units see a new disabling bit a few cycles late. The engine then takes the lock, deletes every
queue the block created for the function (SQs first, lowest queue ID first), clears CSTS and the
function flags and sends ``EVT_DISABLED``. The lowest created queue is found in two levels. In
``ENG_SEARCH`` the engine registers the lowest queue of each group of 16 queue IDs, and in
``ENG_SCAN`` it picks the lowest group that has one. ``ENG_SEARCH`` follows the lock and every
delete, and the group register is loaded only there, once the created bits have taken the last
delete. An enable that finds its function still disabling is parked in a one-entry deferred slot,
and later events of that function wait behind it so that they keep their order. The deferred enable
runs once the disable has finished.

A non-zero CC.SHN on a ready function sets ``quiesce`` and SHST = 1 and sends ``EVT_SHUTDOWN_REQ``
with SHN in ``info``. ``FWC_SHUTDOWN_ACK`` moves the function to the idle wait and restarts the
settle count. The scan then waits for a settle count of seven and for the completion engine and the
interrupt block to be idle, sets SHST = 2 and sends ``EVT_SHUTDOWN_DONE``.

A pulse on ``cfg_flr_req`` sets ``flr_pending``. The reset starts when the engine is not working on
the function, and sets ``resetting`` and ``disabling``, clears ``en`` and ``ready``, and advances
the epoch unless a disable is already running. It then runs the disable sequence, and its end sends
``EVT_FLR_DONE`` and pulses ``cfg_flr_done``. CC events of a function under reset are dropped,
because the reset returns CC to zero. The other units return their own per-function settings while
``resetting`` is set.

Controller events never drop. The engine waits until its four-entry record FIFO has room, and the
error merge treats the controller as a source whose records all wait for room.

``mbo_ctrl`` keeps the queue context port lock, the queue operation in flight and the bits of the
queues it created, and instantiates the three parts below. The state enums and the per-function
record are in ``mbo_ctrl_pkg``.

.. list-table::
   :header-rows: 1

   * - module
     - instance
     - contents
   * - ``mbo_ctrl_engine``
     - ``u_engine``
     - CC event FIFO, deferred slot, function scan, queue search, engine state machine, record FIFO
       and ``cfg_flr_done``
   * - ``mbo_ctrl_fn``
     - ``u_fn``
     - per-function state records, CSTS and ``ctrl_all_fn_state``
   * - ``mbo_ctrl_fwc``
     - ``u_fwc``
     - firmware request decode and checks, configuration writes and firmware queue operations

PRP walker
~~~~~~~~~~

PRP1 and PRP2 are kept in a single-port RAM, because they change only at registration. The per-tag
chunk state (cursor, finish position, function, page shift, list flag and list slot) is kept in a
1R1W RAM, because every chunk request reads it and writes it back. The valid bit per tag is a flop.

The walker always accepts a registration from the parser and holds it in a flop, so the
registration enters S0 in the next cycle. A mover request taken in the cycle of that accept is
answered from the tag's earlier state, and a close or stop of the tag in the cycle the registration
is in S0 leaves the tag closed. The parser releases no command ahead of its registration, so no
mover asks for the tag that early.

S0 accepts one operation a cycle. A registration wins, then a step of the disable sweep, which
takes every other cycle while the movers ask, and the two movers alternate when both ask. A mover
request is taken only when the translation queue has room for it and for every request still ahead
of the queue, so the queue never refuses a push. The valid bits of both movers' tags are looked up
before the pick, and only a select of the two follows the request valids, which arrive late.
A write mover request may ask for zero bytes. Its cursor stays, and the answer is ``CHUNK_OK`` with
length 0 for an open tag and ``CHUNK_CLOSED`` otherwise, which tells the write mover whether a held
part may still be written.

The walker has two size parameters, ``NUM_IO_TAGS`` and ``NUM_LIST_SLOTS``. Their defaults are the
package's 1,024 I/O tags and 32 list slots, and the top leaves them there. The per-tag RAMs and
valid bits have one row for each I/O tag and then one for each admin tag of the build, so at the
default count the row is the tag itself. A tag outside those rows answers ``CHUNK_CLOSED``. Every
width and depth derives from the two parameters, so the walker keeps its structure at a reduced
size. Only the unit benches at the layout size and the synthesis of the unit alone for its layout
use one.

S1 takes the state from the registration, from the youngest older write to the same tag in S2, S3
or S4, or from the RAM. S2 advances the cursor and forms the host address, and S3 writes the state
back and builds the response. The cursor counts from the base of PRP1's page, which keeps the loop
from one request to the next to a 10-bit add, a compare and a select. The host address is the page
base ORed with the page offset, so no 64-bit add is needed. A tag that is not valid, a finished
transfer or a disabling function answers ``CHUNK_CLOSED``. A non-list transfer past its second page
answers ``CHUNK_ERROR``.

Responses pass through an eight-entry translation queue (``mbo_prp_walk_queue``) in request order. A
response for a page after PRP1's page of a list transfer waits at the head until its list entry is
in the list cache, and a waiting head holds up the responses of both movers behind it. The entry is
read from the cache, ORed into the address and registered, and the response goes to the mover that
asked.

A completion close clears the tag's valid bit, and so does the stop that the completion engine sends
for an H2D tag when it claims the completion. A request in the same cycle is still served, because
it sampled the bit before the clear. On the first cycle of a disable the walker queues a sweep of
the function in ``mbo_prp_walk_sweep``. The sweep visits every tag in turn and clears the valid bit
of each tag whose function is being swept, so the function's tags stay closed for data after a new
enable. The epoch is not used for this because it wraps. A registration of a disabling function is
stored closed, because the sweep may already have passed its tag. ``walk_ctrl_fn_idle`` is high when
no list slot of the function has a read in flight or is unreleased, no sweep is pending or running
for it, and its disable did not start in this cycle.

List slots
^^^^^^^^^^

``mbo_prp_list`` holds 32 list slots, one per list command, each with three banks of 64 list entries
in the list cache. The cache is three single-port RAMs of 512 lines of 256 bits, one per bank, each
addressed by slot and beat, so each bank has 16 lines per slot. A fill takes the port of its bank first, and a lookup of the same bank
in that cycle waits one cycle, while a lookup of another bank goes ahead. The read issue is
``mbo_prp_list_issue`` and the beat return is ``mbo_prp_list_read``. Their types are in
``mbo_prp_walk_pkg``. A registration reaches the list slots three cycles after the walker takes it,
with the number of list entries the transfer needs. Each registration advances the slot's 4-bit
generation.

Reads are shaped in groups of up to 64 entries that end at the next 512-byte boundary. A slot asks
for a read when it has entries left to fetch, the chain is not pending and its next bank is free, so
a new slot asks for its first three groups at once and a refetch starts as soon as a bank is freed.
A round-robin arbiter picks one slot, and the read passes three stages before it reaches the port.
No other read starts meanwhile, so the slot state seen by the issue stages cannot change under them.
Each read takes the lowest free of IDs 56 to 63 and keeps it until its last beat, so each ID has one
read at a time.

A page is chained when more entries remain than slots are left in it. The chain slot is the last
slot of the page, so only the page's last group can carry the chain pointer. When the walker enters
a chained page whose first group is not the last one, it issues a separate one-beat read of the
chain pointer right after the page's first group. Once the page's last group has been issued and the
chain pointer is known, fetching moves to the next page.

Returning beats are checked one cycle after they arrive. A beat of a killed slot or of an older
generation is dropped there, before it can touch the cache or the slot. A data entry inside the
read's range that is not page aligned is an entry error at that index, a chain pointer with bits 2:0
set is an entry error at the chain's index, and a read that returns other than OKAY is a read error
from its first entry. The slot keeps the earliest error. Lookups at or past the error entry answer
``CHUNK_ERROR``, and no group at or past it is fetched.

A bank is valid once its last beat has arrived without an error, and is freed for the next group
once a lookup has moved past its last entry. The lookup takes the slot state from a register loaded
a cycle earlier. It can only be late by one cycle, which delays a lookup but never serves a refilled
bank. While the lookups are in one bank, the other two hold or fetch the next two groups. A short
group (the first group after a PRP2 offset, the first group of a page reached through a chain
pointer with an offset, or a group of one entry) is therefore followed by a group that was asked
for one group earlier, and the consumer does not wait for it in steady state.

A slot asks for its release when its first group has arrived, unless it is killed or is being killed
or closed in that cycle. When the first group carries the chain pointer, the release waits for the
next group too, because the first group can then hold as little as the chain pointer. An error in
that next group does not hold the release and is reported after it. The release carries an error and
its code when the first group found one. A released slot that finds a later error sends an error
record with the tag (``ERR_LIST_ENTRY`` or ``ERR_LIST_READ``) and a data error to the completion
engine (``DERR_LIST`` or ``DERR_TRANSFER``), both at once, but only after the parser has handed the
command over. The parser passes the tag of every handshake on the command stream and the mailbox to
the walker, and also the tag of an offered command that it counts as handed over at a disable. The
walker registers the tag and compares it against the 32 slots as it does for a close. A
release reaches the port only after the parser's held list and the output's offer stage, and the
back end or firmware can hold that output, so an error found early (a failed or bad chain pointer
read alone right after the first group) would otherwise reach the error stream ahead of its command.
Once the record has left the walker, the slot waits for the error merge to report that the error
port has taken it (``err_walk_taken_valid`` with the tag, compared against the 32 slots like a
close). The merge FIFO can hold the record long after the walker handed it on, and the slot keeps
the close of its tag until then, for a stopped H2D command as for a D2H command.
A close from the completion engine compares its tag against the 32 slots, which is a compare of
registers and not a search of a RAM, and kills and closes the matching slot. The close is taken only
once the slot's list reads have returned, so no list read of a tag is outstanding when its CQE is
written. The compare is registered, and the ready is given only to a close that was already offered
in the previous cycle, so a close takes at least two cycles and no compare sits on the handshake. A
stop kills a released slot of its tag at once, so its lookups answer ``CHUNK_CLOSED`` and it starts
no further list read, while the slot stays allocated until the close. A disabling function kills its
slots, and a slot registered while its function is disabling is kept from the read issue in its
first cycle. A slot is freed, with a pulse to the parser, once it has no read in flight and no
record waiting for the error port, and is closed, was killed before its release, or belongs to a
disabling function. The last case covers a
release that the parser closes because it still waited there at the disable, which gets no close.
Outside a disable a list slot is held from registration to the command's close, so at most 32 list
commands are in flight.

Host read mover
~~~~~~~~~~~~~~~

``mbo_rd_mover`` holds the stop, busy and record bits per tag and answers closes. The rest of the
mover is split into five modules that share the types of ``mbo_rd_mover_pkg``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``mbo_rd_mover_req``
     - release FIFO, chunk requests, requests in flight, drain FIFO
   * - ``mbo_rd_mover_slot``
     - walker answer register and classification, slot table, reassembly buffer, head copy
   * - ``mbo_rd_mover_ar``
     - AR queue of 8 reads with their tags and kill bits
   * - ``mbo_rd_mover_drain``
     - drain of the head slot, command state, read error reports
   * - ``mbo_rd_mover_out``
     - dword rotator, carry register, output FIFO of 4 beats

The mover keeps a release FIFO of 64 commands, 48 slots of 512 bytes retired in issue order, an AR
queue of 8 and a drain FIFO of 48 commands. The reassembly buffer is built from 1R1W tiles (768 words
of 256 bits), so R beats and the drain never conflict. The drain starts a slot once all of its beats
have arrived and passes them through a dword rotator with a carry register, with the rotation taken
from the first chunk's address. The head slot's entry and the one after it are kept in flops, and
the buffer read address comes from a register, so no 48-way select or add stands in front of the
RAM.

The mover asks the walker for one chunk more than the length needs at offset zero and drops the
spare closed answer, because the release does not carry PRP1. It stops asking for a command once the
last chunk or a refusal comes back. A ``CHUNK_ERROR`` answer places a fill entry that finishes the
command with flagged beats to its length. A ``CHUNK_CLOSED`` answer before the last chunk places a
cut entry, which ends the command after the beats already read with a single beat that has
``tuser`` and ``tlast`` set.

The completion engine sends a stop for every H2D tag whose completion it claims, ahead of the drain
and the close. A stop bit per tag is set by the stop and cleared when the tag's close is answered. A
chunk answer for a stopped tag places a cut entry instead of a read. A stopped command sends no
further data. The drain retires each of its remaining slots in one step once the slot's read has
returned, and then sends the cut beat, so only beats that were drained before the stop came are
sent. The stop of the command at the head of the drain FIFO is looked up a cycle ahead, so a command
is loaded only after its head has been present for a cycle. A stop in cycle S kills every queued
read of its tag from cycle S + 1, so the last read address of the tag that can be offered for the
first time is offered in cycle S.

The same stop marks every slot of the tag from cycle S + 1, and the mark is set again at the
allocation of a slot whose tag is already stopped. The host port reads the marks by ID and cancels
a read of a marked slot that is not yet on offer, so a read waiting behind a held AR is not
issued either. Its inside answer only frees the slot.

Reads that wait in the AR queue when their tag is stopped, or when a cut entry of their tag is
placed, are dropped there. Each queue entry keeps its tag, and a stop or a cut compares its tag
against the eight entries and sets their kill bits in the next cycle. A killed entry at the head is
popped without being offered, and its slot is marked done and dropped a cycle later. An entry that
is already offered to the host port stays offered until it is taken, because a valid address may
not be withdrawn. The drain treats a dropped slot like the slots of a stopped command, so a
command cut by the walker ends after the beats of the reads that were issued. The drop costs no
cycle of a tag that is not stopped, so the H2D rate is unchanged.

A busy bit per tag is set at release and cleared when the command's ``tlast`` beat is accepted. The
mover takes one close at a time and answers it only when the tag is not busy, no release of the tag
is offered at its input and no chunk request of the tag is active or in flight, so the completion
engine frees the tag after its ``tlast``. An early completion can overtake its command's release in
the parser. Its close then waits for the release and for the flagged ``tlast`` that ends the
command short, because the stop of the tag is kept until the close is answered and the walker
has already closed the tag.

A read error is reported once per command, with an error record and a data error. A record bit per
tag is set while the record is offered to the error merge and cleared when the merge reports that
the error port has taken it (``err_rd_taken_valid`` with the tag, registered before its decode).
The close of a tag also waits for that bit, so the record reaches the error port ahead of the
command's CQE. While firmware holds ``err_ready`` low, the close of a command with a read error
waits, and every later close waits behind it. Tags at or above a lowered ``NUM_TAGS`` have no record bit and do not wait.

Host write mover
~~~~~~~~~~~~~~~~

D2H beats enter an input register and then one of 32 open-chunk contexts in ``mbo_wr_ctx``. Each
context belongs to one tag and has its own ring of 64 beats (2 KiB) in the chunk buffer, so packets
of up to 32 tags can interleave without splitting a chunk. A beat of a tag that has a context goes
to its ring unless the ring is full, and a beat of a new tag takes a free context. The chunk buffer
is 2,048 beats in two 1R1W banks of 1,024 × 256 bits by beat parity, so an unaligned chunk reads two
adjacent beats in one cycle. Each bank is made of eight RAMs of 128 words, one row of
register-file macros each, and the ring write is registered once more, with its enable decoded per
RAM, before the banks. Context state (tag, function, cursors, flush mark and held part) is held
in flops.

The input beat's match against the 32 context tags is computed in the cycle before the beat reaches
the input register, from the tags as they will be after that cycle's opens and closes. Ring room
and the free context are also taken from registers, so a ring counts as having room while two of
its beats are free and a context that closes is offered to a new tag one cycle later.

A context asks the walker for a chunk once it holds 512 unrequested bytes, and also at the end of
each packet of its tag while it holds any, because only the walker knows whether the tag has sent
its last byte. The walker stops a chunk at the 512-byte block end and at the command's last byte.
An answer that reaches either is written at once, together with any part of the same block held
before it. An answer that reaches neither is held in the context (address, ring position and size)
until the rest of its block has been translated. So a tag's last block is written as soon as its
last packet has arrived, whatever the write-response latency and whenever its drain comes. A
context with short packets therefore asks the walker about once a packet instead of once a block.

A context closes as soon as every one of its beats is in a queued descriptor, with no walker request
in flight and no held part, so a finished tag never keeps a context and a new tag waits neither for
the write IDs nor for the W reads of the old one. A new tag in a closed context starts at the ring
position where the old tag stopped, and the release cursor keeps its beats off the positions still
being read.

A new tag that finds every context open and none flushed starts an eviction. The least recently
written context becomes the victim. It asks the walker for any unrequested bytes and then sends a
zero-byte request (a check). At the same time, every other context that holds a part of a live tag
and has had no ``CHUNK_OK`` answer in the present check period sends a check too. A check period is
4,096 cycles, and every open answer is forgotten at its end, which starts the checks of an
eviction under way again. A ``CHUNK_CLOSED`` answer drops the part and frees the context, which the
new tag then takes. A ``CHUNK_OK`` answer to a check leaves the part held and writes nothing, except
for the victim's check when the contexts have settled in the cycle of its answer: no other context
has a request, a write or a drop left or is closing, and no other request is in flight. The
answer then writes the victim's held part, and the new tag takes the victim in the next cycle, as
the victim closes, without the registered pick of a free context. The victim's check waits until
every other request that can go out has gone, and the walker answers in request order, so the
requests ahead of it have been answered by then. A context that would free itself, such as that of
a tag that has sent its last byte, therefore frees first and takes the new tag, and no live tag is
cut for it. An answer that finds the contexts unsettled leaves the part held, and the victim checks
again. The input is stalled meanwhile, so an eviction takes about one walker round trip. A context
counts as flushed from its flush until it closes or takes another beat of its tag.

The checks cost each context at most one walker request a period. Checking every held part at
every eviction would instead stall the input for up to 32 walker round trips per new tag. Note
that a tag closed for data within 4,096 cycles of its last open answer is not checked again until
the period ends, so an eviction in that time can still cut a live tag while the closed tag keeps
its context.

A request engine in ``mbo_wr_req`` serves the contexts round robin with up to four walker requests
in flight, one per context. The contexts' requests are registered, and a context whose cursor moved
in the last cycle sits out one cycle. A drop or held-part grant is registered as well and reaches
the context one cycle after the grant, with the write position a drop covered, and the context's
request of that cycle is masked. The walker answers in request order, so a four-entry queue
holds the context and cursor of each request. A context's cursor does not move while its request is
in flight. The walker answers without a ready, so a request, a drop or a held-part write starts only
when the eight-entry descriptor queue and the six-entry record queue have room for it and for every
answer still owed. A flush covers the beats present when it was asked for, so a tag that keeps
sending goes back to full chunks. A flushed context asks for its unrequested bytes, writes its held
part alone and closes. Before the held part is written alone, a zero-byte request asks the walker
whether the tag is still open, because a disable closes the tag without waiting for held parts. A
``CHUNK_OK`` answer of zero bytes starts just past the held part, so its descriptor covers exactly
the held part. A context is flushed in two cases:

* a drain for its tag is offered, whether or not a drain slot is free,
* the D2H stream has been idle for 256 cycles.

A context is not flushed by age, so a tag that sends its packets far apart keeps full bursts while
at most 32 tags interleave. Held bytes cannot meet a later command on the same tag, because a tag is
freed only after its drain, and a stale completion after a disable drains its tag too. A part held
for a tag that has been closed for data therefore waits for the tag's drain, for the checks ahead
of an eviction or for the idle flush, which lets it give its record and free its ring when the
stream stops. A ``CHUNK_CLOSED`` answer makes the context drop its held part with the rest of its
beats, with ``ERR_D2H_EXCESS`` when the tag has already reached its last byte and
``ERR_D2H_CLOSED`` otherwise. The context moves its cursor back to
the start of the held part, so the drop releases the held beats too. Beats that arrive after the tag's
last chunk are dropped with ``ERR_D2H_EXCESS``. A ``CHUNK_ERROR`` answer drops the beats without a
record, and the held part of that context is written ahead of the drop, because a drop releases
the ring up to its end. Bytes past the length are reported once per tag until its drain finishes,
because packets that arrive after the close of its context open a new one, whose ``CHUNK_CLOSED``
answer then gives no second record.

Each write takes the lowest free of 48 IDs, goes out as an AW and a queued descriptor, and is
rotated to the host alignment with its strobes set in ``mbo_wr_align``. The W reader picks a beat
pair and registers its row address and read enable next to the RAM that holds it, so the banks are
read one cycle after the pick and the address add does not drive the macro pins. The pair is
ordered in the next stage and rotated into an eight-beat output queue, whose credit counts the
three stages in flight, so the reader sustains one beat a cycle. Ring beats are released at the
pick of a descriptor's last beat, which is safe because ring room is taken from registers and a
released beat cannot be written again before it has been read. Write responses and error records
are kept in ``mbo_wr_resp``. A write that returns an error is reported with an error record and a
data error, and its ID is freed once both are taken.

Drain tracking sits in ``mbo_wr_drain``, which has 16 drain slots, as many as the completion
engine keeps drains outstanding. No context waits for a drain slot. A drain waits while a beat of
its tag sits in the input register. When it is accepted, its slot takes a snapshot of the contexts that hold the tag and the write IDs in flight for it, adds IDs
the tag takes later, and answers when both sets are empty. A closed context's last descriptors can
still wait in the queue without an ID, so the slot also notes the count of pushed descriptors at
its accept and at the close of each of its contexts, and answers only once that many descriptors
have taken a write ID.

A drain also waits for the error port to take the tagged records of its tag (``ERR_DATA_WRITE``
and ``ERR_D2H_EXCESS``), so that no such record reaches firmware after the CQE of its command. The
records reach the port in the order they leave the write mover's output register, and the excess
records also leave the request engine's six-entry queue in order. The drain therefore counts the
tagged records sent, the records taken (the merge's ``taken_valid`` pulse for its source,
registered), the excess records queued and the excess records sent. Each slot keeps a mark on the
sent count and one on the excess count, and its records are followed as below:

* a record of its tag that is sent moves the sent mark just past it,
* an excess record of its tag that is queued moves the excess mark just past it,
* a B error record is covered by its write ID, which the slot holds until the record has been
  loaded into the output register,
* a registered flag covers a record of its tag that waits in the output register.

The slot answers once the taken count has reached its sent mark, the excess sent count has reached
its excess mark, and the flag is clear. A slot cannot tell which records were its own before its
accept, so when its tag has had a record since its last drain it starts with its marks at the
present counts. It then also waits for the records of other tags that were already sent or queued,
at most the 32 entries of the merge FIFO and the six of the queue. The data errors and B records of
the 48 write IDs are picked round robin, and the output register alternates between a B record and
a queued record when both wait, so a drain never waits without bound on the records of other tags.
While firmware holds the port, only the drains of tags with records wait. The mark of a tag is
cleared in the cycle its drain is answered, also when a record of the tag arrives in that cycle, so
the tag's next drain waits only if a record comes after it. Beats that arrive after a tag's drain
was accepted can still make an ``ERR_D2H_EXCESS`` record, which can then reach the port after the
CQE.

Completion engine
~~~~~~~~~~~~~~~~~

A completion request is accepted only while fewer than 16 accepted completions wait to enter the
drain queue, so every accepted request is claimed at the command table in the next cycle. The
requests of the claims in flight wait in a four-entry queue, and the table answers in claim order
three cycles after the claim. A claim that is not owned retires as ``ERR_CPL_TAG``. At the claim
reply an owned claim writes the per-tag context RAM (status, DW0, DW1, function, epoch, SQ, CID,
bound CQ and its generation, and a stale flag), and an owned claim of an H2D command sends a stop of
its tag to the walker and the read mover in the next cycle. The stop therefore reaches them five
cycles after the request's handshake on ``cpl_req``, whatever waits in the drain and close queues,
and an early completion ends the tag's chunk translations and data reads before its close arrives.
Every claim reply then enters a 16-entry pending queue, from which owned claims drain at the write
mover with up to 16 drains outstanding and then close at the walker and, once the walker has taken
the close, at the read mover, with up to 16 closes outstanding.

A claim is stale when it carries the stale mark, when its function is disabling, or when its epoch
is not the function's. A stale completion is still drained and closed, because its tag can have H2D
beats queued at the read mover, and the tag is freed only after the close answer has seen their
last beat. After the close the context is read again. A stale completion then retires as
``ERR_CPL_STALE`` without a head read, and any other reads its SQ head from the queue context store
and is appended to the list of the CQ it was bound to at parse. The SQ context is used for the SQ
head only, because the SQ may have been deleted or created again since the command was fetched. A
deleted SQ keeps its last consumed head until it is created again, so the CQE of a command whose SQ
was deleted reports the head at which the delete finished.

Every CQ has a linked list with head and tail flops and next links in a RAM with one entry per tag.
The SQ head read for each queued completion is stored in a second per-tag RAM. A pop reads the link
first and holds off appends for two cycles. A CQ with a non-empty list, no post in flight and not
blocked is eligible. The pick has two levels with a register between them. An ``mbo_rr_arb`` over
groups of 32 CQs (5 groups in the PF build, 9 in the SR-IOV build) chooses a group with an eligible
CQ and registers it, and a round robin with its own pointer per group then picks a CQ of the held
group from the current eligible bits. The group is chosen again after every pick and whenever the
held group has nothing eligible, so a busy group does not hold up the others. Because a picked CQ
is busy until its post returns, its list is posted one completion at a time in list order. The pick
reads the list head, then the context, the SQ head and the data-error flags of the head tag,
substitutes the status of a success that saw a data error, and posts to the CQ context. Up to five posts wait and four are in flight.
The head of the wait queue passes through a skid register before the drop check. Its CQ and
function numbers are decoded into one-hot selects on the way in, so the check is an AND-OR of the
registered selects with the dropping bits of the CQs and the disabling flags of the functions, and
the post valid does not wait for an indexed read. A post that finds the CQ full blocks the CQ until
a head doorbell for it is applied, so a full CQ holds up only itself. CQE writes use eight IDs, and
each 16-byte entry is placed in its half of the beat.

While a function is disabling, its CQs are not posted, a blocked CQ is not retried, post results are
discarded, and every popped completion is freed without a CQE as ``ERR_CPL_STALE``. A CQ delete
records the CQ's list tail at the time of the delete. The completions listed up to that tail skip
their post and retire as ``ERR_CPL_CQ_ABSENT``. Every other post carries the generation of the CQ
that its command was bound to, and the CQ context answers a post whose generation is not the CQ's
own as absent. A completion bound to a deleted CQ therefore never writes a CQE into a CQ created
later with the same ID, and it retires as ``ERR_CPL_CQ_ABSENT`` too. The generation has four bits,
so a completion that stays outstanding across 16 creates of its CQ's ID can be posted to the last of
them. ``mbo_ram_1r1w`` with ``WRITE_STAGE`` set is used for the context RAM, the link RAM and the SQ
head RAM. Their write ports are registered next to the banks because the tail select and the claim
decision would otherwise fan out to every macro, and a read in the next cycle is bypassed from the
registered write.

The retire stage takes CQE retires first, because they hold host write IDs. It frees the tag at the
parser and the arbiter together, hands the CQE to the interrupt block unless the function is
disabling, and sends the error record of the retire. ``ERR_CQE_WRITE`` carries its tag as a tagged
record. ``ERR_CPL_STALE`` and ``ERR_CPL_CQ_ABSENT`` put the tag in the ``tag`` field but leave
``tag_valid`` clear.

The per-tag data-error flags are set from registered reports of the walker and both movers. Each
report is decoded once into a row (34 in the PF build, 40 in the SR-IOV build) and a column of 32,
and each flag is set by the AND of its row and column. A clear at the free wins over a set in the
same cycle. A query also checks the registered update stage, so every error reported before the
drain or the close reaches the CQE status. ``cpl_ctrl_fn_idle`` is high when no completion of the
function is outside its CQ lists and none of its CQs is still moving completions, so completions
parked on a full CQ do not hold the function busy.

``mbo_cpl`` holds the acceptance credit, the claim, the pending queue, the stop pulse, the context
RAM and the idle count, and instantiates the other parts of the engine. The types they exchange are
in ``mbo_cpl_pkg``.

.. list-table::
   :header-rows: 1

   * - module
     - instance
     - contents
   * - ``mbo_cpl_close``
     - ``u_close``
     - drain queue, drain and close counts, walker and read mover closes
   * - ``mbo_cpl_head``
     - ``u_head``
     - context read after the close, stale check, SQ head read, append register
   * - ``mbo_cpl_derr``
     - ``u_derr``
     - per-tag data-error flags and their query
   * - ``mbo_cpl_cq``
     - ``u_cq``
     - pick pipeline, status substitution, post queues, post result and CQE build
   * - ``mbo_cpl_cq_list``
     - ``u_cq.u_list``
     - per-CQ lists, link RAM, SQ head RAM and the drop tracking of deleted CQs
   * - ``mbo_cpl_cq_pick``
     - ``u_cq.u_pick``
     - eligible bits, busy, blocked and kick flags, two-level pick, pick register
   * - ``mbo_cpl_cq_ids``
     - ``u_cq.u_ids``
     - CQE write IDs, B responses and the CQ side retire register
   * - ``mbo_cpl_retire``
     - ``u_retire``
     - retire order, tag free, CQE hand-over and error records

Interrupt block
~~~~~~~~~~~~~~~

Register window accesses are served one at a time. The MSI-X table is a single-port RAM written by
read-modify-write with byte strobes, with the mask bits and a written bit per entry in flops, so
entries never written read as zero without a sweep after reset. The window uses the RAM only in a
cycle without a message read, and no new message is picked while it waits, so the message pipeline
never stalls.

CQE events enter a four-entry FIFO. The MSI-X enable is sampled with the interrupt enable when the
CQE is acknowledged. An event of a CQ without interrupts, of a function with MSI-X disabled or of a
stopped function (disabling or resetting) is dropped uncounted, and every other event goes to the
coalescer.

``mbo_intr_coalesce`` keeps an 8-bit count and an 8-bit timer per vector in a 1R1W RAM, with a
valid bit per vector in flops. Each operation is a read-modify-write over three stages (S0 reads,
S1 receives the data, S2 computes and writes). An operation on a vector still in S1 or S2 waits
instead of being bypassed. Events and timer steps take turns when both wait. An event makes the
vector due at once when THR and TIME of the function are both zero, when the vector's CD bit is
set, or for vector 0. Otherwise it makes the vector due when the count already equals THR, and else
counts it. A 24-bit prescaler divides the clock into ticks (57,500 cycles after reset). A loaded
tick below twice the vector count is raised to that count, because a sweep takes as many cycles as
there are vectors and up to twice that under event load. Each tick starts a sweep that visits every
vector once, and a visit to a vector with a count either makes it due when its timer equals TIME or
advances the timer. A due vector restarts its count and timer. A stopped function clears its valid bits, which drops its counts and timers at once, and its
operations still in the pipeline write nothing.

A due vector sets its pending bit, which is the PBA bit. A vector is eligible when it is pending and
not masked by its table entry, by INTMS (vectors 0 to 31), by ``cfg_msix_fn_mask`` or by a clear
``cfg_msix_en``, and the eligible bits are registered. Note that every due vector passes through its
pending bit, so a PBA read can show an unmasked vector's bit for the few cycles before its message
is picked. ``mbo_intr_scan`` picks in two levels. It chooses a group of 32 vectors of one function
round robin and holds it while it has work, then picks a vector inside it round robin. Each group
keeps its own pointer in its own ``mbo_rr_arb``, because with one shared pointer two busy groups
that take turns can pass over the same vectors every round. Each message reserves an
ID (56 to 63), an output slot and an error slot before it starts, reads its table entry and clears
the pending bit. The start is also gated by the current stop state of the picked function, because
the registered eligible bits still show the function's pending vectors in the first cycle of its
disable. A vector that becomes due after its message has started sets the pending bit again and
sends a second message, even when its CQE was acknowledged before that message's AW. A stopped
function loses its pending bits, and a resetting one also returns its
table masks, INTMS, CD bits and coalescing settings to their reset values. ``intr_ctrl_fn_idle``
counts queued events and messages in flight per function.

Host port
~~~~~~~~~

The read side serves the read mover (IDs 0 to 47), the fetcher (48 to 55) and the walker (56 to 63),
and the write side serves the write mover, the completion engine and the interrupt block on the same
ranges. Both sides use ``mbo_host_port_addr``, which holds the address grant, the AXI address
register, the per-ID tracker, the per-function count and the response ready. Its grant
(``mbo_host_port_grant``) qualifies each client by its function's bus master enable (registered
once for both sides) and its ID state and picks one round robin. An access of a function with bus master
enable clear is answered inside the block with SLVERR and reported with ``ERR_BME_BLOCKED``. A
real access waits while its ID has a blocked one pending or already has four real accesses, and a
blocked answer waits until its ID has no real access left, so responses stay in order per ID.

No client input reaches a ready output through the 48-way ID decode or the enable select. The read
mover and the write mover offer their addresses through a skid register (``mbo_skid``), so their
ready is a flop and their addresses reach the grant a cycle later. The other four clients are
granted in the cycle they offer, and only the low three bits of their IDs are decoded. For each
client the grant also registers the enable of the offered address, taken from ``cfg_bus_master_en``
a cycle ahead, so the flop holds the value that the registered enables will have. An address that
has waited a cycle is qualified by that flop, which is exact because every client holds its address
until it is taken. A new address is granted only when both the sent and the blocked path have room,
and the grant is sorted into sent and blocked after the select. The ready outputs come from a copy
of the arbiter that keeps its pointer inverted, so synthesis does not merge the two and the load of
the address select stays off the outputs. The rate stays one address a cycle on each channel.

The AXI address register has a queue of held entries behind it that take grants while the offered
address waits for its ready. The read side holds one entry, the write side eight
(``WR_HELD_DEPTH``), and nothing is sent while the queue is full. A held entry is checked against
the enables again when it moves on offer. If its function has lost bus master enable, the access is
cancelled into the blocked path. It leaves the per-ID tracker, counts as a blocked access of its ID
and is answered inside with SLVERR and an ``ERR_BME_BLOCKED`` record. The offered address itself is
always issued, because AXI does not let it be withdrawn, and so is a committed write (see below).
The write side grants no address whose ID already waits in the queue, so a cancel always takes back
the youngest access of its ID. It also blocks a grant only while every held entry is committed,
because a later cancel would put an older write behind that grant in the blocked path, whose
answers follow the order of the dropped bursts.

The read mover marks the IDs of its slots whose tag is stopped (``rd_hport_id_stopped``). A read of
a marked ID is answered inside when it is granted and when it waits in the held entry. It takes no
record, and its beats carry OKAY and zero data, because the mover drops the data of a stopped tag.
The stop is known only after the grant, so a read mover read is granted only when the blocked queue
has room. A function without bus master enable takes precedence, and its read is answered with
SLVERR and a record.

A 16-entry FIFO of granted bursts steers W in grant order, and no W beat waits for an AW handshake.
When the first beat of a sent burst is taken while its AW still waits in the held queue, the AW is
committed. A committed AW is not cancelled and goes on offer whatever its function's enable.
Committed entries are always the oldest held ones, so the address channel keeps a count of them
rather than a flag per entry. A second queue settles every other sent AW in grant order, as issued
when it goes on offer and as cancelled when it leaves the held queue into the blocked path, and a
burst whose AW has settled follows its entry there. The W beats of a cancelled AW are taken from
the client and dropped like those of a blocked one, and its B is answered inside after them. W can
therefore run up to eight bursts ahead of the AW offers. A subordinate that takes an AW only while
WVALID is high stalls the port only when the offered AW and the eight held behind it have all sent
their beats. R and B are routed by ID range through one register stage. RREADY and BREADY are held
high once out of reset. A counter per function of outstanding reads and writes drives
``hport_ctrl_fn_idle``.

Shared blocks
~~~~~~~~~~~~~

``mbo_fifo`` is a first-word-fall-through FIFO in flops, or in a 1R1W RAM with a three-entry
prefetch stage above 4,096 bits. ``mbo_ram_sp`` and ``mbo_ram_1r1w`` keep arrays up to 4,096 bits in
flops and tile larger ones from ASAP7 fakeram and fakeregfile macros, taking the fewest macros that
pad at most a quarter of the bits. A read of the address written in the same cycle returns the old
data. With ``WRITE_STAGE`` set, ``mbo_ram_1r1w`` registers the write next to each group of eight
banks and bypasses it to a read in the next cycle, so the ports behave as without it. ``mbo_rr_arb``
is the round-robin arbiter used throughout, with a pointer that moves past the granted index only
when ``advance`` is set. Its ``LIVE_WIDTH`` parameter gives the number of low positions that can
request, and the pointer bits above them stay at zero so that synthesis removes them. It is a
wrapper of ``mbo_rr_arb_core``, which also tells whether a request at or past the pointer was
granted (``grant_above``) and gives the index of the lowest request (``first_index``) for the group
ring of the submission arbiter. ``mbo_fn_count`` counts work per function for the idle outputs.

``mbo_err_merge`` gives every source a two-entry holding register for tagless records and drops a
tagless record only when that register is full. Tagged records wait for room. Sources in
``NO_DROP_MASK`` (the controller) have all their records treated as tagged. The ``src_drop`` inputs
(``regs_err_drop`` and ``qctx_err_drop``) add records lost inside those units to the sticky 16-bit
overflow count. Each record carries its source index through the output FIFO, and a cycle after the
port takes a record, ``taken_valid`` pulses for its source with the record in ``taken_record``.
The walker and the two movers use the pulse.

Unit handshakes
---------------

.. list-table::
   :header-rows: 1

   * - signal group
     - from
     - to
     - carries
   * - ``regs_qctx_commit``
     - regs
     - qctx
     - drained SQ tail or CQ head
   * - ``arb_qctx_claim``, ``qctx_arb_claim_done``
     - sq_arb, qctx
     - qctx, sq_arb
     - claim with its limit, applied claim with its count
   * - ``qctx_fetch_claim``, ``fetch_qctx_retire``
     - qctx, sq_fetch
     - sq_fetch, qctx
     - claim to read, retire with the failed flag
   * - ``fetch_arb_slot_free``
     - sq_fetch
     - sq_arb
     - one fetch slot credit a pulse, I/O on bit 0 and admin on bit 1
   * - ``fetch_arb_admin_held``
     - sq_fetch
     - sq_arb
     - a fetched admin entry waits and the parser has no admin room
   * - ``fetch_parse_sqe``
     - sq_fetch
     - cmd_parse
     - entry with its epoch and drop mark
   * - ``parse_fetch_io_ready``, ``parse_fetch_admin_ready``
     - cmd_parse
     - sq_fetch
     - room in the parser for an entry of the class
   * - ``parse_arb_entry_done``
     - cmd_parse
     - sq_arb
     - an entry left S5, so its tag promise is dropped
   * - ``parse_qctx_checked_valid``, ``parse_qctx_checked_gq``
     - cmd_parse
     - qctx
     - an entry of the SQ passed the queue check
   * - ``parse_arb_free_stale``
     - cmd_parse
     - sq_arb
     - stale mark of the tag freed by ``cpl_parse_free`` two cycles earlier
   * - ``parse_walk_reg``
     - cmd_parse
     - prp_walk
     - PRPs, length, page size and list slot
   * - ``walk_parse_release``, ``walk_parse_slot_free``
     - prp_walk
     - cmd_parse
     - list release with error and code, slot free
   * - ``parse_rd_release``
     - cmd_parse
     - rd_mover
     - released H2D command
   * - ``rd_walk_req``, ``wr_walk_req``, ``walk_rd_rsp``, ``walk_wr_rsp``
     - movers, prp_walk
     - prp_walk, movers
     - chunk request and its translation
   * - ``cpl_parse_claim``, ``parse_cpl_claim_rsp``
     - cpl, cmd_parse
     - cmd_parse, cpl
     - claim and its answer three cycles later
   * - ``cpl_wr_drain``, ``wr_cpl_drain_done``
     - cpl, wr_mover
     - wr_mover, cpl
     - drain of a tag and its answer
   * - ``cpl_walk_close``, ``cpl_rd_close``, ``rd_cpl_close_done``
     - cpl, rd_mover
     - prp_walk and rd_mover, cpl
     - close of a tag, and the read mover's answer after ``tlast``
   * - ``cpl_walk_stop``, ``cpl_rd_stop``
     - cpl
     - prp_walk, rd_mover
     - stop of an H2D tag a cycle after its claim, a pulse without ready
   * - ``*_cpl_derr``
     - prp_walk, rd_mover, wr_mover
     - cpl
     - data error of a tag
   * - ``err_walk_taken_valid``, ``err_walk_taken``
     - err_merge
     - prp_walk
     - tag of a walker record taken at the error port, a pulse without ready
   * - ``err_rd_taken_valid``, ``err_rd_taken``
     - err_merge
     - rd_mover
     - tag of a read mover record taken at the error port, a pulse without ready
   * - ``err_wr_taken_valid``, ``err_wr_taken``
     - err_merge
     - wr_mover
     - write mover record taken at the error port, a pulse without ready
   * - ``cpl_qctx_head``, ``cpl_qctx_post``
     - cpl
     - qctx
     - SQ head read and CQ post
   * - ``qctx_cpl_cq_head_valid``, ``qctx_cpl_cq_deleted_valid``
     - qctx
     - cpl
     - CQ head applied, CQ deleted
   * - ``cpl_parse_free``, ``cpl_arb_tag_free``
     - cpl
     - cmd_parse, sq_arb
     - freed tag, in the same cycle
   * - ``cpl_intr_cqe``
     - cpl
     - intr
     - acknowledged CQE with its vector
   * - ``ctrl_all_fn_state``, ``ctrl_all_cfg_wr``
     - ctrl
     - every unit
     - function state and firmware settings

Storage
-------

Arrays up to 4,096 bits are kept in flops, and larger ones are tiled from macros by the RAM
wrappers.

.. list-table::
   :header-rows: 1

   * - array
     - unit
     - words × bits, PF
     - words × bits, SR-IOV
     - kind
   * - pending-tail values
     - regs
     - 258 × 16
     - 576 × 16
     - 1R1W
   * - pending-tail sizes
     - regs
     - 258 × 16
     - 576 × 16
     - 1R1W
   * - SQ contexts
     - qctx
     - 129 × 125
     - 288 × 125
     - 1R1W
   * - CQ contexts
     - qctx
     - 129 × 111
     - 288 × 111
     - 1R1W
   * - fetch buffer
     - sq_fetch
     - 512 × 256
     - 512 × 256
     - single-port, fills first
   * - opcode table
     - cmd_parse
     - 512 × 27
     - 512 × 27
     - 1R1W
   * - command table
     - cmd_parse
     - 1,088 × 74
     - 1,280 × 74
     - 1R1W
   * - held list commands
     - cmd_parse
     - 32 × 572
     - 32 × 572
     - 1R1W
   * - I/O tag functions
     - cmd_parse
     - none
     - 1,024 × 5
     - 1R1W
   * - PRP1 and PRP2
     - prp_walk
     - 1,088 × 128
     - 1,280 × 128
     - single-port
   * - chunk state
     - prp_walk
     - 1,088 × 60
     - 1,280 × 60
     - 1R1W
   * - list cache
     - prp_walk
     - 3 × 512 × 256
     - 3 × 512 × 256
     - three single-port banks, fills first
   * - reassembly buffer
     - rd_mover
     - 768 × 256
     - 768 × 256
     - 1R1W tiles
   * - chunk buffer
     - wr_mover
     - 2 × 1,024 × 256
     - 2 × 1,024 × 256
     - two 1R1W banks by beat parity, eight RAMs each
   * - completion contexts
     - cpl
     - 1,088 × 122
     - 1,280 × 122
     - 1R1W, registered write
   * - CQ list links
     - cpl
     - 1,088 × 11
     - 1,280 × 11
     - 1R1W, registered write
   * - SQ heads of listed completions
     - cpl
     - 1,088 × 16
     - 1,280 × 16
     - 1R1W, registered write
   * - MSI-X table
     - intr
     - 129 × 96
     - 288 × 96
     - single-port
   * - coalescing count and timer
     - intr
     - 129 × 16 (flops)
     - 288 × 16
     - 1R1W

Timing rules
------------

Every 64-bit address add is split across two stages or avoided. Selection over more than 64
requesters is a two-level tree with a register between levels. A RAM output passes through no more
than a compare and a select before a flop. Nothing divides, and multiplies are by constants only.

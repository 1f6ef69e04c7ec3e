Verification plan
=================

The top-level testbench drives ``mbo_nvme_pf`` or ``mbo_nvme_sriov`` through its ports only. Models of the outside
devices stand on every port, a host driver plays the NVMe host, and a reference model written from
the Maribo-NVMe interface specification predicts every completion, every host byte and every error
record. Expected values come only from the reference model and from the stimulus, never from the
design. The testbench is plain SystemVerilog classes under Verilator with ``--timing`` and
``--assert``.

Testbench
---------

.. list-table:: Components
   :header-rows: 1

   * - component
     - role
   * - host memory
     - AXI4 subordinate with a sparse byte store, random ready on AR, AW and W, response reordering
       across IDs, beat interleaving, a fixed latency, extra latency on chosen read ranges and
       injected SLVERR or DECERR ranges. When page checking is on, every access outside the
       registered 4 KiB frames (rings, MSI-X window, data and list frames) fails the test.
       Observers see every read at its address handshake, every write when its last W beat is
       taken, and the end of every read. The model notes the first cycle in which each burst's
       first W beat is valid, pairs it with its AW in order, and fails a W burst that starts more
       than eight bursts ahead of the AW offers (``+W_LEAD_LIMIT=<n>`` changes the eight).
   * - BAR driver
     - AXI4-Lite manager for register, doorbell and MSI-X table accesses, blocking or posted.
   * - back end
     - Takes the command stream, serves each command after a random service time, sends D2H
       data in packets of random length that interleave across tags at TLAST (or one command
       at a time), and sends the completion after the last D2H beat or H2D TLAST. A chosen
       command can be completed with an error in the cycle after it is accepted, and its H2D
       beats are then accepted and discarded. A test can hold every completion back and release
       them later in the order they were due, and can limit the tags whose D2H data is under way
       at once (from the start of a tag's first packet to its last beat).
   * - firmware
     - Serves the admin mailbox (queue create and delete through the control port, Identify,
       Get Features, vendor data commands), loads the opcode and namespace tables, drains the
       error stream at a set pace and completes reported I/O commands. It answers every
       ``EVT_SHUTDOWN_REQ`` with ``FWC_SHUTDOWN_ACK`` unless a test holds the acknowledgement back.
   * - MSI-X receiver
     - Logs every write into the MSI-X address window.
   * - host driver
     - Enables the controller, creates I/O queues with real admin commands, writes entries,
       rings tail doorbells at random spacing or once per command, consumes CQEs by phase and
       rings CQ head doorbells. It builds PRP lists in host memory with any PRP1 dword offset,
       any PRP2 qword offset and chained list pages that start at chosen or random qword
       offsets.
   * - reference model
     - Holds the opcode and namespace tables, the queue contexts as the host sees them, the
       parser checks in their order, the PRP address map with list walks, the data-error
       substitution and the list of records that must appear.
   * - scoreboard
     - Compares every observed access, stream beat, mailbox entry, record and CQE with the model.
   * - function map
     - Holds the host memory regions of each function (admin queues, I/O CQs, I/O SQs, data
       frames and MSI-X addresses) and checks the AxUSER function number of every host access
       against the owner of its address. In the SR-IOV tests an access outside every region fails.
   * - arbitration model
     - Logs every fetch read with its function, SQ, class and entry count. It predicts the claim
       sizes of an idle SQ after one tail doorbell, bounds every claim by ``2^AB`` and the class
       weight, tracks outstanding I/O commands per function against the limit, and checks the
       round-robin grant bound from the doorbell write responses and the fetch reads.
   * - interrupt model
     - Predicts, for each vector, when a message is due from the acknowledged CQEs, THR, TIME, the
       tick, the CD bit and the masks, and gives each due a window of cycles. The window of a due
       caused by a CQE opens in the cycle after its write response and closes 16 cycles after it,
       the bound of Message timing in the interface specification. The window of a due by time
       opens TIME ticks after the first CQE and closes one tick, 16 cycles and one vector count
       later, and that of an unmask spans the 10 cycles on either side of the return of the
       unmasking write. Every window
       is widened by the load allowance of that section for the cycles since its due. Every due
       must be answered by a message issued inside its window, and every message must answer a
       due. Two dues can share one message when it lies in both windows.
   * - port assertions
     - Concurrent assertions bound to ``mbo_nvme`` on every port.
   * - load probe
     - Counts, while a test holds its window open, the handshakes of the D2H input and of host AW
       and W, the write mover's writes and full bursts, its waits for a W queue slot or a write
       ID, its walker requests and answers, the reasons an input beat waits, and the evictions
       with their waits. It prints the counts when the window closes. Only ``coal_load`` opens a
       window, and no check reads the counts.

You run one test with ``make tb-test-<name> TB_SEED=<seed>``, adding ``TB_SRIOV=1`` for the SR-IOV
build, and the suite with ``make test``. The suite runner starts up to ``JOBS`` tests at once (the
number of cores by default), keeps one log per test and prints each result as its test finishes.
It starts the tests in order of their durations in ``dv/tests/durations.txt``, longest first, so
the long tests do not end the run alone, and a test missing from that list is placed as if it
took a minute. Each run writes the durations it measured to ``durations.txt`` in its log folder,
and you can copy that file over the list after a full run. A test prints its phases and counts and ends with the harness line ``PASS <test>`` or
``FAIL <test>``. Any error, assertion failure or watchdog expiry fails the test.

Write every increment in ``dv/`` as a statement of its own, never inside an expression or a
declaration's initializer. Verilator 5.052 can compile an increment in an initializer so that a
later loop runs only once, which silently weakens a model scan or a check.

Reference model
---------------

The model keeps one record per submitted entry. When the host writes an entry, the model applies
the parser checks of the specification in their order and predicts the check code, the data
length from the opcode table (BLOCKS, FIXED and DWORDS rules, with the namespace LBA size), the
direction and the host address of every stream byte. Stream byte *s* maps to ``PRP1 + s`` in the
first page and to the next pages after it, for a page size of ``4096 << CC.MPS``. The next page is
PRP2 for a two-page transfer. For a longer one the model walks the list that the host wrote,
from PRP2 to the end of its page, following the last slot as a chain pointer whenever more
entries remain than slots. It stops at the last needed entry, or at a chain pointer with bits 2:0
set, which the walker does not follow. The walk gives the data page of every stream byte, the
32-byte list lines that the walker may read, the first group (the entries up to the first 512-byte
boundary of the list), and every list error of the command. A group is the run of entries between
two 512-byte boundaries of a list page. When an injected read error covers any 32-byte line of a
group, the group fails from its first entry, because a failed read of the group fails all of it. A
data entry that is not page aligned, and a chain pointer that is not qword aligned, fail from their
own slot when their line is read intact. The list pages behind a chain pointer that cannot be read
are never reached. The earliest failed slot decides the outcome of the data, and every page from
the one it names onward moves no data.

The record carries the list error that the walker found first, and that need not be the earliest
in the list, because list reads return in any order. For each list error the scoreboard notes the
cycles of the first and last R beat of the list read that revealed it. A read that fails reveals
the read errors of its group, and a read that returns intact reveals the bad entries on its lines.
A record code, or a mailbox ``check`` code, is accepted when a revealed error of that code was read
no more than 16 cycles (``list_slack``) after the first revealing read had ended. The slack
is there because the specification gives no time from a list read's return to the walker's check.

A failure inside the first group must stop the release. A failure after it can be seen either
way, because the walker can read later groups and the chain before the first group returns, so
the scoreboard takes the outcome from the record. A record for a tag that the back end holds
means after release, and a record for a command not yet released means before it. The firmware
model completes a command from a list record only when the record names an SQ, because a record
sent after release carries SQ 0 and can arrive after the command's completion. Most tests inject
list read errors over whole 512-byte groups, so every list read of the group fails however the
walker splits it. ``list_line_errors`` fails one 32-byte line after the first entry of its
group, so it catches a walker that fails the group from that line.

.. list-table:: Predicted values
   :header-rows: 1

   * - item
     - prediction
   * - CQE DW0, DW1
     - the values the back end or firmware put in the completion request
   * - CQE status
     - the suggested status of a failed check, else the status of the request, else 0x0004 when
       an injected error range meets one of the command's data reads or writes
   * - CQE SQ ID and CID
     - the command's own SQ and CID
   * - CQE SQ head
     - past the command's own entry and not past the tail the host last wrote
   * - CQ slot and phase
     - the next slot of the CQ in posting order, with the phase flipping at each wrap
   * - D2H host bytes
     - ``mbo_d2h_byte()`` of the command's namespace, starting LBA and stream offset, at the
       addresses the PRPs describe
   * - H2D stream bytes
     - the host buffer at submission, and zero with ``tuser`` set from the first chunk whose read
       meets an injected error range. After a list error the bytes ahead of the beat that holds
       the first byte of the failed page are the host's, and ``tuser`` starts on that beat. The
       specification does not define the bytes of the beats from there on, so only their number,
       ``tuser`` on each, ``tkeep`` and ``tlast`` are checked, for admin data to firmware as well.
   * - cut H2D stream of an early completion
     - only bytes already read, each the host's, then exactly one beat with ``tuser`` and
       ``tlast``. The whole data without ``tuser`` is accepted only when every byte had been
       read. No data read of the command may be first offered more than 200 cycles after
       its completion request is accepted. This default only catches reads that ignore the stop.
       The specification's bound of 6 cycles is held by ``early_cpl_stop_bound``,
       ``early_cpl_stop_ar_held``, ``early_cpl_stop_ar_long`` and ``early_cpl_stop_ar_serial``, which set the window to 6. The CQE of the command must come after its cut ``tlast``, so no
       beat leaves under a tag that its CQE has freed.
   * - D2H bytes after a list error
     - none before release, exactly the pages ahead of the failed entry after it
   * - CQE status after a list error
     - the suggested status of the recorded code (0x0004 for ``ERR_LIST_READ``, 0x0013 for
       ``ERR_LIST_ENTRY``) when firmware completes the command before release, else the back-end
       status with 0x0013 in place of success when the recorded error or the earliest failed
       entry is a bad entry, and 0x0004 otherwise. When both of those are read errors and the
       walker also read a bad entry intact, 0x0013 is accepted in place of 0x0004, because the
       specification does not say whether that entry still marks the tag. The reference model
       answers whether a status is allowed, and the scoreboard asks it for every CQE.
   * - error records
     - every ``ERR_CMD_*`` record with its tag, one ``ERR_LIST_*`` record per failed list, every
       data error record, and the doorbell, fetch, bus master and event records the test provokes

Checks
------

.. list-table::
   :header-rows: 1

   * - check
     - how
   * - every entry fetched exactly once
     - Each fetch read must cover posted, unfetched entries of one SQ, inside the ring and one
       4 KiB page, with the bytes the host wrote.
   * - dispatched exactly once under its own CID
     - Each command stream beat and mailbox entry must match one submitted entry, whole SQE,
       length and check code, with a tag of the right pool that no other command owns.
   * - completed exactly once
     - Each CQE must match one outstanding command, and at the end every command that was not lost
       to a fetch error has exactly one CQE, consumed by the host.
   * - no access outside the PRP pages
     - A data read must lie inside the 32-byte lines of its command's bytes, and every strobed
       byte of a data write must be one of its command's bytes with the predicted value. Fetch
       reads must lie in SQ rings, CQE writes in CQ rings and MSI-X writes at a programmed vector
       address. No data moves for a page at or after a failed list entry.
   * - list reads
     - Every line of a list read (IDs 56 to 63) must hold a needed entry of one live command of
       the same function, no read crosses a 512-byte boundary, and none is issued after the
       command's CQE.
   * - CQE after the data
     - When a CQE write arrives, every data write of its command must have its write response and
       every data and list read must have returned. A D2H command must have every byte written
       that the model expects.
   * - tagged records before the CQE
     - A list or data error record must carry a tag that a command still holds, so a record taken
       on the error port after the CQE write of its command fails.
   * - tag reuse after a cut
     - A tag that the back end completed early is not dispatched again before its cut ``tlast``.
   * - MSI-X after an acknowledged CQE
     - A CQE is acknowledged in the cycle of its B handshake, and a message is issued in the first
       cycle its AW request is valid. Every acknowledged CQE gets a deadline, which is 300 cycles
       after its B for a vector that is due at once (vector 0, CD set or THR 0), and
       ``(TIME + 1) × tick + 300`` cycles for a coalescing vector, from the settings the
       firmware model has programmed. The 300 cycles are the testbench's allowance from due to
       AWVALID, looser than the windows of the interrupt model. Each message claims, among the
       unclaimed CQEs of its vector acknowledged before it is issued, the one with the earliest
       deadline, and fails if there is none. A CQE whose deadline passes unclaimed is retired, and it fails
       unless a message of its vector was issued after its B and before the deadline, so a stray
       message long after a merge cannot claim it. At the end of the test the last acknowledged
       CQE of each vector must be followed by a message. A vector can send fewer messages than
       CQEs, because a CQE that arrives while a message is pending shares it. The check never
       requires a message to cover more than its own CQE, because the PBA bit clears on the way
       to the AW port at a cycle that the ports do not show. Where a mask or the threshold fixes
       the count, ``msix_merge_mask`` and ``msix_merge_threshold`` compare the messages with the
       interrupt model one for one. A test that masks a vector tells the scoreboard, and the
       CQEs of a masked vector get their deadline at the unmask. In the coalescing tests the
       interrupt model also checks that every due is answered. A disable drops the function's
       unclaimed CQEs when CSTS.RDY clears. ``+MSIX_LATENCY=<n>`` changes the 300-cycle
       allowance.
   * - CQ not overrun
     - A CQE must not go into a slot that the host has not freed with a head doorbell.
   * - bus master gating
     - No host access of a function while its ``cfg_bus_master_en`` bit is clear, with the
       exceptions of the interface specification. The block registers the input, so a clear
       driven in cycle C is taken as seen in cycle C + 1. An access is issued after the clear
       when its address handshake comes after cycle C and before the bit is set again. The read
       and the write whose address was first offered by cycle C + 1 are the ones on offer. Any
       other read issued after the clear fails the check. Any other write must show begun W
       beats at the ports, that is, its first W beat valid by cycle C + 1 or before its AW was
       first offered. At most one read and nine writes of the function may be issued after one
       clear (``+BME_WRITE_LIMIT=<n>`` changes the nine). A transfer still under way at the
       clear may fail from the first 512-byte chunk that no issued read covers (H2D), or may
       leave bytes unwritten (D2H). It then needs the 0x0004 status and its ``ERR_DATA_READ``
       record, or one ``ERR_DATA_WRITE`` record or more, up to one per block. Note that the
       ports do not show when the block took a beat from its client. A write whose first beat
       was still inside the block at the clear passes only when its beats lead its AW, so a
       design that offers such an AW before the beat reaches the bus would fail the check
       while keeping the rule. A write that the block took and began after the clear passes
       when its beats lead its AW, within the nine. The commit rule itself is checked at the
       host port (see Features against tests).
   * - whole write bursts
     - When a test turns the check on, a D2H command without an error must be written in exactly
       as many bursts as the 512-byte host blocks it touches.
   * - function number
     - The AxUSER of every host access equals the function that owns the address.
   * - disable rule
     - When CSTS.RDY is seen clear, every command of the function with a CQE written counts as
       completed and every other one as lost with its queue. No host access of the function may
       follow until the host sets CC.EN again, a lost command gets no CQE, and its tag is free
       only once the back end or firmware has completed it. Released H2D data of the function is
       expected to be cut short from the moment the CC.EN write is answered. The host driver
       returns the data frames of the lost commands to its pool when CSTS.RDY clears.
   * - hand-over after a disable
     - The disable of a function has begun by its mark, the write response of the CC.EN clear,
       or for a function-level reset the response of the first CC read after the
       ``cfg_flr_req`` pulse that returns the reset value. A command submitted before the mark
       and taken from the command stream or the mailbox after it must have been offered there
       without a break since a cycle no later than the mark. At most one such command is taken
       on each output per disable, and every other command of the function submitted before the
       mark never reaches either output after it. The tag of a command taken after the mark is
       closed for data from the hand-over, so its H2D data is expected cut short.
   * - claim bounds
     - A fetch read takes at most ``2^AB`` entries, never more than 8, and under weighted round
       robin never more than the weight of its class.
   * - end of test
     - ``FWC_READ_STATUS`` shows 1,024 free I/O tags and 64 free admin tags (8 of each function
       in the SR-IOV build), CSTS is ready without
       CFS, every posted entry of a working SQ was fetched, every expected record appeared and no
       other record did. A tagless record can be missing only up to the error overflow count.

.. list-table:: Port assertions
   :header-rows: 1

   * - assertion
     - rule
   * - ``a_<port>_held``, ``a_<port>_stable``
     - valid and payload held until ready, on every valid/ready port
   * - ``a_ready_held``
     - RREADY and BREADY high from the third edge after reset release
   * - ``a_reset_quiet``
     - every valid output low while reset is asserted
   * - ``a_ar_size``, ``a_aw_size``, ``a_ar_aligned``
     - AxSIZE 5, INCR bursts, ARADDR 32-byte aligned
   * - ``a_ar_4k``, ``a_aw_4k``
     - no burst crosses 4 KiB
   * - ``a_ar_data_512``, ``a_aw_data_512``
     - no data burst crosses a 512-byte boundary
   * - ``a_h2d_keep_middle``, ``a_h2d_keep_last``
     - TKEEP all ones except a low mask on TLAST beats
   * - ``a_h2d_same_tid``, ``a_h2d_error_sticky``
     - one TID per command, TUSER held to TLAST once set
   * - ``a_cmd_tag``, ``a_mbx_tag``, ``a_h2d_tid``
     - tags inside their pools
   * - ``a_valid_known``
     - no unknown control output

Tests
-----

Every test checks the scoreboard and the end-of-test conditions above in addition to its own
goal. Priority 1 tests exercise the features of the first release together. Priority 2 tests are
directed at one feature or corner case each.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - priority
     - stimulus
   * - ``first_release_rw``
     - 1
     - 4 KiB and 8 KiB reads and writes over 16 I/O queue pairs with random SQ and CQ sizes
       (one SQ and one CQ of 2 entries), ring wrap, random PRP1 dword offsets within two pages,
       PRP2 as a page, random doorbell spacing, random back-end status on 5 % of commands, and
       backpressure on host AR, AW and W, the command, H2D, mailbox and error streams, with
       reordered and interleaved host responses. Seeds 1, 2 and 3, and seed 4 from random flop
       state.
   * - ``first_release_rw_64k``
     - 1
     - the same with CC.MPS = 4 (64 KiB pages)
   * - ``prp2_page``
     - 2
     - two-page transfers of 512 bytes to 4 KiB with PRP1 a few dwords or blocks before the page
       end, both directions
   * - ``dword_offsets``
     - 2
     - vendor DWORDS commands (H2D 0xC1, D2H 0xC2) and 512-byte block reads and writes at every
       dword offset of a 32-byte line, in mid page and near the page end, with lengths that end
       mid beat
   * - ``db_merge``
     - 2
     - 16 tail doorbells to one SQ back to back, three rounds. Fewer fetch reads than doorbells
   * - ``db_overrun``
     - 2
     - a tail doorbell behind the consumed head while a fetch is held in flight.
       ``ERR_DB_SQ_OVERRUN``, nothing fetched, the SQ works afterwards
   * - ``db_deleted``
     - 2
     - doorbells to a deleted queue pair, to queue IDs above 128, with a value at or above the
       size or with bits 31:16 set, and a CQ head past the tail. ``ERR_DB_DELETED``,
       ``ERR_DB_RANGE``, ``ERR_DB_VALUE``, ``ERR_DB_CQ_OVERRUN``, nothing fetched
   * - ``db_drain_race``
     - 2
     - posted tail doorbells at one per cycle with growing values while the SQ is busy, three
       rounds with wrap. Every entry fetched once and the last tail reached
   * - ``delete_sq_doorbell_race``
     - 2
     - ``FWC_DELETE_SQ`` of an empty SQ and a tail doorbell to it that leaves the tail as it is,
       taken from 4 cycles before to 12 cycles after the delete request. Each case ends with no
       record or with one ``ERR_DB_DELETED``, the SQ is never fetched, and no assertion fires
   * - ``fetch_wrap_4k``
     - 2
     - SQs of 100, 70 and 130 entries so claims meet the ring end and 4 KiB boundaries. No fetch
       crosses either, and each SQ dispatches in ring order
   * - ``fetch_error``
     - 2
     - SLVERR on the fetch of one entry of SQ 2. ``ERR_FETCH_READ``, the entries of that read never
       dispatched or completed, SQ 2 not fetched again, other SQs unaffected
   * - ``fetch_error_decerr``
     - 2
     - ``fetch_error`` with DECERR in place of SLVERR
   * - ``parser_checks``
     - 2
     - one entry per parser check (opcode, FUSE, PSDT, NSID 0, 3 and 17, length over 2 MiB, PRP1
       not dword aligned, PRP2 not page aligned, list PRP2 not qword aligned), first failing check
       precedence, and failing admin entries. Each reported with its tag and completed with the
       suggested status. Three list transfers with PRP2 qword aligned are walked and served.
   * - ``err_burst_slow_fw``
     - 2
     - bursts of unsupported opcodes on 8 SQs with an error stream drained every 60 cycles. One
       CQE per command
   * - ``all_tags``
     - 2
     - 1,088 flushes with a back end that holds them for 25,000 cycles. Exactly 1,024 in the back
       end at once, no free I/O tag, Identify and Get Features still complete
   * - ``admin_data``
     - 2
     - Identify at several PRP1 offsets and vendor H2D and D2H data up to 8 KiB, byte for byte
   * - ``d2h_interleave``
     - 2
     - 112 reads of up to 8 KiB on 8 SQs with D2H packets of 1 to 3 beats interleaved across
       tags
   * - ``d2h_interleave_32_tags``
     - 2
     - 12 rounds of 36 reads of 1 to 12 KiB at random PRP1 dword offsets on 8 to 12 SQs, host
       reads answered in 5 to 40 cycles, and D2H packets of 1 to 4 beats from a back end that
       keeps at most 32 tags with data under way (and reaches 32). Every command of every round is
       written in exactly as many bursts as the 512-byte host blocks it touches
   * - ``cpl_after_last_beat``
     - 2
     - 8 KiB reads with 60 % AW and W backpressure and the completion in the cycle after the last
       D2H beat. Every byte written and acknowledged before its CQE
   * - ``data_errors``
     - 2
     - SLVERR on a data read (H2D ``tuser`` and zero data from the beat that holds the failing
       chunk's first byte, status 0x0004) and on a data write (status 0x0004), and both with a
       failing back-end status that is kept
   * - ``data_errors_decerr``
     - 2
     - ``data_errors`` with DECERR in place of SLVERR
   * - ``data_record_held``
     - 2
     - in both builds, with the error port held and the back end serving each command in one
       cycle: 16 doorbells to queue ID 200, then three 4 KiB reads with SLVERR on a host write and
       three 4 KiB reads whose back end sends two beats past the length, and once these have their
       completion requests taken and 2,000 more cycles have passed, three 4 KiB writes with SLVERR
       on a host read. The reads go first because the completion engine closes tags in order, so a
       held write close would also hold their CQEs. Once every command has its completion request
       taken, 48 more doorbells overflow the stream, and the port is released 2,000 cycles later
       to firmware that takes a record every 20 cycles. Every ``ERR_DATA_READ``, ``ERR_DATA_WRITE`` and
       ``ERR_D2H_EXCESS`` record must name the live command that owns its tag and expects that
       code, and must be taken on the error port before that command's CQE is written. The test
       fails unless a tagless record was dropped and unless, for each of the three codes, at least
       one record was taken after its command's completion request
   * - ``disable_queued_write``
     - 2
     - in both builds, 128 reads of 8 KiB on 8 SQs in D2H packets of up to 16 beats across at
       most 32 tags, with host writes answered 800 to 1,150 cycles after their AW. Once all 48 data
       write IDs are held and at least 6 KiB of whole blocks wait, write responses are held 60
       more cycles and CC.EN is cleared (two rounds, and in the SR-IOV build a third in which
       another function holds most of the IDs). No AW, W beat, write or write response of the
       function may come after the CSTS read that returns RDY 0. At the CC.EN write response all
       48 IDs must be outstanding with at least 4 KiB of whole blocks not yet on AW
   * - ``excess_before_cpl``
     - 2
     - in both builds, 40 D2H reads of 4 bytes to 12 KiB in packets of 1 to 4 beats, 27 of them
       with 1 to 40 beats past their length and the completion right after the last beat, with
       the error port taking one record every 40 cycles. Each stretched command must give exactly
       one ``ERR_D2H_EXCESS`` record, taken before its CQE is first offered on AW, and no excess
       byte may be written. At least one record must be taken after its command's last data write
       response
   * - ``cq_full``
     - 2
     - a CQ of 8 entries shared by two SQs that the host stops consuming, while a third pair
       keeps completing. Exactly 7 CQEs posted, then the parked completions in order of arrival
   * - ``msix_mask``
     - 2
     - a vector masked by its table entry, by ``cfg_msix_fn_mask`` and by INTMS. PBA bit set and
       no message while masked, one message and a clear PBA bit after unmasking, then two CQEs
       on vector 1 answered by one or two messages
   * - ``bme_clear``
     - 2
     - bus mastering cleared on an idle controller, then a tail doorbell. No host access,
       ``ERR_BME_BLOCKED`` and ``ERR_FETCH_READ``, other SQs work once bus mastering is set again
   * - ``bme_clear_queued``
     - 2
     - CC.MPS = 2 and four 16 KiB writes with data reads under way. ARREADY is held low for 100
       cycles, bus mastering is cleared with a read address on offer, and ARREADY rises 20 cycles
       later. Only that address may be issued, the other reads fail inside the block
       (``ERR_BME_BLOCKED``, ``tuser`` from the first chunk not read, status 0x0004). A second
       phase does the same to AWREADY with four 16 KiB reads while W keeps running, so bursts
       begin ahead of the held AWs. The write on offer must be issued, with at most eight more
       whose W beats had begun (the bus master gating check above), and the other writes fail
       inside. At seed 1, 6 begun writes are issued in the PF build and 5 in the SR-IOV build.
       The back end holds the completions until bus mastering is set again
   * - ``shutdown_idle``
     - 2
     - CC.SHN = 01 on an idle controller with the firmware acknowledgement held back.
       ``EVT_SHUTDOWN_REQ`` with SHN in ``info``, SHST 1 and no ``EVT_SHUTDOWN_DONE`` until
       ``FWC_SHUTDOWN_ACK``, then SHST 2 and ``EVT_SHUTDOWN_DONE``
   * - ``enable_fail``
     - 2
     - CC.EN with MPS = 5. CFS set, RDY clear, ``EVT_ENABLE_FAILED``, then a correct enable works
   * - ``regs_reset``
     - 2
     - every register read before the enable against its reset value (CAP, VS, INTMS, INTMC, CC,
       CSTS, NSSR, AQA, ASQ, ACQ, every doorbell, every MSI-X vector control and PBA dword, and
       reserved addresses), writes to read-only and reserved addresses, the writable field masks,
       and CC writes while ready that change only EN and SHN
   * - ``bar_access_errors``
     - 2
     - tail and head doorbells with WSTRB other than 4'hF (SLVERR, ``ERR_BAR_ACCESS``, nothing
       fetched), unaligned doorbell, register, MSI-X and PBA reads and writes (SLVERR, no effect on
       CC, INTMS, AQA or the vector data)
   * - ``fwc_create_errors``
     - 2
     - create and delete requests on the firmware control port before and after the enable, each
       failing one check while the later checks fail too where possible, so the answers prove the
       check order from ``FWS_BAD_QID`` to ``FWS_CQ_ABSENT``. Also ``FWS_QUEUE_ABSENT``,
       ``FWS_BAD_OP`` for ops 13 to 15, ``FWC_SHUTDOWN_ACK`` without a shutdown
       (``FWS_NOT_READY``) and queues of 65,536 entries
   * - ``d2h_bad_data``
     - 2
     - D2H packets on free I/O and admin tags (``ERR_D2H_CLOSED`` with the TID, no host write),
       and reads whose D2H data runs one or two beats past the length (``ERR_D2H_EXCESS`` with the
       command's tag, the command completes with exactly its own bytes written)
   * - ``cpl_bad_tag``
     - 2
     - completions for free tags, duplicate completions of I/O and admin commands one cycle after
       the first, and a completion for a tag held at the command stream. ``ERR_CPL_TAG`` with the
       tag, no CQE, no tag lost, other commands complete
   * - ``cqe_msix_write_errors``
     - 2
     - SLVERR on the CQE of a CQ without interrupts (``ERR_CQE_WRITE`` with the tag, tag freed)
       and on one MSI-X message (``ERR_MSIX_WRITE``), with traffic before and after on other queues
   * - ``cqe_msix_write_errors_decerr``
     - 2
     - ``cqe_msix_write_errors`` with DECERR in place of SLVERR
   * - ``rr_fairness``
     - 2
     - 96 flushes on each of 16 I/O SQs rung together, more than the 1,024 I/O tags. While every
       SQ has entries left, no SQ waits more than 15 claims of others and no other SQ is claimed
       twice between two claims of one SQ, measured from the fetch reads
   * - ``list_last_slot``
     - 2
     - both directions: a list of 10 entries that ends on the last slot of its page, a chained
       list whose second page ends in data, and 2 MiB at PRP1 offset 4 whose 512 entries fill one
       list page
   * - ``list_read_errors_h2d``, ``list_read_errors_d2h``
     - 2
     - SLVERR and DECERR on list reads of the first group, a later group, the chain slot that is
       the whole first group, and the chain of the second list page, among good list transfers.
       Also admin vendor commands failing in the first group (mailbox ``check``) and a later
       group. Each gives one ``ERR_LIST_READ`` record and status 0x0004 and moves no data from
       the failed page on, so a D2H list error never completes as success.
   * - ``list_line_errors``
     - 2
     - both directions: SLVERR on one 32-byte list line in the middle of a later group, in the
       second group behind a first group of 32 entries, and on the line of a chain slot. Each
       group fails from its first entry, so no page from that entry on moves data, with one
       ``ERR_LIST_READ`` record and status 0x0004.
   * - ``list_bad_entry``
     - 2
     - both directions: a data entry that is not page aligned in the first group, in a later
       group (one with a failing back-end status that is kept) and in the last slot.
       ``ERR_LIST_ENTRY`` and status 0x0013
   * - ``list_error_order``
     - 2
     - both directions: two 2 MiB transfers with the list 1,024 bytes into its page, so that the
       chain pointer in slot 383 is read as the walker enters the page, and with the reads of
       group 4 (slots 256 to 319) held 3,000 cycles. In the first the chain pointer has bits 2:0
       set and group 4 fails to read, and in the second the chain line fails to read and slot
       280 is not page aligned. The record carries the error found first (``ERR_LIST_ENTRY``,
       then ``ERR_LIST_READ``), no page from slot 256 or 280 on moves data, and the status is
       0x0013. The test fails when the two errors were not found more than the slack apart.
   * - ``list_report_held``
     - 2
     - both directions, in both builds: eight 384 KiB transfers whose second list group has SLVERR,
       DECERR or a bad entry at slot 74, with that group's read held 4,000 cycles and the back end
       serving each command in one cycle. The error port is held from before the submissions, and
       once the list commands are released, 96 commands with an unsupported opcode and 16
       doorbells to queue ID 200 are sent into the stream. The port is released when every list
       command has its completion request taken, or after 40,000 cycles. Each command must get one
       list record and status 0x0004 or 0x0013. The test fails unless a tagless record was
       dropped, which shows that the stream filled, and unless at least one completion request was
       taken on the completion port before the command's list record was taken on the error port.
   * - ``list_offsets_4k``, ``_8k``, ``_16k``, ``_64k``
     - 2
     - random PRP1 dword offsets, PRP2 list offsets and chain offsets at CC.MPS 0, 1, 2 and 4,
       3 pages up to 2 MiB, both directions, with 10 % backpressure
   * - ``list_sizes``
     - 2
     - 3, 4, 64, 65, 66, 130 and 512 pages with two-page transfers (PRP2 a page) between them,
       a first group of one entry, a chain of about nine list pages and admin vendor data
       through lists
   * - ``list_stale_prefetch``
     - 2
     - 320 KiB list writes whose later groups and chain reads are held 4,000 cycles, completed by
       the back end with an error as soon as they are released, among normal list reads and
       writes on reused slots and tags. No list read after the CQE, no CQE before the list reads
       return, cut H2D data as specified, and every later transfer byte for byte
   * - ``early_cpl_cut``, ``early_cpl_cut_pages``
     - 2
     - write W waits in the H2D order behind a 2 MiB list write (or behind an 8 KiB write whose
       data reads are held 30,000 cycles), the back end completes W with status 0x0286 at once,
       and 1,022 flushes held for 90,000 cycles leave W's tag the only one for a read R. R must
       get W's tag only after W's cut ``tlast``, W's data is cut as specified, and R moves no H2D
       data and writes only its own pages.
   * - ``early_cpl_held_release``
     - 2
     - in both builds, 120 writes of 32 to 128 bytes through PRP1 with ``h2d_tready`` held low
       until the command stream stops. A first round counts the writes handed over, and four more
       rounds of the same writes have the back end fail the last one or two of them with status
       0x4012 within 8 cycles of their handshake. No CQE of those may be written while the stream
       is held, and each must follow its cut ``tlast``.
   * - ``early_cpl_stop_bound``
     - 2
     - in both builds, 80 writes of 4 bytes to 96 KiB on two SQs with host reads answered after
       50 to 400 cycles, half of them failed by the back end, at once when they have at most two
       beats and otherwise after their first beat, half of their beats or all but the last. SQ 1
       also carries eight pairs of 64 to 96 KiB writes in which the second is failed at once and
       the first halfway, so that the first one's stop comes while the second waits to close. No
       data read of a failed write may be first offered more than 6 cycles after its completion
       is taken, the bound of the specification, and its data must end as a cut stream unless
       every byte had been read. At least one failed write must still have unread data when its
       completion is taken.
   * - ``early_cpl_stop_ar_held``
     - 2
     - in both builds, the 80 writes of ``early_cpl_stop_bound`` without the pairs, with
       ARREADY low in 90 % of cycles, so that reads of a failed write wait in the host port's
       held address and at the head of the read mover's AR queue. The same 6-cycle bound from
       the completion handshake to the first ARVALID of every data read applies.
   * - ``aw_after_w``
     - 2
     - in both builds, four 4 KiB reads on one SQ while the host raises AWREADY only once a W
       beat is valid or held ahead of its address. A host write must be accepted within 20,000
       cycles. AWREADY then stops waiting for W, and the usual final checks apply.
   * - ``early_cpl_stop_ar_long``
     - 2
     - in both builds, eight writes of 16 to 64 KiB rung together on one SQ with host reads
       answered after 20 to 100 cycles, each failed by the back end after its first H2D beat, while
       ARREADY is held low from the write's first read data until 260 cycles after its completion.
       No data read of a failed write may be first offered more than 6 cycles after its completion
       is taken, and at most one may be issued after the claim. ARREADY must be low at each
       completion with at least two reads of the write still to issue. At seeds 2 to 5 of the PF
       build and seeds 2, 3 and 5 of the SR-IOV build some write is read in full before its
       completion, so only seed 1 is in the suite.
   * - ``early_cpl_stop_ar_serial``
     - 2
     - the same writes and checks with each write rung once the one before it has ended its H2D
       data, and ARREADY high in 10% of the cycles outside the holds, so that every write has reads
       left at its completion. Seeds 1 and 2 are in the suite, and seeds 1 to 40 passed in runs of
       the test alone in both builds.
   * - ``aw_only_with_w``
     - 2
     - in both builds, eight 4 KiB reads on one SQ while the host raises AWREADY only once a W
       beat is valid or held ahead of its address, for the whole test. Every read must end with
       its data and CQE checked, with at least 64 data writes and one MSI-X message.
   * - ``d2h_interleave_32_tags_slow_b``
     - 2
     - in both builds, rounds of 36 D2H reads of 1 to 12 KiB on eight SQs, some with a dword
       remainder and half with a PRP1 offset, host reads answered after 5 to 40 cycles and write
       responses after 455 to 465 cycles, D2H packets of 1 to 4 beats for random tags and never
       more than 32 tags with data in progress. Every command must be written in exactly as many
       bursts as the 512-byte blocks it touches. The run must spend cycles with 32 tags in
       progress while a finished command still has bytes unwritten.
   * - ``aw_wait_for_w``
     - 2
     - in both builds, eight 4 KiB reads on one SQ while the host raises AWREADY only in cycles
       in which WVALID is high, in 90 % of them at random, then eight more at 10 % with WREADY
       high in every cycle. The testbench places each W beat in its burst in AW order, whichever
       of the two comes first.
       Every data beat of the eight reads must be taken on W within 20,000 cycles. The host then
       also accepts an AW while beats taken ahead of it wait, because once the last burst's beats
       are all taken no manager can raise WVALID for its AW, and the usual final checks apply.
       Each read must also end within 20,000 cycles of its ring, so its CQE and MSI-X writes
       are issued under that later AWREADY.
   * - ``d2h_many_tags_rate``
     - 2
     - in both builds, 96 reads of 1 KiB on twelve SQs (eight in the SR-IOV build) of one CQ, rung
       with ``cmd_ready`` low, which then rises. The back end sends one-beat packets without a
       gap, each for a random tag with data left. Host reads are answered after 5 to 40 cycles
       and write responses after 455 to 465 cycles, with AWREADY and WREADY high. Over 10,000
       cycles in which at least 95 tags have data left, the D2H input must take at least 0.095
       beats a cycle, the floor of the interface specification (Data transfer).
   * - ``d2h_evict_stress``
     - 2
     - in both builds, nine rounds of D2H reads of 4 bytes to 14 KiB, half at a dword PRP1 offset,
       with 33 to 64 tags open at once and a few H2D writes beside them. Packets are 1 to 6 beats
       for random tags, AWREADY and WREADY are low in up to half of the cycles (in some rounds
       AWREADY rises only with WVALID), and write responses come after 10 to 700 cycles. The
       seventh round clears CC.EN while a D2H beat is held. After every round each byte of every
       read must equal the model's D2H data, the bytes beside each read must be unchanged, and no
       access may land outside the registered pages. A round that never opens more than 32 tags
       fails, and so does a run in which no read had a block written in more than one burst.
   * - ``list_write_bw``, ``list_write_bw_group1``
     - 2
     - three 2 MiB writes on two SQs through lists at offset 3072 (``_group1``: offset 504, a first
       group of one entry) chained at offset 2048, 4 KiB pages, 460-cycle host latency, back-end
       service 20 cycles. Measures H2D busy between the beats at 5 % and 95 % of the run (target
       at least 88 %) and list-entry stalls per H2D data cycle after the first page (target under
       1 %). A stall is a cycle after a command's first page in which a list read of that command
       is outstanding, no data read of any command is outstanding, and no H2D beat moves.
   * - ``list_read_bw``, ``list_read_bw_offset``, ``list_read_bw_interleave``
     - 2
     - 128 KiB reads on 8 SQs of 64 entries, each SQ kept at 32 outstanding reads. The depth is
       the host's count of commands submitted and not yet reaped. The host's consumer writes the
       replacement entry and rings its doorbell in the same step in which it reaps a CQE of that
       SQ, as a host at a fixed queue depth does, so the count falls only when the ring has no
       room. The ring is twice the depth because the host reuses a slot only once the command
       one ring behind it has completed. 460-cycle host latency, back-end
       service 20 to 200 cycles, D2H one command at a time in packets of up to 16 beats. The
       window opens after 8 completions and closes 64 completions later, when the host stops
       refilling. The depth of every SQ is sampled before each edge in the window, printed as its
       lowest and highest value, and must never fall below 32. Measures host W busy in the window
       and between the beats at 5 % and 95 % of the run (target at least 90 % for both). The 256
       reads left at the end drain in about a million cycles. ``_offset`` uses PRP1 offset 1000
       and reports data writes per command (at most 1 % above the 512-byte chunks covered),
       ``_interleave`` sends packets of up to 4 beats interleaved across tags at TLAST.
   * - ``arb_wrr_shares``
     - 2
     - CC.AMS = 1 with HPW 7, MPW 3 and LPW 1 (weights 8:4:2), four SQs of 256 entries per class
       kept stocked with flushes for 103,000 commands, 460-cycle (800 ns) host latency and the fast
       back end of the other arbitration tests. The rings hold more entries than there are I/O
       tags, so every class keeps rung entries at every fetch in the window (the test checks this
       at each fetch). At least 100,000 commands must be fetched in that window, and each class's
       share of them must be within 5% of 8/14, 4/14 and 2/14 (the test prints the three shares).
       The run takes about 6.0 million cycles, so the test raises the cycle watchdog to 8 million
   * - ``arb_set_traffic``
     - 2
     - the queues and feed of ``arb_wrr_shares`` for 42,000 commands, with the host answering in
       4 cycles, starting at HPW 7, MPW 3, LPW 1 and AB 3. At the 40 cycles of the other fast tests
       the CQE writes complete about one command every 5.7 cycles, fewer than the parser releases,
       so every I/O tag is held and the free tags cut nearly every claim. After 12,000 fetched
       entries firmware writes ``FWC_SET_ARB`` with HPW 1, MPW 3, LPW 7 and AB 2 under the
       saturated traffic, and after 12,000 more HPW 3, MPW 3, LPW 3 and AB 1. From the request on,
       a claim may follow either settings. From the response on, at most 32 claims (the fetch
       slots, which bound the claims already granted) plus the claims of one round of the old
       settings may follow them, and every later claim must keep the new AB and class weights. In
       each phase, from its first claim past that allowance to the next request, no fetch may find
       a class without rung entries, and each class's share of entries is within 5% of the
       arbitration model's share for the phase's settings (8/14, 4/14, 2/14, then 2/14, 4/14,
       8/14, then a third each). The model also gives every weighted claim a floor, the least of
       ``2^AB``, the credit its class must still have (its weight less the class's entries since
       the latest earlier claim that would take some class past its weight in one round), the
       entries rung by doorbells whose write responses are 1,000 cycles old, the ring end and
       4 KiB boundary, and the I/O tags not counted by earlier claims less the CQEs acknowledged
       within the last 200 cycles. No claim may be smaller than its floor, some claim of each phase
       must have a floor of ``2^AB`` (8, 4, then 2), and the largest claim must equal the largest
       floor. The test prints the claim sizes, the floors and the limit that set each, and the
       free I/O tags that ``FWC_READ_STATUS`` reports every 500 cycles
   * - ``arb_urgent``
     - 2
     - the same weights with two SQs of 512 entries per class kept stocked, then three bursts of
       120 flushes on each of four urgent SQs and a fourth burst on one urgent SQ, with Get
       Features commands on the admin queue. The host rings the urgent SQs in several doorbells
       while it waits for ring room. Every weighted claim of a burst must find each urgent SQ that
       still has rung entries with a fetch read in flight, issued before the weighted read and
       returned no more than 16 cycles before it (the allowance for the delay from a grant to its
       read), because only such an SQ can still wait for its claim to be applied. An entry counts
       as rung once the write response of its doorbell is 1,000 cycles old (the drain slack of
       ``arb_rr_bound``), or once a read has claimed an entry past the tail of the doorbell
       before it. The test prints, for each burst, the doorbell responses, the window from the
       last urgent SQ's first read to the first urgent SQ's last one with its weighted claims, the
       reads around the first few weighted claims, and the longest wait of an urgent SQ without a
       read in flight. The admin commands complete, and afterwards the weighted shares are within
       5%
   * - ``arb_burst``
     - 2
     - three SQs of 1,024 entries per class, each kept rung 128 entries ahead of its fetches, 8,000
       commands with each of AB 0, 2 and 7. The largest claim is exactly 1, 4 and 8 entries and no
       claim is larger. No fetch in the window may find a class without rung entries, and each
       class's share of entries is within 5% of the reference model's share for the weights and
       AB, which is 8/14, 4/14 and 2/14 at all three values because a class takes claims until its
       credit is spent
   * - ``arb_rr_bound``
     - 2
     - CC.AMS = 0 with all 128 I/O SQs of 6 to 30 entries, fed in batches of 1 to 9 flushes for
       10,000 commands. No SQ is granted twice while another SQ has waited more than 1,000 cycles
       since its doorbell write response or its last grant, and claims of at least six sizes.
       The 1,000 cycles cover the drain of the doorbell into the queue context, which has no
       bound under load
   * - ``fetch_batch``
     - 2
     - single tail doorbells on an idle SQ of 100 entries that meet the ring end and the 4 KiB
       boundary, at AB 3, 1 and 0. Each claim size equals the model's prediction. Then 24
       doorbells of one entry each, four rounds. More than 2 and fewer than 24 fetch reads
   * - ``perf_rand_read``
     - 2
     - 4 KiB reads on all 128 I/O queue pairs with SQs of 128 entries, each SQ kept at 64
       outstanding reads (counted and refilled as in ``list_read_bw``), one doorbell per command,
       460-cycle (800 ns) host latency, and the back
       end sending each command's 4 KiB as one D2H packet; completions a second over a
       100,000-cycle window, which must be at least 3.5 million (the test prints the figure). The
       window opens once the doorbells of the first fill have drained and 1,000 reads have
       completed. The host holds one data frame per outstanding read (8,192 and a spare 64). The
       depth of every SQ is sampled before each edge in the window and must never fall below 64.
       The 8,192 reads left at the end drain in about a million cycles
   * - ``parse_admin_fair``
     - 2
     - CC.AMS = 0 with an admin SQ of 256 entries kept rung 64 Get Features commands ahead of its
       fetches beside 16 I/O SQs of 256 entries kept rung 64 flushes ahead, a host answering in
       1 cycle and a back end of 1 to 4 cycles. The fetcher passes about one entry every four
       cycles and each output can take one every two, so with sinks that are mostly ready the
       parser runs dry. Both sinks are therefore held in runs. A ready run lasts 6 to 18 cycles,
       in which ``cmd_ready`` is still low in 25% of cycles, and a held run lasts 12 to 36 cycles on
       the command stream and 36 to 108 cycles on the mailbox, which is held longer because the
       admin SQ gets the smaller share of claims. The run lengths are drawn independently for the
       two sinks. A class counts as waiting in a cycle when at least 16 of its entries have
       returned from fetch reads and not left the block on its output. The testbench probes the
       parser's intake from the fetcher, and an entry counts as held by the parser from six cycles
       after the parser takes it (its six stages) until it leaves on the output of its class. Over
       a 40,000-cycle window both classes must be waiting in at least half of the cycles, and both
       parser heads must hold a parsed entry in at least half of the cycles, because the bound below
       applies only while a head holds one. Neither SQ side may run out of rung entries, and no
       class may go more than 1,000 cycles without a CQE. While the parser holds an entry of a class
       and the sink is ready, the output may not go more than 4 cycles without a command, which is
       one command every two cycles plus one turn given to the other head, and that bound must be
       in force in at least 5% of the window on each output. Flushes and Get Features
       carry no data and pass no check failure, so the two heads meet on none of the shared steps,
       and the turn rule itself is checked in the parser's bench. The test prints the CQEs and
       output entries of each class, the cycles with both outputs valid, with both classes waiting,
       with both heads holding a parsed entry and with the bound in force on each output, the
       longest gaps and the cycles they end in, and the free I/O tags that ``FWC_READ_STATUS``
       reports every 500 cycles.

       The bound is applied to parsed entries and not to fetched ones. Host read beats always win
       the single-port fetch buffer and can hold it for tens of cycles, in which no entry reaches
       the parser, so a gap counted from the fetched entries would measure the fetcher and not the
       parser
   * - ``class_cmd_held``
     - 2
     - ``cmd_ready`` held low with 60 flushes rung on two SQs and fetched, then 10 Get Features
       rung. All 10 must reach the mailbox within 8,000 cycles while the stream stays held
   * - ``class_mbx_held``
     - 2
     - ``mbx_ready`` held low with 10 Get Features rung and fetched as far as the admin tags
       allow (8 in a function of the SR-IOV build), then 60 flushes rung on two SQs. All 60 must
       reach the command stream within 8,000 cycles while the mailbox stays held
   * - ``class_list_slots``
     - 2
     - 40 reads of 12 KiB through PRP lists with their completions held, so that 32 hold every
       list slot and 8 wait, then 10 flushes on another SQ and one Get Features. The Get Features
       must reach the mailbox within 8,000 cycles. The specification lets the flushes wait behind
       the list commands of their class, so they are only counted, and complete once the
       completions are released
   * - ``class_list_mbx_held``
     - 2
     - in both builds, ``mbx_ready`` held low with a Get Features offered on the mailbox and a
       12 KiB vendor admin read (opcode C2h) behind it with its first list group back, then eight
       12 KiB I/O reads through PRP lists. All eight must reach the command stream within 8,000
       cycles while the mailbox stays held
   * - ``class_list_cmd_held``
     - 2
     - in both builds, ``cmd_ready`` held low with a flush offered on the command stream and a
       12 KiB I/O list read behind it with its first list group back, then two 12 KiB vendor admin
       reads. Both must reach the mailbox within 8,000 cycles while the stream stays held
   * - ``class_fetch_io_held``
     - 2
     - in both builds, ``cmd_ready`` held low with 120 reads of 512 bytes rung on each of eight I/O
       SQs of 128 entries, then ten Get Features. All ten must reach the mailbox and complete
       within 5,000 cycles while the stream stays held, with at least 200 reads fetched first
   * - ``class_fetch_list_wait``
     - 2
     - in both builds, 280 reads of 12 to 24 KiB through PRP lists on five SQs with their
       completions held, so that 32 hold every list slot and the rest wait, then one Get
       Features, which must reach the mailbox within 8,000 cycles
   * - ``fetch_io_outstanding``
     - 2
     - in both builds, 40 reads of 512 bytes rung on each of eight I/O SQs, with host reads
       answered after 460 cycles (800 ns) and writes after 40. The testbench counts the fetch
       reads at the host port from the AR to the last R beat. 32 I/O fetch reads must be
       outstanding within 3,000 cycles with no admin fetch read, and four Get Features rung while
       they are out must reach the mailbox within 3,000 cycles
   * - ``fetch_admin_io_held``
     - 2
     - in both builds, ``cmd_ready`` held low with 120 reads of 512 bytes rung on each of eight I/O
       SQs of 128 entries (of function 1 in the SR-IOV build, so the admin SQ of function 0 meets
       the rounds of another function). At least 200 reads must be fetched within 3,000 cycles,
       which holds every I/O fetch slot. Eight Get Features are then rung on the admin SQ of
       function 0 one at a time, and each must reach the mailbox within 2,000 cycles while the
       stream stays held
   * - ``class_list_admin_list``
     - 2
     - in both builds, ``cmd_ready`` held low with two 12 KiB I/O list reads fetched, then a
       16 KiB Get Log Page whose PRP2 is a list pointer. It must reach the mailbox within 8,000
       cycles and move its data while the stream stays held
   * - ``disable_list_behind_fn``
     - 2
     - SR-IOV build, ``cmd_ready`` held low with a flush and a 12 KiB list read of function 1
       waiting, the list read with its first group back, then a 12 KiB list read of function 0
       with its first group back. CC.EN of function 0 is cleared, and CSTS.RDY must clear within
       20,000 cycles of the write response while the stream stays held
   * - ``delete_sq_after_disable``
     - 2
     - SR-IOV build, ``cmd_ready`` held low with 40 flushes of function 1 fetched, then 16 flushes
       of function 0 fetched behind them. Function 0 is disabled and enabled again and creates
       SQ 1 anew, and ``FWC_DELETE_SQ`` of that SQ, which has claimed nothing, must be answered
       within 20,000 cycles while the stream stays held
   * - ``parse_mbx_disable``
     - 2
     - in both builds, ``mbx_ready`` held low with a Get Features offered and a 12 KiB vendor
       admin read (opcode C2h) behind it with its first list group back, then four 12 KiB I/O
       list commands, which must complete while the mailbox stays held. CC.EN of function 0 is
       cleared, and CSTS.RDY must clear with the mailbox still held. In the SR-IOV build four more
       list commands of function 1 must complete during the disable. Once the mailbox opens, the
       Get Features must be handed over once and the vendor read never
   * - ``parse_flr_held``
     - 2
     - SR-IOV build, a flush and a Get Features of function 0 offered on the held command stream
       and mailbox, and a 12 KiB I/O list read and a 12 KiB vendor admin read of function 1
       behind them with their first groups back. A function-level reset of function 1 must
       finish within 20,000 cycles with both outputs held. Neither list command of function 1
       may be handed over or reported once the outputs open, and four list commands of
       function 0 must then complete
   * - ``parse_mixed_disable``
     - 2
     - in both builds, four rounds of eight I/O list commands of 12 to 24 KiB and four vendor
       admin reads, the outputs 90 % held for up to 300 cycles and then held, CC.EN cleared 20
       to 300 cycles after a command of each class waits with its first group back, and the
       outputs opened after the write response. In the SR-IOV build function 1 sends four list
       commands in each round. At least one round must close a waiting command of each class
   * - ``coal_threshold``
     - 2
     - THR 3 and TIME 255 on four CQs, two of them sharing vector 1. Every message in the window
       after the fourth acknowledged CQE of its vector, admin CQEs not coalesced
   * - ``coal_time``
     - 2
     - a tick of 2,000 cycles, TIME 3 and THR 255, bursts of 1 to 5 CQEs on three CQs and two
       vectors. Each message between 3 and 4 ticks after the first CQE of its burst
   * - ``coal_cd_admin``
     - 2
     - THR 3 with CD set on one vector and Get Features on the admin queue, then THR and TIME
       both 0. Every CQE of the CD vector, of vector 0 and of the second phase is followed by a
       message issued after its write response
   * - ``coal_mask``
     - 2
     - THR 1 with the vector due while masked by its table entry, by ``cfg_msix_fn_mask`` and by
       INTMS. PBA bit set, one message after unmasking and the bit clear. CQEs with
       ``cfg_msix_en`` clear are not counted
   * - ``coal_load``
     - 2
     - 4 KiB reads on 64 queue pairs with SQs of 128 entries over 8 vectors with THR 7, TIME 1 and a
       5,000-cycle tick, each SQ kept at 64 outstanding reads as in ``perf_rand_read``, whose
       depth check it shares. The completion and message rates are printed, and each vector
       sends between 1/8 of its CQEs and fewer than its CQEs. The load probe prints its counts of
       the window, which no check reads
   * - ``msix_merge_mask``
     - 2
     - THR and TIME 0 on vector 1, masked by its table entry and then by INTMS, with three CQEs
       posted one at a time and three under one doorbell while it is masked. No message and the
       PBA bit set while masked, then after the unmask as many messages as the interrupt model
       predicts (one), inside its unmask window, and the PBA bit clear
   * - ``msix_merge_threshold``
     - 2
     - a tick of 2,000 cycles, THR 3 and TIME 255 on two CQs sharing vector 1, so a message is
       due at every fourth CQE. Three rounds of four CQEs with no message after the first three
       and exactly one after the write response of the fourth, then TIME 3 with one and with
       three CQEs, no message before 3 ticks from the first CQE's write response and exactly one
       inside the interrupt model's time window
   * - ``disable_traffic``
     - 1
     - three rounds of 4 KiB and 8 KiB reads and writes over eight queue pairs with CC.EN cleared
       after a random 300 to 12,000 cycles, one CQ of four entries left unread so that
       completions park, and vector 2 masked so that its interrupts stay pending; after every
       round the free tag counts are full, and new queues then carry traffic. Seeds 1 to 8
   * - ``reset_traffic``
     - 1
     - ``rst_n`` asserted for 2 to 40 cycles in the middle of reads and writes on eight queue
       pairs, then a new enable and the ``first_release_rw`` traffic over 16 queue pairs. Seed 1,
       and seed 5 from random flop state
   * - ``disable_fetch_race``
     - 2
     - a claim of eight entries whose fetch read is held for 3,000 cycles when CC.EN clears,
       three times; none of the eight gets a tag, a record or a CQE
   * - ``disable_held_stream``
     - 2
     - 16 flushes on one SQ with the command stream held not ready, so that one of them is
       offered, then CC.EN cleared; the disable finishes with the stream held, the offered flush
       alone is handed over once the stream is released and gets no CQE, the other flushes never
       reach the stream, and new queues carry traffic afterwards
   * - ``disable_list_leak``
     - 2
     - forty disables, each while three 16 KiB list commands wait for list reads held for 1,500
       cycles; the free tag counts are full after each one
   * - ``disable_held_list_release``
     - 2
     - in both builds (two functions in the SR-IOV build), four disables of a function whose 12 to
       24 KiB list writes wait on a command stream held 90 % of the time, list reads answered
       after 100 to 600 cycles. CC.EN is cleared once a list command has its first group back
       and the stream is held fully, and the stream opens after the write response. No command of
       the function may be offered after that response, the mark of the hand-over check, and at
       least one disable must close a list command that waited in the block rather than on the
       stream.
   * - ``shutdown_normal``, ``shutdown_abrupt``
     - 2
     - CC.SHN = 01 or 10 with reads and writes in flight. SHST stays 1 for 3,000 cycles until
       ``FWC_SHUTDOWN_ACK``, then becomes 2, ``EVT_SHUTDOWN_REQ`` carries SHN and comes before
       ``EVT_SHUTDOWN_DONE``, every fetched command completes, and a disable and new enable
       follow. An acknowledgement with no shutdown answers ``FWS_NOT_READY``
   * - ``shutdown_aer``
     - 2
     - as ``shutdown_normal`` with two Asynchronous Event Requests held by firmware. They do not
       hold up SHST 2, and their completions after the acknowledgement are posted
   * - ``park_race``
     - 2
     - a CQ of four entries with three unread CQEs, a fourth completion that parks, and the head
       doorbell for the three issued 0 to 15 cycles after that completion is accepted. The fourth
       CQE is posted with no further doorbell
   * - ``delete_outstanding``
     - 2
     - ``FWC_DELETE_SQ`` with 24 commands claimed, parsed and in the back end, then
       ``FWC_DELETE_CQ`` with completions parked. Entries parsed during the delete are reported
       with ``ERR_CMD_SQ_DELETING`` and complete as aborted, and every later completion of the CQ
       frees its tag with ``ERR_CPL_CQ_ABSENT``
   * - ``delete_sq_claims_in_flight``
     - 2
     - in both builds, 40 flushes rung on one SQ with host reads answered after 300 to 900
       cycles and ``FWC_DELETE_SQ`` sent while the claims' reads are out. Every entry whose fetch
       read was issued must be handed over or reported with ``ERR_CMD_SQ_DELETING`` and a tag no
       later than 64 cycles after the delete answers, none may be discarded, and at least one
       must be reported
   * - ``cpl_sq_deleted``
     - 2
     - in both builds, six reads of SQ 1 whose completions the back end holds until
       ``FWC_DELETE_SQ`` of SQ 1 has answered, with SQ 2 bound to the same CQ 1. All six CQEs
       must post to CQ 1 and carry SQ head 6, the consumed head at which the delete finished
   * - ``cpl_cq_recreated``
     - 2
     - in both builds, three rounds of six held reads of SQ 1, ``FWC_DELETE_SQ`` and
       ``FWC_DELETE_CQ``, the completions sent, and CQ 1 and SQ 1 created again 0, 3 or 8 cycles
       after the last completion is taken. All six must be reported with ``ERR_CPL_CQ_ABSENT``
       and none may reach the new CQ
   * - ``disable_err_tag``
     - 2
     - an I/O read with a PRP1 offset reported to firmware, which holds the tag across a disable
       and a new enable; 1,023 free I/O tags and no reuse of the tag by 48 commands while it is
       held, one ``ERR_CPL_STALE`` and no CQE when firmware completes it, then 1,024 free tags and
       traffic that can take the tag again
   * - ``err_overflow``
     - 2
     - 200 doorbells to queue 200 and a disable while the error stream is stalled. The delivered
       ``ERR_DB_RANGE`` records plus the growth of the overflow count equal 200, and
       ``EVT_DISABLED`` is delivered
   * - ``nssr``
     - 2
     - 0x4E564D65 written to NSSR under traffic. NSSR reads 0 and CAP, CC and CSTS are unchanged

The write mover's D2H input sets the rate of ``coal_load``. In its 60,000-cycle window at seed 1
the input is valid in every cycle and takes a beat in 78.1% of them. Host W never waits for
WREADY, no descriptor waits for a W queue slot, an AW or a write ID, 26.1 of the 48 write IDs are
busy on average and never all of them, and the walker takes every request at once. The packets
interleave across far more than 32 tags, so the open contexts average 31.99 of 32, and in 20.7% of
the cycles the input waits because every context is open. Of the 806 such waits, 607 end in an
eviction and the others take the context of a tag that has just sent its last byte. An eviction is
due for 20.5 cycles on average. The victim's held part is written only by an answer that finds the
other contexts settled, so each wait spans 2.88 walker requests, which are answered after 8.0
cycles on average. Over the run the writes come to 9.2 a command, 69% of them full bursts.

.. list-table:: SR-IOV build tests
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - priority
     - stimulus
   * - ``fn_first_release``
     - 1
     - functions 0, 5, 17 and 31 at once, each with its admin queue, three I/O queue pairs of
       random size, Identify and Get Features, and 4 KiB and 8 KiB reads and writes with random
       PRP1 offsets and backpressure. Every byte, CQE and AxUSER checked. Seeds 1 and 2
   * - ``fn_regs``
     - 2
     - distinct AQA, ASQ, ACQ, INTMS and MSI-X table values written to all 32 functions and read
       back, CAP of every function, then traffic on three functions with every vector sending
   * - ``fn_shares``
     - 2
     - functions 0 to 3 with weights 0, 1, 3 and 7 and the reset limit of 1,024, four SQs of 1,024
       entries each kept rung 128 entries ahead of its fetches for 24,000 commands. No fetch in the
       window may find a function without rung entries or at its outstanding limit. Each
       function's share of grants and of commands is within 5% of the reference model's, which is
       1/15, 2/15, 4/15 and 8/15. Tags run out here, so claims are mostly of one entry
   * - ``fn_shares_burst``
     - 2
     - the functions, weights and SQs of ``fn_shares`` for 8,000 commands, with I/O SQ reads
       delayed to 800 cycles, so the 32 I/O fetch slots limit the rate and tags stay free. Every I/O
       claim in the window must take 8 entries (AB 3). The saturation checks and the grant and
       command shares against the reference model are those of ``fn_shares``
   * - ``fn_limit``
     - 2
     - function 1 with an outstanding limit of 6 and a back end that holds commands for 1,500
       to 2,500 cycles. No grant to function 1 while 6 of its commands are outstanding, function 2
       keeps running, and a raised limit lets function 1 past 14
   * - ``fn_limit_lowered``
     - 2
     - SR-IOV only. 40 flushes of function 1 outstanding with their completions held, then
       ``FWC_SET_FN_ARB`` lowers the limit to 2 to 10 and 20 more flushes are rung. No fetch of
       function 1 while its claimed entries less its acknowledged CQEs are at the limit, nothing
       fetched in 3,000 cycles, and after the completions are released the function fetches again
   * - ``fn_aer_tags``
     - 2
     - four Asynchronous Event Requests held by firmware on function 3. 4 admin tags free, then
       Create I/O CQ and SQ, five Get Features and I/O traffic complete while the AERs are held,
       function 0 is unaffected, and the AERs complete at the end
   * - ``fetched_before_reset``
     - 2
     - the command stream held not ready with 64 flushes of function 1 fetched, one of them
       offered on the stream, while function 2 has reads and writes queued behind them. Function 1
       is reset with ``cfg_flr_req``, and in a second pass disabled with CC.EN. Each must finish
       within 20,000 cycles with the stream still held, the offered command must stay offered, be
       handed over once and be freed with exactly one ``ERR_CPL_STALE``, no other held entry may
       reach the command stream or get a CQE, and function 2's commands complete. A third pass
       holds 64 flushes of function 1 on the command stream and a Get Features of function 1
       offered on the held mailbox, fetches a Get Features of function 2 behind it, so that it
       waits in the parser, and disables function 2. The disable must also finish within
       20,000 cycles with both outputs held, the entry of function 1 must stay offered and then
       complete once, and the old admin entry of function 2 never reaches the mailbox and gets no
       CQE
   * - ``flr_traffic``
     - 2
     - functions 0, 5, 17 and 30 under traffic. A function-level reset of function 5, a disable
       of function 17 and a shutdown of function 30 while function 0 keeps running. Function 5
       reads reset values in CC, CSTS, AQA, ASQ, ACQ, INTMS, its MSI-X table (masked) and PBA
       after ``cfg_flr_done``, and ``EVT_FLR_DONE`` is sent. All four functions then carry traffic
   * - ``sriov_admin_wait``
     - 2
     - functions 0 to 7 of weight 0 set with ``FWC_SET_FN_ARB``, each with CQ 1 and SQ 1 of 1,024
       entries kept 40 flushes ahead of its fetches, and functions 0 to 6 with 16 Get Features
       kept rung on their admin SQs of 32 entries. Host reads are answered after 455 to 465
       cycles, the back end completes after 0 to 4 cycles and firmware completes each admin
       command 1 to 60 cycles after taking it. Eight times, at random spacing, one Get Features is
       rung on the admin SQ of function 7, and the fetch reads of the other functions (function
       from ``ARUSER``) are counted from the response of its doorbell write to its own admin fetch
       read. No wait may exceed 62 grants, the bound of the interface specification
       (Arbitration) with all 32 functions at weight 0, and the count does not start again when
       the 4 admin fetch slots are all taken.
       The test prints each wait in grants and cycles and the I/O fetch reads of every function.
       Seeds 1 and 3
   * - ``sriov_admin_wait_flood``
     - 2
     - the input of ``sriov_admin_wait`` on all 32 functions, with functions 0 to 30 keeping Get
       Features rung and function 31 ringing one at a time. Only the reads of ID 55 are answered
       after 455 to 465 cycles, and every other host access after 5 to 40 cycles, so the admin
       reads keep the 4 admin slots taken while the I/O reads of IDs 48 to 54 return fast. The
       bound is S − (weight + 1) + 31 from the weights the test programs, 62 here, for every wait.
       The I/O SQ of every other function must keep rung entries in every cycle of each wait, and
       the admin SQ of every other function must be fetched while the waits are measured. Unlike
       ``sriov_admin_wait`` the test does not require I/O reads of every function, because the
       bound can hold the I/O of some functions through the whole run.
       Seeds 1 and 3
   * - ``sriov_admin_held_io``
     - 2
     - functions 0 to 7 of weight 0, each with CQ 1 and SQ 1 of 1,024 entries kept 40 flushes
       ahead, functions 0 to 6 with 16 Get Features kept rung, and the host answers of
       ``sriov_admin_wait_flood``. After 3,000 cycles firmware holds ``mbx_ready`` low for 20,000
       cycles, while function 7 rings seven Get Features one at a time. In every 2,000-cycle step
       of the hold each function must complete at least half its share (from the function
       weights) of the I/O commands completed in that step, and at least one. The mailbox must
       take nothing in the hold, at least one admin SQ must end the hold with rung entries and a
       free admin tag, and every function must have an admin command waiting. Every admin command
       waiting at the release must complete within 40,000 cycles. Seeds 1 and 2
   * - ``knobs``
     - 2
     - traffic shaped by a knob file (see Coverage-directed search), for cases that the search
       finds and that are committed in ``dv/tests/cases``, each run with seed 1

Formal proofs
-------------

``make formal`` proves the exactly-once fetch and the bounded grant wait with SymbiYosys, checks
with cover statements that the proofs reach the cases they are about, and runs the same properties
as concurrent assertions in Verilator. The RTL is read unchanged. The slot counts of both classes,
the fetch ID count and the claim size are package constants, so the proofs read a copy of the
package made by the target in which they are reduced to 2 I/O and 2 admin slots, 2 IDs and 2
entries a claim. The exactly-once fetch proof also runs from a second copy with 8 I/O and 2 admin
slots, 4 IDs and 2 entries a claim, where the I/O ring takes two rounds and the admin reads meet two
I/O reads on the shared ID. There the RAM of the I/O slots holds 8,192 bits, which the RAM model
would map to its macro model, so that job reads a copy of the RAM model whose flop limit is raised
to 8,192 bits. The target fails when any of these edits does not apply.

Each harness drives every input of its unit freely from the first cycle after reset, within the
rules the unit relies on. One queue (or one pair of queues) is chosen freely during reset and held,
so a pass holds for every choice. The fetch proof is unbounded. It passes by induction over one
cycle, so its properties hold in every state reachable from reset. The grant-wait proofs are
bounded, and a bounded proof passes when no counterexample exists within its depth, counted in
cycles from reset.

Exactly-once fetch
~~~~~~~~~~~~~~~~~~

``mbo_sq_fetch_fv`` offers claims of 0 to 2 entries for two queues, never more than the free slot
credit of the claim's class. Host memory accepts
reads at random, returns reads of different IDs in any order with beats interleaved, keeps the
order within one ID and answers any beat with an error. Queue 0 is the admin
queue. The parser room of each class, the retire port and the error port stall at random, the
parser takes an entry whenever the room of its class is set, and function disables arrive at any
time. The claim address holds
the queue and, for the watched queue, a running entry number, and each beat returns its own address
as data, so every delivered entry names its queue and its place in the ring. The proof asserts that:

* Every delivered entry carries the data of its own queue, and its two halves are consecutive
  beats.
* Entries of the watched queue reach the parser in ring order, each once.
* No more entries of the watched queue are delivered than were claimed.
* Once every fetch slot has been returned, every claimed entry of the watched queue has been
  delivered.
* Every retire of the watched queue covers 1 to 2 entries, no more entries are retired than were
  claimed, and once every slot has been returned and no retire is waiting, every claimed entry has
  been retired. A claim of a disabling function can retire ahead of older claims, so the retire
  order is not checked here. The fetcher's own checker, bound in the harness simulation, asserts
  that each slot retires once, early only when dropped and read, and before its slot is freed.
* Every admin read is offered on the shared ID, and no read is offered on that ID while the host
  holds ``HID_READS`` of its reads.
* An admin read goes first on the shared ID. When no offer is waiting, an admin claim has not yet
  been issued and the shared ID has room, the offer is an admin read. The harness counts the room
  from the host's reads of the ID plus the read whose last beat the host sent in the cycle before,
  because the fetcher frees a place once that beat is registered.

The harness runs two functions, and every other function stays ready and idle. A disable of one
function therefore meets live claims of the other.

The two proof sizes differ in what the I/O class can do:

.. list-table::
   :header-rows: 1

   * - job
     - slots
     - read IDs
     - I/O slots and IDs
     - admin slots and ID
   * - ``fetch_once``
     - 4
     - 2
     - 2, IDs 0 and 1, one round
     - 2, ID 1
   * - ``fetch_once_ids``
     - 10
     - 4
     - 8, IDs 0 to 3, two rounds
     - 2, ID 3

In both sizes the reads of the I/O class can return out of claim order, and the admin reads share
the last ID with I/O reads in any interleaving, as in the build. Only ``fetch_once_ids`` meets an
I/O ring that wraps over more than one round and a fetch buffer in two RAMs. Both proof packages
also lower the host port's reads per ID (``HID_READS``) from 4 to 2, so the shared ID fills at the
proof sizes. Its admin and I/O reads then wait in their two queues while the reads of the other
IDs pass, and an admin read can be issued ahead of an older I/O read of the shared ID.

Induction needs the slot, ID and ring state pinned down, because the stalls let any state persist.
``mbo_sq_fetch_fv_inv`` keeps a shadow of the two slot rings built from the claim, read, beat and
parser handshakes and from the drain's slot-done pulse. For each class it keeps the allocation
pointer, the number of live slots (claimed and not yet freed), the reads not yet issued, the number
of its live slots drained, counted in claim order, and the next entry due at the parser. For the
I/O class it also counts the reads not yet issued on IDs other than the shared one. It keeps the
claim address, entry count and read state of every slot, and it takes the class of each read
issued on the shared ID from the queue in its address. The fetcher issues the reads of each of its
three read queues in claim order, so the issued I/O slots of each of the two I/O read queues (IDs
other than the shared one, and the shared ID) are the oldest live slots of that queue, and the
issued admin slots are the oldest live admin slots. A slot leaves the shadow with its last entry
to the parser. Its invariants tie the fetcher and the host model to that shadow:

* The allocation pointers of both classes and the slot credit of each class (live slots plus
  pending frees) match the shadow, and every live slot belongs to the class of its slot number.
* The counts and pointers of the three read queues match the shadow. The queue of the other IDs
  holds their unissued I/O reads, and the I/O and admin queues of the shared ID each hold the
  unissued reads of their class on that ID, all in claim order with the address and length of
  their slots.
* The fetcher's class queue of the shared ID, which is written at the grant, holds the class of
  the read whose last beat is registered, then the class order that the host keeps for that ID.
  Its count is therefore the number of reads out on the shared ID, which the fetcher checks for
  room. A read offer that waits comes from a queue that is not empty and keeps the queue it was
  taken from, and an offer of the shared ID waits only while that count is below ``HID_READS``.
  The harness's own record of a waiting offer, of the admin reads not yet issued and of the last
  beat of the shared ID sent in the cycle before matches the fetcher.
* Each ID's host I/O reads, and the host's admin reads, are exactly the issued slots of that ring
  whose last beat has not left the host, placed by their round or ring place, and the host's beat
  position equals the fetcher's beat counter of the ID plus the registered beat.
* Every live slot's record holds its queue and count. A slot is marked arrived exactly when all of
  its beats are in the buffer and it is not yet drained, and every buffer word received so far
  holds the beat of its address.
* Each class's slot list holds its undrained live slots in claim order, its drain position lies
  in the first of them, the entries between the drain position and the next pop of the class are
  exactly those in the drain stage and the parser queue of the class, and each of them holds the
  data, queue, class, slot, first and last marks and count of its place.
* The retire queue holds 1 to 2 entries per retire, an unretired slot is live and has not yet
  delivered an entry, and the unretired, held and numbered entries of the watched queue add up to
  the harness counters.

The checks are unclocked, so an induction step assumes them on the state it starts from. Each one
is also a concurrent assertion in ``mbo_sq_fetch_fv_inv_sva``, bound in the harness simulations.
The buffer words are read only while the buffer is kept in flops, so the full-size simulation
skips that group, and ``sim_fetch_small`` and ``sim_fetch_ids`` run the harness at the two proof
sizes to test it. The harness parameter ``RAM_FLOP_BITS`` must match the flop limit of the RAM model
it is built with.

Each harness simulation also counts the admin reads issued ahead of an older I/O read of the shared
ID, with the slot of each I/O claim taken from the ring order of the claims. Where the I/O ring has
more than one round, at least one such read is required. At the size of ``fetch_once`` the one I/O
slot of the shared ID can be passed only behind an offer that waits at the host port, which random
traffic rarely meets, so the count is reported there but not required. Seeds 1 to 3 give 272, 257
and 270 such reads at the full size, 97, 101 and 139 at the size of ``fetch_once_ids``, and 4, 0
and 1 at the size of ``fetch_once``.

The cover job ``fetch_reach`` shows that both rings reach slot reuse from reset, with the
invariants left out and the stalls turned off. The third I/O claim with entries, which takes the
first I/O slot again, and the third admin claim with entries are both reached at step 12, and an
entry of a reused I/O slot reaches the parser at step 20. The unbounded proof covers every later
reuse, so no cover of a third use of every slot is part of the target. The cover job writes its traces as Yosys witness files only, because writing them
as VCD takes minutes for each trace.

Bounded grant wait
~~~~~~~~~~~~~~~~~~

``mbo_sq_arb_fv`` watches a target and a rival I/O SQ of one function, in the same class when the
function uses weighted round robin. SQ readiness and function state change freely every cycle,
``FWC_SET_ARB`` and ``FWC_SET_FN_ARB`` writes arrive at any time with any weights, burst and limit,
claims are applied in order with any count up to their limit, fetch slots are freed at any time
after their claims, and the tag pool inputs take any value. CC.AMS and the SQ classes are chosen
at reset and held. While the target is ready, has no claim in flight and its function is ready and
not quiescing, disabling or resetting, the rival must not be granted twice. This is the bound of the Arbitration section of the interface specification.
Counting starts in the second cycle of eligibility, because a grant in the first cycle was picked
in the cycle before. The proof also asserts that the target is never granted again before its
claim has been applied, and that no function is granted in a cycle in which it is not ready or is
quiescing, disabling or resetting.

The SR-IOV harness also checks the admin wait list. While the list holds an SQ, every admin grant
must go to its head, and while the watched function's admin SQ is listed, no other function's
admin SQ may be granted twice, because one granted behind it has to join again at the back. Two
covers show an admin grant to another function while the watched SQ is listed and the watched
SQ's own grant after such a grant. At the proof size of two functions the list holds at most two
SQs. Longer lists are checked only in simulation, by the harness simulation of four functions and
by the arbiter's checker in its own testbench (see Features against tests).

The PF and SR-IOV proof sizes have one first-level group per function. The group ring of the PF
build (two groups of 64 SQs) is proved at the reduced size of one function of 4 I/O SQs in two
groups of 2, where the arbiter's ``GROUP_SIZE`` parameter is set to 2. There the ring hands over
between the groups inside the depth, and two covers show it: an I/O grant in the other group while
the target waits, and the target's own grant after such a hand-over. With a ring that hands over
at every grant, this job finds a rival granted twice while the target waits, at step 7. The
harness simulation ``sim_arb_ring`` runs one function of 16 I/O SQs in four groups of 4.

Results
~~~~~~~

The times of the table come from ``make formal`` on 2 jobs in the 2-core CI run on commit 11b65ff,
whose other cores ran layouts.

.. list-table::
   :header-rows: 1

   * - job
     - sizes
     - engine
     - depth
     - result
   * - ``fetch_once``
     - 2 I/O and 2 admin slots, 2 IDs, 2 reads an ID, 2 entries a claim, 2 queues, 2 functions
     - smtbmc bitwuzla, sby mode ``prove``
     - induction over 1 cycle, unbounded
     - pass, 11 s
   * - ``fetch_once_ids``
     - 8 I/O and 2 admin slots, 4 IDs, 2 reads an ID, 2 entries a claim, 2 queues, 2 functions,
       buffer in flops
     - smtbmc bitwuzla, sby mode ``prove``
     - induction over 1 cycle, unbounded
     - pass, 174 s
   * - ``arb_wait_pf``
     - 1 function, 4 I/O SQs
     - smtbmc bitwuzla
     - 24
     - pass, 26 s
   * - ``arb_wait_sriov``
     - 2 functions, 2 I/O SQs each
     - smtbmc bitwuzla
     - 24
     - pass, 46 s
   * - ``arb_wait_ring``
     - 1 function, 4 I/O SQs in two groups of 2
     - smtbmc bitwuzla
     - 24
     - pass, 25 s
   * - ``fetch_reach``
     - as ``fetch_once``, no stalls, no invariants
     - smtbmc bitwuzla cover
     - 30
     - every cover reached, the last at step 20, 19 s
   * - ``arb_reach_pf``, ``arb_reach_sriov``, ``arb_reach_ring``
     - as above
     - smtbmc cover
     - 24, 24, 24
     - every cover reached, 5 s, 337 s and 8 s. The last SR-IOV cover, the watched admin SQ's
       grant after another function's, is reached at step 12
   * - ``sim_fetch_s<n>``
     - full package, 4 queues, 40,000 cycles, seeds 1 to 3, every invariant but the buffer words
     - Verilator
     - none
     - pass, 21 to 25 s each
   * - ``sim_fetch_small_s<n>``
     - proof package, 4 queues, 40,000 cycles, seeds 1 to 3, every invariant
     - Verilator
     - none
     - pass, 1 to 2 s each
   * - ``sim_fetch_ids_s<n>``
     - package of ``fetch_once_ids``, 4 queues, 40,000 cycles, seeds 1 to 3, every invariant
     - Verilator
     - none
     - pass, 3 s each
   * - ``sim_arb_pf_s<n>``, ``sim_arb_sriov_s<n>``, ``sim_arb_ring_s<n>``
     - 1 function of 16 I/O SQs, 4 functions of 8, 1 function of 16 in groups of 4, 100,000
       cycles, seeds 1 to 3
     - Verilator
     - none
     - pass

The simulations bind ``mbo_sq_fetch_fv_sva`` and ``mbo_sq_arb_fv_sva`` to the harnesses. The
fetcher simulation also binds the fetcher's own checker, and it varies the claim rate and the
parser stalls by phase so that slots are reused with the ring nearly empty as well as full. The
arbiter checker tests every target and rival pair, not only the watched one. ``make formal`` runs
up to ``FORMAL_JOBS`` jobs at once (the number of cores by default), in the order of the job list
with the proofs first, prints each result as its job finishes and ends with a count line. A
failure, an error, a time-out (``FORMAL_TIMEOUT``, 900 s a job) or an unreached cover fails the
target. The count and time of the whole target in the suite run are given in the README under
Measured results. You can run a subset
by setting ``FORMAL_PROOFS`` and ``FORMAL_SIMS`` on the ``make formal`` command line to the rows of
``dv/formal/formal.mk`` that you want. A failed induction step
does not always come with a trace from reset, because the base case covers the reset cycle only.
To tell a fault from a missing invariant, set the ``prove`` options of ``dv/formal/sq_fetch.sby``
to mode ``bmc`` with a depth of about 30 and run it again.
The engine can stop while it writes the Yosys witness file of an induction trace at 8 slots, and
the job then reports ``ERROR`` in place of ``FAIL``. The VCD trace is written before that.

Planted faults
--------------

``make mutants`` plants one-line faults in copies of the RTL and checks that a unit test catches
each of them. The faults are listed in ``dv/mutants/mutants.tsv``, one row per fault with its unit,
file, old line, new line, class, test and status. Every row is a deliberate test bug. It is applied
only to a copy under the build folder, and the product RTL never contains it.

Drawing the lines
~~~~~~~~~~~~~~~~~

The lines were drawn once by ``dv/mutants/draw.py`` and are not drawn again. A survivor is not
redrawn, and the RTL is not changed to remove it. The candidates of a unit are the lines of its
folder under ``rtl/`` that lie inside an always block or an assign statement and occur once in
their file. Comments, declarations, blank lines and lines holding only ``begin``, ``end`` or
``else`` are left out. A line is control when it is an ``if``, ``case`` or ``for`` header, a case
item or the end of a condition, or when the signal it assigns is named as a valid, ready, enable,
state, count, pointer, grant or similar flag (the word list is in the script). Every other line is
data. The 30 faults are shared among the units in proportion to their candidate lines by largest
remainder. Each unit takes half of its share as control, and the odd halves go to the largest
units until 15 of the 30 are control. The script calls ``shuf`` once per unit and class with a
random source seeded by the unit and class names, so the draw can be repeated on the commit it was
made on. The new line of each row was then written by hand as an inverted condition, a swapped
operator, an off-by-one, a wrong bit, a dropped term or a stuck value.

.. list-table:: Share per unit
   :header-rows: 1

   * - unit
     - candidate lines
     - faults
     - control
   * - regs
     - 347
     - 3
     - 2
   * - qctx
     - 356
     - 3
     - 2
   * - sq_arb
     - 199
     - 1
     - 0
   * - sq_fetch
     - 135
     - 1
     - 0
   * - cmd_parse
     - 490
     - 4
     - 2
   * - prp_walk
     - 510
     - 4
     - 2
   * - rd_mover
     - 270
     - 2
     - 1
   * - wr_mover
     - 323
     - 2
     - 1
   * - cpl
     - 433
     - 3
     - 2
   * - intr
     - 281
     - 2
     - 1
   * - host_port
     - 155
     - 1
     - 0
   * - ctrl
     - 353
     - 3
     - 2
   * - common
     - 173
     - 1
     - 0

``rtl/top`` and ``rtl/common/asap7`` have no share. The top is wiring of the whole block, so each
of its faults would need a top testbench build of 10 to 20 minutes. The asap7
folder holds simulation models of the memory macros, not product logic.

Running the faults
~~~~~~~~~~~~~~~~~~

The target first builds the unit bench of every test named in the table in the normal build folder
and runs it with its suite command line (``+SEED=1``). Each of these tests must pass without a
fault, otherwise the target fails before any fault is planted. When ``make test`` has already
passed the test with the same command on the current binary, that run counts and the test is not
run again. The suite records the SHA-256 hash of the binary as each test starts, and a test whose
binary no longer has that hash is run again. Then, for each row, the runner:

#. finds the old line by its text with white space collapsed, first in the named file and
   otherwise anywhere in the unit's folder, and fails when it does not occur exactly once,
#. copies ``Makefile``, ``rtl``, ``dv``, ``model`` and ``syn`` to
   ``$(BUILD_DIR)/mutants/<id>/src`` and replaces the line, keeping its indentation,
#. checks that the copy differs from the tree in that line only,
#. builds the named bench in the copy with its own build folder and the suite's build flags, and
#. runs it with the command line of the suite and judges the result.

.. list-table:: Outcomes
   :header-rows: 1

   * - outcome
     - condition
   * - killed
     - the test fails: a ``FAIL`` line, no ``PASS`` line, a nonzero exit, an assertion or the
       bench's own cycle watchdog
   * - proved
     - the test passes and eqy proves the fault equivalent with the proof named in the row
   * - waived
     - the test passes and the row gives the reason (at most two rows)
   * - survived
     - the test passes and the row is neither proved nor waived
   * - error
     - the line is missing or not unique, the copy differs elsewhere, the build fails, the run
       crashes, or a wall-clock limit is hit (2,400 s a build, 600 s a run)

The target prints one line per fault as it finishes and a closing count line, and it fails on any
survivor or error. ``MUTANT_JOBS`` faults run at once (``JOBS`` by default), each building with
``MUTANT_BUILD_JOBS`` threads (1 by default). The faults that took longest in
``dv/mutants/durations.txt`` start first, and a fault without a record there takes its test's time
from ``dv/tests/durations.txt``. Each run writes the times again to
``$(BUILD_DIR)/mutants/durations.txt``. The check of the named tests on the unmodified tree runs
on the same number of jobs and writes its coverage data to the mutant build folder, so it leaves
the suite's data alone. You can run some rows alone with ``make mutants MUTANT_ONLY="m02 m06"``.

When a fault has ended, the runner deletes its copy of the tree and its build, about 300 MB each,
and keeps only the logs. ``--keep-copies`` of ``dv/mutants/run_mutants.py`` keeps them. ``.ci/run``
prints the free disk space before the checks and before the faults.

The benches that carry faults are compiled one model file at a time (``--output-groups 0``), in
the suite and in every copy. Verilator writes the absolute path of every source into the messages
and cover points of its C++, so the runner passes ``SOURCE_ROOT`` with the path of the tree, and
the build of a copy writes that path back into the generated files before it compiles them. A
fault then changes one or a few files, ccache serves the others from the suite's build, and a
fault costs its Verilator run, a small recompile and the test. Note that the messages of a fault's
run name the files of the tree, whose planted line differs from the copy.

In the unit benches compiled at ``-O1``, a generated file that holds only pieces of timed initial
blocks, the bench's test sequence, is compiled as slow code at ``-O0`` with the slow precompiled
header. ``dv/unit/common/sequence_opt.py`` picks these files after each Verilator run, in the suite
and in every copy alike, so a fault does not change the level of a file it leaves alone.

Survivors and waivers
~~~~~~~~~~~~~~~~~~~~~

The table gives, for each fault that needs a particular test, watchdog or phase, the test or the
reason that settles it. Two of them are waived.

.. list-table::
   :header-rows: 1

   * - row
     - settled by
   * - m02 (doorbell update kill in the pending-tail table)
     - killed by the step of ``tb_mbo_regs_ctrl`` that rings the admin SQ at 20 offsets across
       the create and delete of another CQ and expects exactly one commit with the written value
       each time
   * - m11 (list slots reset as busy)
     - killed by the 1,000,000-cycle watchdog of ``tb_mbo_cmd_parse``
   * - m22 (completion idle without the CQ list term)
     - killed by the check in ``tb_mbo_cpl_wr`` (steps 1 and 2, where no CQ is full) that a
       claimed completion keeps its function busy from 16 cycles after the claim reply until its
       tag is freed
   * - m23 (inverted epoch of a posted completion)
     - killed by ``tb_mbo_cpl_park``, whose step 5 expects ``ERR_CPL_CQ_ABSENT`` for a deleted CQ
   * - m24 (inverted MSI-X BAR read select)
     - killed by the 1,000,000-cycle watchdog of ``tb_mbo_intr``
   * - m16 (wrong function of a list slot)
     - killed by the 5,000,000-cycle watchdog of ``tb_mbo_prp_walk_list``
   * - m06 (CQ operation default of all ones)
     - waived, because the value field of a CQ operation is read only for a head update, which
       always sets it, and otherwise reaches only the info field of a record that is never valid
   * - m09 (list slot pick default of all ones)
     - waived, because the default differs only while every list slot is busy, and then it reaches
       the offered slot only for a command without a list, whose slot field is forced to zero

No eqy proof was written for m06 or m09. Both faults change registered state (the CQ pipeline's
operation and the offered list slot), so a proof would need a sequential strategy with invariants
on the pipeline, and the two waivers rest on the reasoning above.

Results
~~~~~~~

The planted faults of the suite run are given in the README under Measured results.

Checker probes
~~~~~~~~~~~~~~

A probe is a one-line fault aimed at one assertion. It breaks the rule that the assertion states
in the RTL the assertion watches, to show that the assertion can fail. The probes are listed in
``dv/mutants/probes.tsv``, in the format of the fault table with the assertion in place of the
class, and every row is a deliberate test bug. ``make probes`` runs them through the same runner,
one at a time (``PROBE_JOBS``), in copies under ``$(BUILD_DIR)/scratch``, after it has passed
each named test on the unmodified tree. It is not part of ``make mutants`` or CI. You can run some rows alone with ``make probes PROBE_ONLY="p06 p11"``.

The copies are built with the build's ``COVERAGE``, and each run of a fault is given
``+verilator+error+limit+20``, so the run goes on past its first assertion failure. The runner
reads the failures from the log in their order. The first failure and every assertion that failed
at the same time form the first cycle. A bench check prints no time, so it forms a first cycle of
its own.

.. list-table:: Probe outcomes
   :header-rows: 1

   * - outcome
     - condition
   * - fires
     - the probe's assertion is in the first cycle
   * - other
     - another check fails first, and the runner gives the time at which the probe's assertion
       failed later, if it did
   * - survives
     - the test passes and no check fails
   * - error
     - as for ``make mutants``, except that a run stopped at the wall-clock limit is judged by its
       log when the log holds a failure

The target fails when an outcome differs from the first word of the row's status.

.. list-table:: Probe results
   :header-rows: 1

   * - row
     - fault
     - checker
     - bench
     - result
   * - p01
     - the grant's ready output keeps every qualified request, not only the lowest
     - ``a_grant_onehot``
     - ``tb_mbo_host_port``
     - fires, with ``a_ready_copy`` and ``a_take_kind``
   * - p02
     - the ready copy falls back to the valid clients instead of the qualified requests
     - ``a_take_granted``
     - ``tb_mbo_host_port``
     - fires, with ``a_ready_copy``, ``a_take_kind`` and ``a_no_grant_while_held``
   * - p03
     - the ready copy masks the requests with its inverted pointer taken as it is
     - ``a_index_granted``
     - ``tb_mbo_host_port``
     - fires, with ``a_ready_copy`` and ``a_take_kind``
   * - p04
     - the ready copy stores its pointer without the inversion
     - ``a_ready_copy``
     - ``tb_mbo_host_port``
     - fires, with ``a_index_granted`` and ``a_take_kind``
   * - p05
     - the read mover's address slice is popped by the grant of any read client
     - ``a_address_held``
     - ``tb_mbo_host_port``
     - fires alone
   * - p06
     - a held read moves on offer without the check of its stop
     - ``a_offer_not_stopped``
     - ``tb_mbo_host_port``
     - fires, with ``a_offer_order``, ``a_block_behind_held`` and ``a_settle_issue``
   * - p07
     - a blocked grant is not queued for its internal answer, only a cancel is
     - ``a_block_queued``
     - ``tb_mbo_host_port``
     - fires alone
   * - p08
     - the address register loads the grant's pick in place of the held address
     - ``a_aw_match``
     - ``tb_mbo_host_port``
     - fires, with ``a_offer_order`` of the write side and of the read side
   * - p09
     - a cancelled write burst is sent on the bus instead of dropped
     - ``a_w_issued``
     - ``tb_mbo_host_port``
     - other: the bench's W beat check fails at a beat of the cancelled burst and stops the run,
       and no assertion fails before it
   * - p16
     - every client W beat goes to the bus, blocked bursts included
     - ``a_w_issued``
     - ``tb_mbo_host_port``
     - other: the bench's W beat check fails at a beat of the blocked burst and stops the run,
       and no assertion fails before it
   * - p10
     - the descriptor room leaves out the answers owed
     - ``a_desc_room``
     - ``tb_mbo_wr_mover``
     - fires alone
   * - p11
     - the record room leaves out the answers owed
     - ``a_record_room``
     - ``tb_mbo_wr_mover``
     - fires alone
   * - p12
     - a chunk request is started without a free request slot
     - ``a_walk_room``
     - ``tb_mbo_wr_mover``
     - fires alone
   * - p13
     - a context with a request in flight may ask again
     - ``a_walk_once``
     - ``tb_mbo_wr_mover``
     - fires alone
   * - p14
     - the close answer takes its tag from the close input instead of the pending close
     - ``a_close_answer_known``
     - ``tb_mbo_rd_mover``
     - fires alone
   * - p15
     - the drain steps without an active command
     - ``a_beat_owed``
     - ``tb_mbo_rd_mover``
     - other: ``a_head_owner`` fails first, and ``a_beat_owed`` fails later alone
   * - p17
     - the write side holds one AW more than ``WR_HELD_DEPTH``
     - ``a_w_lead``
     - ``tb_mbo_host_port``
     - fires alone, with W nine bursts ahead
   * - p18
     - W beats wait while an AW is offered and not taken
     - ``a_w_no_wait``
     - ``tb_mbo_host_port``
     - fires alone
   * - p19
     - a held write is cancelled at a bus master clear even when its W beats have begun
     - ``a_cancel_unbegun``
     - ``tb_mbo_host_port``
     - fires, with ``a_cancel_held``
   * - p20
     - held writes are never cancelled at a bus master clear
     - ``a_offer_committed``
     - ``tb_mbo_host_port``
     - fires, with ``a_offer_enabled`` and ``a_held_disabled_stays``
   * - p21
     - the shared ID's I/O read waits while an admin read of that ID is out
     - ``a_admin_passes``
     - ``tb_mbo_sq_fetch``
     - other: the bench's admin pass check fails at the AR handshake of the fifth admin read past
       the waiting I/O read and stops the run a cycle before the assertion would fail
   * - p22
     - the admin wait list never clears the listed flag of an SQ that leaves
     - ``a_admin_list_state``
     - ``unit_sq_arb``
     - fires alone
   * - p23
     - every function's admin SQ is offered while the list holds one
     - ``a_admin_list_head``
     - ``unit_sq_arb``
     - fires alone
   * - p24
     - an SQ that joins in the cycle the head leaves is dropped from the queue
     - ``a_admin_list_order``
     - ``unit_sq_arb``
     - fires alone
   * - p25
     - the admin wait hold never masks the other functions' I/O
     - ``a_admin_wait_bound``
     - ``unit_sq_arb``
     - fires alone

Every fault in the table is caught by some check. The results of p01 to p24 are from ``make
probes COVERAGE=0 JOBS=1`` with seed 1 at commit f0582f8, whose 24 rows took 30.7 minutes on one
job after the bench builds, beside layouts on the other cores: 20 fire and 4 are caught by another
check first. Rows p23 and p25 were run again at commit 4312277 with ``PROBE_ONLY="p23 p25"`` and
COVERAGE=0, and both fire alone in their cycle (6.1 minutes on one job). The other rows were not
run at the present RTL.

The stop at release phase of ``tb_mbo_host_port`` catches p06, and the closed record port phase
of ``tb_mbo_wr_mover`` catches p11. Both phases pass without a fault.

* The stop at release phase queues four read mover reads behind a held AR channel, then stops every read mover ID in
  the cycle that opens AR ready again, with AR ready forced high for that cycle. It expects one
  read issued and three answered inside, and it fails unless a held read was cancelled in the
  cycle that freed the address register.
* The closed record port phase holds the error port ready
  low for 4,000 cycles while 4 commands with bytes past their length and 16 closed tags send data,
  with walker latency up to 40 cycles. It then opens the port and runs until idle with every
  record checked as usual, and it fails unless the record queue was full in at least one cycle.

Note the following limits of the assertions probed.

* ``a_ready_copy`` adds no detection of its own. The arbiter's grant is one-hot at
  ``grant_index`` whenever ``take`` is set and zero otherwise, so a ready vector that differs from
  the grant also fails ``a_grant_onehot``, ``a_take_granted`` or ``a_index_granted`` in the same
  cycle.
* ``a_aw_match`` checks the same AW offer as ``a_offer_order`` of the write side's address
  checker, and no probe made one fail without the other.
* ``a_w_issued`` was not seen to fail. Every fault tried that breaks its rule puts a wrong W beat
  on the bus, and the bench's W beat check, which matches bus beats to writes by their data,
  stops the run at that beat. The probes were not run in the top-level testbench.
* ``a_w_lead`` takes its bound from ``WR_HELD_DEPTH``, so it fails on p17 only because the bench
  instance keeps the depth of the package. A raised depth in the package moves the bound with it.
  The host models of the top-level testbench and of ``tb_mbo_intr``, which check the eight bursts
  of the specification, fail when their bound is lowered (to 4 in ``bme_clear_queued`` and to 6
  in ``tb_mbo_intr``). A raised held AW depth did not make the top-level model fail (see Testbench
  checks against planted faults), and no fault has been planted against the model of
  ``tb_mbo_intr``.
* ``a_cancel_unbegun`` and ``a_offer_committed`` fail only in the same cycle as assertions of the
  address checker.
* ``a_admin_passes`` adds no detection in the fetcher bench, whose own check of the same rule stops
  the run first. No fault has been planted against the admin wait list assertions of the SR-IOV
  proof harness.
* ``a_beat_owed`` was seen to fail only after a drain assertion.

Testbench checks against planted faults
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four checks of the top-level testbench were run against one-line faults in the RTL. They are the
scoreboard's bus master check, the W lead check of the host memory model, the MSI-X merge tests
and the offer-cycle tracker, which gives the scoreboard the cycle in which a command stream or
mailbox entry was first offered. Every fault is a deliberate test bug that breaks the rule the
check guards. Each was applied to a copy of the tree outside the repository and built alone in
the PF build, and the product RTL never contains it. The faults are not part of ``make probes``
or CI, because the probe runner builds unit benches only.

Each copy was built with ``make COVERAGE=0 JOBS=1 TB_JOBS=1 <build>/tb_pf/Vtb_top``, and each test
was run as ``Vtb_top +TEST=<name> +SEED=<seed>`` and judged by ``dv/verdict.sh``. The unmodified
tree passes ``bme_clear_queued`` at seeds 1 to 6 and ``aw_wait_for_w``, ``aw_after_w``,
``aw_only_with_w``, ``msix_merge_mask``, ``msix_merge_threshold``, ``parse_mbx_disable``,
``parse_mixed_disable``, ``disable_held_stream`` and ``disable_traffic`` at seed 1. The outcomes
are those of the checker probes. A fault fires when the aimed check is among the first failures.

.. list-table:: Testbench checks against planted faults
   :header-rows: 1

   * - check
     - file
     - old text
     - new text
     - test
     - seed
     - outcome
   * - bus master check
     - ``rtl/host_port/mbo_host_port_addr.sv``
     - ``assign held_enabled = held_bus_en || held_commit;``
     - ``assign held_enabled = held_bus_en || held_commit || COMMITS;``
     - ``bme_clear_queued``
     - 1, 2, 4, 5, 6
     - survives
   * - bus master check
     - as above
     - as above
     - as above
     - ``bme_clear_queued``
     - 3
     - other: ``a_held_disabled_stays``, ``a_offer_enabled`` and ``a_offer_committed`` fail in
       cycle 6415 at the AW offer of ID 8, and the bus master check fails at its handshake in
       cycle 6432
   * - bus master check
     - as above
     - as above
     - as above
     - ``bme_clear``
     - 1
     - survives
   * - W lead check
     - ``rtl/host_port/mbo_host_port_pkg.sv``
     - ``localparam int WR_HELD_DEPTH = 8;``
     - ``localparam int WR_HELD_DEPTH = 9;``
     - ``aw_wait_for_w``, ``aw_after_w``, ``aw_only_with_w``, ``d2h_interleave``,
       ``cpl_after_last_beat``, ``first_release_rw``, ``d2h_interleave_32_tags_slow_b``,
       ``disable_queued_write``
     - 1
     - survives
   * - W lead check
     - as above
     - as above
     - ``localparam int WR_HELD_DEPTH = 9;``
     - ``bme_clear_queued``
     - 1 to 6
     - survives
   * - W lead check
     - as above
     - as above
     - ``localparam int WR_HELD_DEPTH = 16;``
     - the tests of the depth 9 rows
     - as there
     - survives
   * - ``msix_merge_mask``
     - ``rtl/intr/mbo_intr.sv``
     - ``pending_next[event_vector] = 1'b1;``
     - ``pending_next[event_vector] = pending_next[event_vector] || !vector_mask[event_vector];``
     - ``msix_merge_mask``
     - 1
     - fires: PBA bit 1 reads 0 while the table entry masks the vector (cycle 7776), and no
       message follows the unmask (cycle 9788)
   * - ``msix_merge_threshold``
     - ``rtl/intr/mbo_intr_coalesce.sv``
     - ``if (op_s2.immediate || state_s2.count == setting_s2.threshold) begin``
     - ``if (op_s2.immediate || state_s2.count + 1'b1 == setting_s2.threshold) begin``
     - ``msix_merge_threshold``
     - 1
     - fires: a message after 3 of 4 CQEs at THR 3 (cycle 8103)
   * - offer-cycle tracker
     - ``rtl/cmd_parse/mbo_cmd_parse_offer.sv``
     - ``mbo_reg_slice #(``
     - ``mbo_skid #(``
     - ``parse_mixed_disable``
     - 1
     - fires: a command first offered in cycle 3482, after the disable had begun by cycle 3479,
       together with the scoreboard's check of a second hand-over after the disable
   * - offer-cycle tracker
     - as above
     - as above
     - as above
     - ``disable_held_stream``
     - 1
     - other: CSTS.RDY is still set 20,000 polls after the disable (cycle 103727). The tracker
       check fails in cycle 103730, and the run ends at the watchdog
   * - offer-cycle tracker
     - as above
     - as above
     - as above
     - ``parse_mbx_disable``
     - 1
     - other: the test's check that the disable did not wait for the held mailbox (cycle
       106564), then the tracker check on the mailbox in cycle 106568
   * - offer-cycle tracker
     - ``rtl/cmd_parse/mbo_cmd_parse_head.sv``
     - ``assign need_rel = !head_old && !head.discard && (head.admin || head_valid_cmd) && !need_hold;``
     - ``assign need_rel = !head.discard && (head.admin || head_valid_cmd) && !need_hold;``
     - ``disable_traffic``
     - 1
     - other: ``a_release_epoch_current`` of the parser checker fails in cycle 48878, and the
       tracker check fails alone in cycle 48879 at the first command handed over after the
       disable
   * - offer-cycle tracker
     - as above
     - as above
     - as above
     - ``parse_mixed_disable``, ``parse_mbx_disable``, ``disable_held_stream``
     - 1
     - survives

Note the following about these results.

* The held write fault leaves ``bme_clear_queued`` unchanged at seeds 1, 2, 4, 5 and 6, each log
  equal to that of the unmodified tree but for the run time. In those runs no held write reached
  the head of the held queue without begun W beats after the clear, so no held write was
  cancelled and the fault had nothing to change. The test's own count of writes after the clear
  passes at seed 3 as well (7 of the 9 allowed).
* None of the tests run made the W lead check fail. Only ``bme_clear_queued`` and
  ``aw_wait_for_w`` report the largest lead, which is 5 bursts in the first, whose AWREADY is held
  for 120 cycles, and 2 in the second, far short of the bound of eight. ``a_w_lead`` takes its bound from
  ``WR_HELD_DEPTH`` and moves with this fault, so the host models are the only checks of the
  bound of eight.
* The tracker check failed alone only with the ``need_rel`` fault, one cycle after the parser's
  assertion. With the skid fault it fails in the same cycle as the check of a second hand-over,
  which does not read the tracker.

Coverage
--------

Every test binary of ``make test`` is built with Verilator's ``--coverage-line`` and
``--coverage-user``, and each test writes its own data file, ``build/cov/<test>.dat``, through the
``+verilator+coverage+file+`` plusarg that the suite list adds to its command. ``make test``
clears that folder before it starts. ``make coverage`` then merges the files of the last run with
``verilator_coverage --write`` into ``build/cov_merged.dat``, writes an annotated copy of the
sources to ``build/cov_annotate``, and prints the figures, so the suite runs only once. Toggle
coverage is not collected. You build without instrumentation with ``COVERAGE=0``, in which case
``make coverage`` fails for want of data.

The eight longest PF tests run from a second PF build without instrumentation
(``build/tb_pf_fast``), because instrumentation about doubles their run time. They are
``list_read_bw``, ``list_read_bw_offset``, ``list_read_bw_interleave``, ``perf_rand_read``,
``coal_load``, ``arb_wrr_shares``, ``arb_rr_bound`` and ``disable_list_leak``, and the list is
``TB_FAST_TESTS`` in ``dv/tb/tb.mk``. Their coverage is not in the figure, and ``make coverage``
names each of them. You run one of them from that build with
``make tb-test-<name> TB_FAST=1``.

What is counted
~~~~~~~~~~~~~~~

The figures are of the shipped RTL only: every file under ``rtl/`` except ``rtl/common/asap7``,
which holds the simulation models of the memory macros. Points in testbench, model, assertion
and cover code are left out. A point is identified by its file, line, column and kind, and its
counts are summed over every instance, every test and both builds, so a line of a parameterized
module counts once.

Verilator writes two kinds of points from ``--coverage-line``. A line point (type ``line``)
stands for a block of statements, either the statements directly in a process or function
(comment ``block``) or those of one arm of a decision (comments ``if``, ``elsif``, ``else`` and
``case``), and it lists the source lines of those statements. A branch point (type ``branch``)
stands for the ``if`` or ``else`` arm of an if statement, including an ``else`` that is not
written, or for the ``cond_then`` or ``cond_else`` arm of a ``?:`` operator. Verilator gives some
arms a line point and others a branch point, so the report does not go by the type:

* A line is a source line that some ``block``, ``if``, ``elsif``, ``else`` or ``case`` point
  lists. It is hit when at least one of those points was hit. The generate header that Verilator
  lists ahead of the arms inside a generate loop is not counted.
* A branch is every point whose comment is ``if``, ``elsif``, ``else``, ``case``, ``cond_then``
  or ``cond_else``: each arm of every if (an unwritten ``else`` included), each case item, the
  default included, and both arms of every ``?:``. It is hit when its count is not zero.
  ``block`` points are not branches.

The bar is 90 % of lines and 90 % of branches over the whole RTL. The report prints both figures
for each ``rtl/<unit>`` folder and in total, and the six longest uncovered stretches of each unit.
It fails below the bar, when a test in the suite list has no data file (a test in
``dv/tests/known_issues.txt`` that failed is named and left out, because a failing test writes no
data), when a line of the merged file cannot be parsed, when no RTL point is found, and when
``verilator_coverage`` fails.

Exclusions
~~~~~~~~~~

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line with its reason. An entry
names a file and the text of a line, which must occur exactly once in that file, so an entry
survives edits elsewhere in the file. A ``line`` entry takes every point that starts on that line
and a ``block`` entry every point from that line to its matching ``end``. The report fails when an
entry's text is missing or not unique, when it matches no point, and when a point it takes was
hit, because a hit shows that the code is reachable. Only code that no input sequence can reach
is excluded. As reported in "Automatic Test Bench Generation for Validation of RT-level
Descriptions: an Industrial Experience" (section 3, Experimental results), the branches left
after directed and random tests are mostly unreachable defaults and reset code, and each entry
says which of these it is.

Cover points
~~~~~~~~~~~~

The cover points are covergroups and cover properties in checker modules under
``dv/coverage``, bound by ``dv/coverage/mbo_cov_bind.sv`` to the top level and to a few units.
They are built into the top-level testbench only. Verilator's ``get_coverage()`` returns 0, so the
report reads each bin and cover property from the coverage data. It prints the count of every
cover point and lists every one that was not hit, with its reason from the exclusion file (lines
of the form ``cover | <point> | <reason>``). It fails when a cover point named in the checker files
is missing from the data, when an unhit point has no written reason and when a point listed as
unhit was hit.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - cover point
     - bound to
     - bins
   * - ``cg_queue_size``
     - ``mbo_nvme``
     - SQ and CQ creates at sizes 2, 3 to 16, 17 to 64, 65 to 256, 257 to 4,096, 4,097 to 65,535
       and 65,536 entries, crossed with the queue kind
   * - ``cg_claim``
     - ``mbo_nvme``
     - claims of 1 to 8 entries, admin and I/O, starting at slot 0 or later
   * - ``cg_sq_claim``
     - ``mbo_qctx_sq``
     - what bounds a claim (the arbiter's limit, the ring end, the 4 KiB page end, the tail, or
       nothing to fetch), its size, and claims that wrap the ring
   * - ``c_cq_full``, ``c_cq_wrap``
     - ``mbo_nvme``
     - a post that finds its CQ full, and a post after the CQ has wrapped (phase 0)
   * - ``cg_prp``
     - ``mbo_nvme``
     - every page size from 4 KiB to 64 KiB crossed with one page, PRP2 a page and PRP2 a list,
       and PRP1 at offset 0, inside the first 32 bytes and further into the page
   * - ``cg_list``
     - ``mbo_nvme``
     - list PRP2 at offset 0 or further in, and a list that ends before the last slot of its first
       page, ends with data in that last slot, or chains, crossed with the page size
   * - ``c_read_*``
     - ``mbo_prp_list``
     - list reads issued for a chain slot alone, a lead group, a group that carries the chain
       slot, a group on a chained page and a last group
   * - ``cg_list_lookup``, ``cg_list_hit``, ``c_lookup_blocked``
     - ``mbo_prp_list``
     - list cache lookups that hit (per bank), find the command closed, find the error, or wait
       for the fill, and a hit held for a bank fill
   * - ``cg_list_refill``, ``c_generation_drop*``, ``c_chain_*``, ``c_read_error_*``, ``c_bad_*``
     - ``mbo_prp_list_read``
     - bank refills after the first group (per bank), late beats dropped for a killed slot or an
       older generation, chain slots found in a group or alone, read errors on group and chain
       reads, and bad entries and chain pointers
   * - ``c_release_ok``, ``c_release_error``
     - ``mbo_prp_list``
     - list commands released with and without a failed list
   * - ``cg_host_error``
     - ``mbo_nvme``
     - SLVERR and DECERR on each host access kind (data read, fetch, list read, data write, CQE
       write, MSI-X write)
   * - ``cg_record``
     - ``mbo_nvme``
     - every error and event code on the error stream
   * - ``c_due_*``, ``c_event_counted``, ``c_tick_aged``, ``c_event_stopped``
     - ``mbo_intr_coalesce``
     - messages due at once, by threshold and by time, CQEs counted and timers aged without a
       message, and CQEs of a stopping function
   * - ``c_pending_*``, ``c_unmask_eligible``, ``c_two_pending``, ``c_message_start``
     - ``mbo_intr``
     - pending vectors held by the vector mask, the function mask, INTMS and a cleared MSI-X
       enable, a held vector that becomes eligible, two vectors pending at once, and a message
       start
   * - ``cg_state``, ``c_reset_traffic``
     - ``mbo_nvme``
     - every change of a function's controller state (enable, failed enable, disable start and
       end, shutdown start and end, disable after shutdown, function-level reset start and end),
       crossed with I/O commands in flight or not, and ``rst_n`` asserted with commands in flight
   * - ``cg_fn_grant``
     - ``mbo_nvme``, SR-IOV
     - grants to each of the 32 functions and grants that switch function
   * - ``cg_fn_arb_grant``, ``c_fn_*``, ``c_new_round``, ``c_credit_spent``,
       ``c_two_functions_waiting``
     - ``mbo_sq_arb_fn``, SR-IOV
     - grants per function in the function round robin, a function with work held at its
       outstanding limit, another function granted meanwhile, the hold released, a new round,
       a function that has spent its credit while another still has some, and two functions
       waiting at once

``cg_fn_grant`` is sampled from a clocked process ahead of the update of the last granted
function. With a clocking event of its own, the sample would read that register after the update,
and its ``other`` bin would stay at 0 while grants go to seven functions.

Directed cover tests
~~~~~~~~~~~~~~~~~~~~

The tests below aim at points that the other tests leave unhit. ``cover_event_stopped`` does not
hit ``c_event_stopped``, whose window no test times. Each checks every
command, byte and record against the reference model and the scoreboard as the other tests do.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - test
     - build
     - stimulus
   * - ``cover_pages_8k``, ``cover_pages_16k``, ``cover_pages_32k``, ``cover_pages_64k``
     - PF
     - at one page size, in both directions: a one-page transfer, a two-page transfer with PRP2
       a page, a list of two entries at the start of its page, a list of three entries in the
       last three slots of its page, and three entries over two list pages (two slots in the
       first)
   * - ``cover_chain_errors``
     - PF
     - 1.5 MiB transfers with the list at offset 2,048, so the chain slot of the first list page
       is read alone: SLVERR on the 512 bytes that end with that slot, and a chain pointer with
       bits 2:0 set to 4, which the model predicts as a list entry error at the chain slot
   * - ``cover_big_queues``
     - PF
     - an SQ and a CQ of 4,097 entries with 4,225 commands, so both wrap, then the SQ tail
       doorbell written four times with the current tail
   * - ``cover_msix_off``
     - PF
     - a vector held pending by its table mask while ``cfg_msix_en`` is cleared, unmasked while
       MSI-X is off, and sent once when MSI-X is enabled again
   * - ``cover_event_stopped``
     - PF
     - host memory answering after 3,000 cycles and CC.EN cleared once a CQE write has been
       issued, so its write response arrives while the function is disabling
   * - ``cover_fn_all``
     - SR-IOV
     - all 32 functions enabled with one busy I/O SQ each, weights 0 to 3, and every odd
       function held at an outstanding limit of 2
   * - ``cover_fn_states``
     - SR-IOV
     - an enable of function 1 with MPS 5 while I/O commands of function 0 are in the back end,
       EN cleared and a correct enable, then a function-level reset of function 2 with no
       command in flight

Results
~~~~~~~

The line, branch and cover-point figures of ``make coverage`` over the suite run, counted as
above, are given in the README under Measured results. Each of the six unhit cover points has its reason in ``dv/coverage/exclusions.txt``.

.. list-table:: Unhit cover points
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - reason
   * - ``cg_state.cp_change.failed_off`` and its two crosses with traffic
     - cannot occur, because a disable or a function-level reset of a failed function passes
       through disabling or resetting
   * - ``c_event_stopped``
     - needs the disable to start in the one or two cycles between an event passing the stop check
       and its S2 stage, which no test times
   * - ``c_fn_at_limit_other_granted``
     - needs another function's grant in the one cycle in which a function sits at its limit
   * - ``cg_sq_claim.cp_bound.empty``
     - needs the SQ's context to change between the arbiter's grant and the claim's S2 stage

Instrumentation cost was measured on ``unit_sq_arb``, with the plain and the instrumented binary
run at the same time on a loaded machine. It took 42.3 s of CPU time without coverage and 103.6 s
with it, 2.4 times as much. On the PF testbench ``list_read_bw`` ran at 1,075 cycles per CPU second
instrumented and 2,343 without instrumentation, and the warm-up of ``perf_rand_read`` at 600 and
1,000, each over a stretch of 60,000 to 280,000 cycles on a loaded machine.

Coverage-directed search
------------------------

Knob-driven test
~~~~~~~~~~~~~~~~

The ``knobs`` test runs random traffic whose shape comes from a knob file, named on the command
line with ``+KNOBS=<file>``. The file holds one ``name value`` pair a line, and lines that begin
with ``#`` are comments. A name that the test does not know, a line it cannot parse or a missing
file fails the run. Knobs that are not in the file keep their defaults. You run one case with::

   make tb-test-knobs TB_SEED=1 TB_RUN_ARGS=+KNOBS=dv/tests/cases/read_error_offset.knobs

The test uses the host driver, host memory, back end, firmware model, reference model and
scoreboard of the other tests, and it ends with the final checks of ``final_check`` on every
function, so each run is checked against the model like any other test. It enables the listed
functions at the chosen page size, creates the queue pairs, starts one traffic thread per SQ and
waits for every command to complete. A disable point clears CC.EN of function 0 under traffic,
checks that every tag returns (one function only), enables again and runs a second round on new
queues. A reset point asserts ``rst_n`` under traffic and starts again from a new model.

With coalescing on, every vector is checked against its acknowledged CQEs. A vector never sends
more messages than it has CQEs. Because a vector that becomes due while its message is pending
shares that message, the message count has no other floor. Where every CQE makes its vector due
(THR 0, TIME set, CD or vector 0), a message must be issued after the vector's last CQE. With THR
1 or more and no TIME, at least one message must be sent once THR + 1 CQEs are counted beyond
the THR that each disable can drop. A frame that holds an injected host memory error is kept
out of the frame pool but stays owned by its command. The test runs in both builds, and in the SR-IOV
build ``functions`` sets how many functions carry traffic.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - knob
     - effect
     - search range
   * - ``functions``
     - functions enabled and loaded (1 in the PF build)
     - 1
   * - ``mps``
     - CC.MPS, page size ``4096 << mps``
     - 0 to 4
   * - ``queues``, ``commands``
     - I/O queue pairs per function, commands per SQ
     - 1 to 16, 2 to 16
   * - ``sq_depth_min``, ``sq_depth_max``, ``cq_depth_min``, ``cq_depth_max``
     - SQ and CQ sizes, drawn per queue
     - 2 to 16, 2 to 64
   * - ``gap_max``, ``db_pct``, ``db_per_cmd``, ``head_db_pct``
     - cycles between submissions on one SQ, chance of a tail doorbell after an entry, a
       doorbell after every entry, chance of a head doorbell after a CQE
     - 0 to 200, 0 to 100 %, 0 or 1, 0 to 100 %
   * - ``wrr``, ``hpw``, ``mpw``, ``lpw``, ``burst``
     - weighted round robin (CC.AMS 1) with SQs in random classes, its weights and AB
     - 0 or 1, 0 to 15, 0 to 7
   * - ``write_pct``, ``blocks_max``, ``offset_pct``
     - share of writes, largest PRP1 and PRP2 transfer in 512-byte blocks (at most two pages),
       chance of a random PRP1 dword offset
     - 0 to 100 %, 1 to 32, 0 to 100 %
   * - ``list_pct``, ``list_pages_max``
     - share of PRP list transfers, their largest page count (at most 2 MiB)
     - 0 to 60 %, 3 to 40
   * - ``list_offset_pct``, ``chain_end_pct``, ``last_slot_pct``
     - chance of a random list qword offset, of a first chained list page that starts one to four
       slots before its end, and of a list that ends exactly in the last slot of its page, so the
       last slot holds data
     - 0 to 100 %
   * - ``latency``, ``ar_bp_pct``, ``aw_bp_pct``, ``w_bp_pct``, ``r_gap_pct``
     - host memory latency in cycles, ready backpressure and R beat gaps
     - 20 to 1,400, 0 to 60 %, 0 to 50 %
   * - ``reorder``, ``interleave``, ``reorder_spread``
     - host read and write responses out of order, R beats interleaved, spread of the reordering
     - 0 or 1, 1 to 128
   * - ``service_min``, ``service_max``, ``cmd_bp_pct``, ``h2d_bp_pct``, ``packet_beats``
     - back-end service time in cycles, command and H2D backpressure, largest D2H packet
     - 1 to 100, 1 to 2,000, 0 to 60 %, 1 to 128
   * - ``cpl_gap_pct``, ``d2h_gap_pct``, ``bar_bp_pct``, ``mbx_bp_pct``, ``err_drain_gap``
     - gaps on the completion and D2H ports, BAR B, mailbox and error stream backpressure
     - 0 to 50 %, 0 to 20 cycles
   * - ``status_pct``
     - chance of a back-end error status
     - 0 to 30 %
   * - ``read_err_pct``, ``write_err_pct``, ``list_err_pct``, ``entry_err_pct``
     - chance per command of a host read error on write data, a host write error on read data,
       a list read error (SLVERR or DECERR) and a list entry that is not page aligned
     - 0 to 20 %
   * - ``coal_thr``, ``coal_time``, ``coal_tick``, ``cd_pct``
     - aggregation threshold and time of every function, the tick in cycles, chance of CD on a
       queue's vector
     - 0 to 15, 0 to 8, 100 to 5,000, 0 to 100 %
   * - ``disable_at``, ``reset_at``
     - cycles of traffic before the disable and the reset, 0 for none
     - 0 to 40,000

Search
~~~~~~

``make cdg`` runs ``dv/cdg/search.py``, a genetic search over the knobs above, on the suite's PF
binary (``build/tb_pf/Vtb_top``, built with the default ``COVERAGE=1``). It is not part of CI. The
search starts from the merged coverage data of the last ``make coverage``
(``build/cov_merged.dat``) when that file exists, and from nothing otherwise. ``CDG_BASELINE``
names other data files and ``CDG_ARGS`` passes options to the search, which ``python3
dv/cdg/search.py --help`` lists. For example::

   make cdg CDG_ARGS="--population 12 --generations 60 --minutes 70 --jobs 2"

Each candidate is one knob file, run with seed 1, a limit of 120,000 cycles and 300 seconds, in
its own folder under ``build/cdg/runs`` with its log and ``coverage.dat``. Because every run uses
the same seed, a knob file alone reproduces its run, and a knob set that comes up again is not run
twice. The search keeps runs short by shrinking the commands, then the queues, until about
512 KiB of data is moved.

A branch is an arm of kind ``if``, ``elsif``, ``else``, ``case``, ``cond_then`` or ``cond_else`` in
Verilator's line and branch data for a file under ``rtl/`` (the macro models in
``rtl/common/asap7`` are left out), with its hit counts summed over instances and builds. This is
the grouping that ``make coverage`` reports, so a branch that the search gains is one that the
report gains, before its exclusions are applied.

The fitness of a candidate follows "Automatic Test Bench Generation for Validation of RT-level
Descriptions: an Industrial Experience" (section 2.2, Overall Approach, and section 2.4, Genetic
Algorithm). Its dominant term is the number of branches that the candidate newly covers. Its
secondary term measures how close the candidate comes to the branches that are still uncovered.
The paper weights the execution counts of the blocks in the input cone of a target, which a
static analysis finds, and Verilator's data has no such cone. The search therefore measures
closeness by the hit counts of an uncovered branch's neighbors, which are its sibling arms (the
points of the same file and line) and the nearest point above it in the file (its enclosing or
preceding block or arm). The reach of a candidate to the branch is the largest of these counts.
The secondary term is the mean, over the uncovered branches that some run has reached, of
``log(1 + reach) / log(1 + best reach so far)``. It lies between 0 and 1, so it only ranks
candidates that cover the same number of new branches. Unlike the paper, which pursues one target
at a time in its second phase, the search pursues every uncovered branch in one population.

After each generation the candidates are ranked by fitness. Each one that still adds branches to
the covered set, best first, is accepted as a winner, and its branches join the set. The next
generation keeps the two best candidates and fills the rest by uniform crossover of tournament
picks (three entrants each) and a mutation of each knob with a chance of 0.15, half of them a
small step and half a fresh draw. A run that fails, reaches the cycle limit, times out or writes
no coverage gets no fitness and is listed at the end with its folder, and the target then exits
with an error. Such a run is a design fault or a testbench fault, and a hang also ends at the
cycle limit.

The search prints a line for every finished candidate and every generation. It writes
``build/cdg/summary.json`` (the figures of the run, with the best fitness of every generation),
``build/cdg/winners/cdg_<n>.knobs`` (the winners, each headed by a comment that says it was
generated) and ``build/cdg/uncovered.txt`` (the branches still uncovered).

Winning cases
~~~~~~~~~~~~~

A winner becomes a test when its knob file is copied to ``dv/tests/cases/`` and listed in
``dv/tests/tests.mk`` as ``TOP_TESTS_KNOBS += <case>@1`` (``TOP_TESTS_KNOBS_SRIOV`` for the SR-IOV
build). ``make test`` runs it as ``top_knobs_<case>_s1`` with ``+TEST=knobs
+KNOBS=dv/tests/cases/<case>.knobs``, and ``make coverage`` merges its data like any other test.

Results
~~~~~~~

The last search ran with ``make cdg CDG_BASELINE=<merged data> CDG_ARGS="--population 10
--generations 60 --minutes 55 --jobs 2"``. Its baseline was the merged coverage data of a full
``make test`` and ``make coverage`` at commit 97ca167, on the same RTL and testbench, apart from the
``knobs`` test.
It ran 50 candidates in 6 generations in 56.5 minutes, two at a time on a shared machine, where
a candidate took 35 to 262 seconds. The PF build has 2,015 branches in this grouping, and the
baseline covers 1,980 of them. No candidate covered a further branch, so the search gained no
branch and found no winner, and no search case is committed. The best fitness of every
generation came from the secondary term alone.

.. list-table::
   :header-rows: 1

   * - generation
     - candidates
     - branches gained
     - best fitness
   * - 0
     - 10
     - 0
     - 0.963
   * - 1
     - 10 (8 run)
     - 0
     - 0.960
   * - 2
     - 10 (8 run)
     - 0
     - 0.969
   * - 3
     - 10 (8 run)
     - 0
     - 0.965
   * - 4
     - 10 (8 run)
     - 0
     - 0.964
   * - 5
     - 10 (8 run)
     - 0
     - 0.963

Eight runs failed. Two reached the 300-second limit on the loaded machine, and one of them passed
alone in 146 seconds without a limit. Four failed with a host read error on a write whose PRP1
carries a dword offset, where up to 28 H2D bytes of the command differ from the model. The case
``read_error_offset`` is made from these runs. The design sets ``tuser`` on the beat that holds
the failed chunk's first byte and sends that whole beat as zero, as the H2D data stream rules
require. The model expects the same, and the case passes at seeds 1 to 3. Two failed with a
list read error on an H2D list command, where the H2D stream ends after 32 bytes while the model
expects the command's whole length. The case ``list_read_error_h2d`` is made from these runs,
and it passes. The cause of the six failures was not traced, so the two cases do not show that
it is gone (README, Known issues).

The committed cases also pass in the SR-IOV build at seed 1, ``read_error_offset`` in 6 seconds
and ``list_read_error_h2d`` in 46 seconds, run by the suite runner of ``make test`` on one job of a
loaded machine. Both are therefore listed in ``TOP_TESTS_KNOBS_SRIOV`` and run as
``sriov_knobs_<case>_s1``. The search itself has run in the PF build only.

Features against tests
----------------------

.. list-table:: Features of this release
   :header-rows: 1
   :widths: 35 65

   * - feature
     - tests
   * - registers, enable and its checks
     - every test enables the controller. ``enable_fail``, ``msix_mask`` (INTMS, INTMC, PBA),
       ``regs_reset`` (reset values, field masks, CC write rules while ready)
   * - doorbells, merging and their checks
     - ``db_merge``, ``db_drain_race``, ``db_overrun``, ``db_deleted``, ``bar_access_errors``
       (partial WSTRB and unaligned BAR accesses)
   * - queue contexts, create and delete
     - every test creates queues through admin commands. ``db_deleted`` deletes a pair.
       ``fwc_create_errors`` (``FWS_*`` answers in check order)
   * - round-robin arbitration, admin first
     - ``first_release_rw``, ``all_tags`` (admin commands complete while I/O tags are exhausted),
       ``rr_fairness`` (round-robin bound over 16 busy SQs), ``arb_rr_bound`` (all 128 SQs)
   * - weighted round robin with urgent class, arbitration burst
     - ``arb_wrr_shares``, ``arb_urgent``, ``arb_burst``
   * - 4 KiB random-read rate
     - ``perf_rand_read``
   * - single- and multi-entry fetch, ring end and 4 KiB
     - ``fetch_wrap_4k``, ``db_merge``, ``fetch_batch``, every traffic test
   * - fetch read error
     - ``fetch_error``, ``bme_clear``
   * - parser checks
     - ``parser_checks``, ``err_burst_slow_fw``. Every traffic test predicts the check of each
       entry
   * - tags, 1,024 I/O and 64 admin (PF) or 8 per function (SR-IOV)
     - ``all_tags``, end-of-test tag counts in every test
   * - PRP1 with dword offsets and PRP2 as a page
     - ``first_release_rw``, ``first_release_rw_64k``, ``prp2_page``, ``dword_offsets``,
       ``list_sizes``
   * - PRP lists, chains, list errors and early completion
     - ``list_*``, ``early_cpl_cut``, ``early_cpl_cut_pages``, ``parser_checks``
   * - read mover (H2D)
     - every test with writes, ``data_errors``, ``data_record_held``
   * - write mover (D2H)
     - every test with reads, ``d2h_interleave``, ``cpl_after_last_beat``, ``data_record_held``,
       and the write mover hold cases ``unit_tb_mbo_wr_mover_hold_close_held_part`` (a held part after
       its tag's close), ``unit_tb_mbo_wr_mover_hold_drain_starve`` (drains behind records of other
       tags), ``unit_tb_mbo_wr_mover_hold_slow_tag`` (a tag that sends a packet only every 4,200
       beats of another), ``unit_tb_mbo_wr_mover_hold_record_mix`` (failing writes, excess beats
       and closed tags against an error port ready 25% of cycles) and
       ``unit_tb_mbo_wr_mover_hold_closed_hold`` (a slow tag and a closed tag holding parts while
       30 and then 31 other tags stream). Each runs the hold bench with its own ``+CASE``. The
       closed hold case fails unless the slow tag is written in four full bursts and the closed
       tag gives up its context with one or two ``ERR_D2H_CLOSED`` records. Run it with
       ``+NO_CLOSED`` to drive the same load without the closed tag. The close case fails on any write of the tag in
       the 1,000 cycles after its close, on no ``ERR_D2H_CLOSED`` record or more than one per beat,
       and on a context of the tag left open after the close. Every write mover bench also fails
       when a beat of a new tag is written into an open context whose old tag still has beats not
       queued for a write, a held part or a walker request in flight, and when ``evict_ready`` is
       set in a cycle whose registers do not show the contexts settled
   * - D2H input rate with one-beat packets across more than 32 tags
     - ``d2h_many_tags_rate`` and the hold case ``unit_tb_mbo_wr_mover_hold_evict_rate``. The case
       makes 96 commands of 1 KiB before the stream and sends one-beat packets for random tags with
       data left, with walker answers within 10 cycles and write responses after 455 to 465
       cycles. It applies the floor and the window of the top-level test, and it then checks
       every byte of the commands. The case prints its evictions, its writes and the cycles with
       every write ID busy, and the test the write IDs waiting for a response on average
   * - completions, status substitution, CQ-full parking
     - every test, ``data_errors``, ``cq_full``
   * - MSI-X
     - every test checks that each message has an acknowledged CQE of its own before it and that
       the last CQE of each vector is followed by a message. ``msix_mask``, ``msix_merge_mask``
   * - bus master gating
     - ``bme_clear``, ``bme_clear_queued``, and three phases of the host port's own testbench
       (``tb_mbo_host_port``). The held address phase holds both address channels and W with
       four reads and four writes queued, then clears the enable, and expects one read and one
       write issued and the rest answered inside. The committed write phase holds only AWREADY
       while W runs, then clears the enable, and expects every write granted before the clear
       whose AW was on offer or whose first W beat was taken before it to be issued, at most nine
       and at least three, and every other one answered inside. The bus master churn phase
       changes the enables every 60 cycles while AWREADY is high in 8 % of cycles and W comes
       fast or slowly by turns, and fails unless some held write was cancelled and some AW was
       offered after its enable cleared. The write checker's ``a_offer_committed`` and
       ``a_cancel_unbegun`` hold in every phase
   * - W beats ahead of the AW offers
     - ``aw_after_w``, ``aw_only_with_w``, ``aw_wait_for_w``, and the AW with W phase of
       ``tb_mbo_host_port``, whose subordinate takes an AW only in a cycle with WVALID high, at
       10 %, for 480 bursts from all three write clients. The bursts are 40 to 64 beats long,
       with one in four of one or two beats and a first run of three single beats. The phase
       fails on 1,000 cycles without a W beat and unless some burst began ahead of its AW offer.
       The host models of the top-level testbench and of ``tb_mbo_intr`` and the port checker's
       ``a_w_lead`` fail a W burst more than eight bursts ahead of the AW offers
   * - shutdown acknowledged by firmware
     - ``shutdown_idle``, ``regs_reset``
   * - D2H bytes past the length, D2H to a closed tag, completion for a free tag, CQE and MSI-X
       write errors
     - ``d2h_bad_data``, ``cpl_bad_tag``, ``cqe_msix_write_errors``

.. list-table:: Features of this release, continued
   :header-rows: 1
   :widths: 35 65

   * - feature
     - tests
   * - interrupt coalescing
     - ``coal_threshold``, ``coal_time``, ``coal_cd_admin``, ``coal_mask``, ``coal_load``,
       ``msix_merge_threshold``
   * - disable, reset and shutdown under traffic
     - ``disable_traffic``, ``reset_traffic``, ``disable_fetch_race``, ``disable_list_leak``,
       ``shutdown_normal``, ``shutdown_abrupt``, ``shutdown_aer``, ``fetched_before_reset``
   * - queue deletion with commands outstanding, error overflow count, tags held by firmware
       across a disable
     - ``delete_outstanding``, ``err_overflow``, ``disable_err_tag``
   * - SR-IOV traffic, function arbitration and admin tags per function
     - ``fn_first_release``, ``fn_regs``, ``fn_shares``, ``fn_shares_burst``, ``fn_limit``,
       ``fn_aer_tags``
   * - function-level reset
     - ``flr_traffic``
   * - ``FWC_SET_ARB`` taken at the next round under traffic
     - the arbiter's own testbench, and ``arb_set_traffic`` at the top level, which bounds from
       the ports when the new settings are in force and checks the shares before and after
   * - no claim granted in the cycle in which its function stops
     - the arbiter's own testbench (``unit_sq_arb``), which shuts random functions down for one to
       three cycles under traffic 2,000 times, the checker's ``a_grant_fn_ok`` in every test, and
       the arbiter proofs
   * - admin and I/O commands sharing the parser
     - ``parse_admin_fair``
   * - one class held with its SQs kept rung while the other class is fetched
     - the fetcher's own testbench (``unit_tb_mbo_sq_fetch``), which holds each class with every
       slot it may take and then passes 108 claims of the other, the arbiter's own testbench
       (``unit_sq_arb``), which holds the slots of one class and counts 200 grants of the other,
       and ``class_fetch_io_held`` and ``class_fetch_list_wait`` at the top level.
       ``fetch_admin_io_held`` rings admin commands one at a time while the I/O slots are
       held, with the I/O SQs in another function in the SR-IOV build
   * - fetch reads of IDs 0 to 6 while the shared fetch ID has 4 reads at the host
     - the fetcher's own testbench, whose host holds an AR on an ID with 4 reads out. Its shared
       ID case claims the 32 I/O slots behind 0 and then 4 admin claims, with reads answered
       after 460 cycles, and 100 cycles after the claims expects every admin read out and 32 or
       28 I/O reads, that is every I/O read but those that find ID 7 full. With ``+ID_LIMIT``
       the random and burst phases run under the same host, and the burst phase fails on any
       cycle in which a read claimed 2 cycles before, on an ID with room for the last 3 cycles,
       does not leave. The checker's ``a_ar_id_room`` fails a read offered on an ID with 4 reads
       out at the port
   * - admin fetch reads ahead of the I/O reads of the shared fetch ID
     - the fetcher's own testbench, which matches every read to the oldest unissued claim of its
       ID and class. Its admin first case fills ID 7 with two admin reads and I/O slots 7 and 15,
       with slots 23 and 31 queued behind them, and then claims two more admin reads. Its admin
       load case claims an admin slot whenever one is free under an I/O load for 8,000 cycles,
       with reads answered after 455 to 465 cycles, and fails unless some admin read passes an
       I/O read of ID 7. In both, an admin read claimed two cycles earlier must take the first
       free place of ID 7, and no I/O read of ID 7 may leave while it waits. In every test an I/O
       read of ID 7 may be passed by at most 4 admin reads, and in both cases it must leave
       within two cycles of the answer to the first admin read that passed it. The checker's
       ``a_admin_passes`` bounds the admin reads that pass one waiting I/O read of ID 7 at the
       number of admin slots
   * - an admin SQ whose function credit is spent, while another function with credit left holds
       every I/O slot (SR-IOV build)
     - the arbiter's own testbench, which rings the admin SQ of function 0 eight times, one entry
       at a time, while function 1 (weight 7) holds the 32 I/O slots. Each admin claim must be
       granted within 2,000 cycles, and at least one entry must be rung while the model's credit
       of function 0 is spent and that of function 1 is not. Its function round model counts an
       I/O SQ as work only while an I/O slot is free. ``fetch_admin_io_held`` checks the
       same case from the top
   * - admin SQs waiting for an admin fetch slot on the admin wait list (SR-IOV build)
     - the arbiter's own testbench, ``sriov_admin_wait`` and ``sriov_admin_wait_flood`` at the top,
       the arbiter's checker and the SR-IOV grant-wait proof. ``sriov_admin_held_io`` checks at the
       top that the I/O of every function goes on while firmware takes no admin command. The testbench counts the grants to other functions for every
       admin SQ from the start of its wait to its grant, also while the admin slots are all taken,
       and in every case at most S − (weight + 1) + 31 + 31 of them may be admin grants. In the
       function round case and the admin slots cases all grants together may be at most
       S − (weight + 1) + 31, with S taken from the bench's own weights. At the end of each
       function round it counts an admin SQ as work only when it could take a free admin slot and
       no other admin SQ was ready in the last 4 cycles, because admin SQs that wait together are
       served in list order, which the bench does not model. It counts an I/O SQ as work only
       while no other function's admin SQ has had S − (weight + 1) − 2 grants to other functions
       since its own last grant, because the I/O may then be held. Its admin slots cases give
       functions 0 to 7 weight 0 and an I/O SQ kept 40 entries ahead, keep the admin SQs of
       functions 0 to 6 at 16 entries, answer admin reads after 455 to 465 cycles and free tags
       after 0 to 4 cycles (I/O) and 1 to 60 cycles (admin). I/O reads are answered after 455 to
       465 cycles in the first case and after 1 to 11 cycles in the second. Each case rings one
       entry on the admin SQ of function 7 eight times at random spacing. Each entry must be
       granted within 20,000 cycles, every admin SQ of the case must wait no more than 62 grants
       to other functions in all, and at least one ring must meet the admin slots all taken. In
       the slot hold case the bench raises ``fetch_arb_admin_held`` while the admin slots are
       held, so the admin class counts as held there. The checker's ``a_admin_wait_bound``
       keeps its own weights, admin slot count, admin claims in flight and promised admin tags,
       counts the grants to other functions during every admin wait and fails above
       S − (weight_f + 1) + 31, except for a wait that met the admin class held downstream. Its
       ``a_admin_list_state`` requires at most one head, a listed
       one, and no listed SQ without a head, ``a_admin_list_head`` that every admin grant goes to
       the head while the list holds an SQ, and ``a_admin_list_order`` that no other function's
       admin SQ is granted twice while an SQ is listed
   * - no MSI-X start once a disable has begun, the tick floor, the merge rule at the
       interrupt block with AW held back, and scan fairness with two groups kept pending
     - the interrupt block's own testbench (``tb_mbo_intr``), which moves the disable one cycle at
       a time across a message start
   * - CQs in different pick groups, one of them parked
     - the completion engine's own testbench (``tb_mbo_cpl_park``, step 8)
   * - line, branch and functional coverage
     - ``make coverage`` over the data of ``make test`` (see Coverage)
   * - formal proofs
     - ``make formal`` (exactly-once fetch and bounded grant wait)
   * - planted faults
     - ``make mutants`` (30 one-line faults in the unit benches)
   * - assertions that can fail
     - ``make probes`` (25 one-line faults, each aimed at one assertion, see Checker probes)

Faults of the design review
---------------------------

The first table of the Design review lists twelve faults of an earlier architecture. The table
below gives, for each fault, the tests that provoke its case at the top level, how they reach it,
and the check that fails on the faulty behavior. The number after a fault is its row in that
table of the Design review. Where a test reaches its case through timing rather than by
construction, it counts how often the case occurred and fails when it occurred too rarely. The
counts below are from seed 1 (``make tb-test-<name>``) on the testbenches built without coverage.

``disable_inflight``, ``disable_list_inflight``, ``cpl_drain_tail``, ``cq_full_isolation``,
``cq_full_isolation_fn``, ``err_fifo_full``, ``list_group1_stall`` and
``list_write_bw_interleave`` use a probe on the top's ports. It counts the host reads and writes
outstanding by ID range (fetch, list, data, CQE, MSI-X), takes a snapshot of these counts when the
BAR accepts a CC write with EN clear, records the first and last H2D beat of each tag, counts R
beats that interleave with an unfinished burst of another ID, and, at every completion request of
a D2H command, counts the bytes of the command that are not yet written and acknowledged.

.. list-table::
   :header-rows: 1
   :widths: 16 16 38 30

   * - fault
     - tests
     - how the case is reached
     - check that fails on the faulty behavior
   * - fetch in flight at disable (1)
     - ``disable_fetch_race``, ``disable_inflight``, and ``disable_traffic`` by chance
     - ``disable_fetch_race`` delays the reads of SQ 1 by 3,000 cycles and clears CC.EN 0 to 200
       cycles after the fetch of its claim of eight is issued, in three rounds, so the fetch
       returns after the disable has begun. ``disable_inflight`` clears CC.EN in six rounds
       of mixed list and two-page traffic only once a fetch, a list read, a data read, a data
       write and a CQE write are outstanding together, with CQ 1 left unread so that completions
       park and vector 2 masked so that an interrupt is pending. It fails when a kind of access
       was outstanding at fewer than four of the six accepted CC writes. Measured: each of the five
       kinds was outstanding at all six. The test also counts commands, CQE writes and MSI-X writes
       first presented more than 32 cycles after an accepted CC write, and found none. This count is
       reported, not checked, because the specification gives no latency from the BAR write to the
       start of the disable.
     - ``disable_fetch_race`` fails when one of the eight commands gets a tag, a dispatch or a
       record. Both fail on any host access of the function after CSTS.RDY clears (data, CQE or
       MSI-X), on a PBA bit left set, on free tag counts short of full after the disable, and on
       traffic that does not resume.
   * - list command waiting for its first group leaks its tag (2)
     - ``disable_list_leak``, ``disable_list_inflight``
     - Forty rounds of three 16 KiB list commands whose list reads are delayed by 1,500 cycles,
       with CC.EN cleared 600 to 1,400 cycles after the doorbell. ``disable_list_inflight`` runs the
       same rounds and fails unless every CC write is accepted with a list read outstanding.
       Measured: 40 of 40.
     - The free I/O tag count after each disable is below 1,024 when a tag leaks, and a waiting
       command that is released or reported fails the round.
   * - list read error on a D2H command completes as success (3)
     - ``list_read_errors_d2h``, ``list_read_errors_h2d``, ``list_bad_entry``, ``data_errors``
     - SLVERR or DECERR on the 512 bytes of the first group, of a later group of a 384 KiB
       transfer, of a chain slot that is the first entry, and of the chain slot into a third list
       page, for I/O and admin commands. Measured in ``list_read_errors_d2h``: three errors after
       release (at stream bytes 263,520, 524,288 and 266,240) and three before.
     - The CQE status is compared with the reference model, which predicts Data Transfer Error
       for a list read error after release, so a success status fails. A byte written at or
       after the failed entry fails as well.
   * - normal completion while the last D2H data is buffered (4)
     - ``cpl_after_last_beat``, ``cpl_drain_tail``
     - The back end serves each read in one cycle and sends its completion in the cycle after the
       last D2H beat is accepted, with AW and W ready 40 % of cycles and responses reordered.
       ``cpl_drain_tail`` runs 8 KiB reads and 128 KiB list reads and fails unless at least a
       quarter of the completions of each size arrive while bytes of their tag are not yet
       written. Measured: 24 of 24 completions of each size, with up to 2,048 bytes (8 KiB) and
       2,416 bytes (128 KiB) not yet written.
     - A CQE before every byte is written and acknowledged, a byte that differs from the back
       end's data (as from a reused list slot), or a command that never completes.
   * - full error FIFO drops records that carry tags (5)
     - ``err_fifo_full``, ``err_burst_slow_fw``
     - ``err_fifo_full`` stalls the error stream, submits 64 entries on each of eight SQs,
       60 of them with an unsupported opcode, then posts 64 doorbells to queue ID 200, and then
       lets firmware take one record every 61 cycles. The tagless ``ERR_DB_RANGE`` records are
       dropped only if the stream is full while the tagged records wait, and the test fails
       unless at least one is. Measured: 62 of 64 dropped and counted.
       ``err_burst_slow_fw`` sends bursts of nine failing commands on each of eight SQs to the
       same slow firmware, and does not show that the stream filled.
     - A command without its CQE or a CQE status other than firmware's, a free tag count short
       of full, and delivered plus counted tagless records that differ from those sent.
   * - admin commands without a data path, and tag counts (6)
     - ``admin_data``, ``all_tags``
     - Identify at PRP1 offsets 0, 256, 2,048 and 4,092, and vendor admin H2D and D2H commands
       of up to 8 KiB through PRP lists. ``all_tags`` fills the back end with 1,088 flushes held
       for 25,000 cycles each and then sends Identify and Set Features. Measured: 1,024 I/O
       commands in the back end at once.
     - A byte of admin data that differs from the model, fewer than 1,024 I/O commands in the back
       end at once (the faulty grant rule stops near 985), a free I/O tag count other than 0, or
       admin commands that do not complete while every I/O tag is out.
   * - read mover rotation changed at the page crossing (7)
     - ``dword_offsets``, ``prp2_page``, ``list_offsets_4k`` to ``list_offsets_64k``
     - ``dword_offsets`` places PRP1 at every dword offset of a 32-byte line 64 bytes before the
       page end, with lengths of 1 to 80 dwords in both directions. ``prp2_page`` places PRP1 a
       few dwords before the page end.
     - Every H2D byte at the back end and every D2H byte in host memory is compared with the
       model, so beats placed with a new rotation after the crossing fail.
   * - bounded grant wait across strict-priority classes (8)
     - ``arb_urgent``, and ``arb_wait_pf``, ``arb_wait_sriov`` and ``arb_wait_ring`` of
       ``make formal``
     - Four urgent SQs are kept full in three bursts, then one, while the weighted SQs are
       saturated.
     - A weighted claim while an urgent SQ has rung entries and no fetch in flight, and the
       weighted shares after the bursts. The proofs state the bound per class.
   * - banked reassembly buffer under read interleaving (9)
     - ``list_write_bw_interleave``, ``list_write_bw``
     - ``list_write_bw_interleave`` runs the 2 MiB write target (three writes through chained
       lists at 460 cycles host latency) with host memory returning the beats of ready IDs one
       at a time in turn, and fails unless at least half of the R beats interleave.
       ``list_write_bw`` returns each burst whole. Measured: 177,587 of 197,015 R beats
       interleaved, and H2D busy 99.9 %.
     - H2D busy under 88 % (the banked buffer settles near 80 %).
   * - 32-entry completion pool and one full CQ (10)
     - ``cq_full_isolation``, ``cq_full_isolation_fn`` (SR-IOV), ``cq_full``
     - ``cq_full_isolation`` binds two SQs of 64 entries to CQ 1 of 64 entries, which the host
       leaves unread, so 63 completions post and 63 park, and then runs 128 reads and writes on
       eight other queue pairs. ``cq_full_isolation_fn`` does the same in function 3 of the
       SR-IOV build while functions 12 and 27 run 128 reads and writes on four pairs each.
       ``cq_full`` parks only 13 completions, fewer than the 32 entries of the faulty pool, so
       it would pass on the faulty design. Measured in ``cq_full_isolation``: 126 of 126
       completions accepted, 63 parked, and the 128 other commands completed in 18,608 cycles
       while CQ 1 stayed full. In ``cq_full_isolation_fn``: 126 of 126 accepted, 63 parked,
       and the 128 commands of the other functions completed in 27,741 cycles.
     - Fewer than 126 completions accepted for CQ 1 (a 32-entry pool stalls the completion port
       after 95), a command of another SQ not completed while CQ 1 is full, or parked CQEs out of
       arrival order.
   * - offset PRP1 doubles the write count (11)
     - ``list_read_bw_offset``
     - 128 KiB reads with PRP1 offset 1,000 on eight SQs, each held at 32 outstanding.
       Measured: 257.00 data writes per command and W busy 100.0 % in the window.
     - More than 1.01 times as many data writes per command as 512-byte host chunks (257), and
       W busy under 90 %.
   * - one-entry first list group stalls the walker (12)
     - ``list_group1_stall``
     - One write at a time, 16 KiB and 64 KiB, with the list at offset 504 (a first group of one
       entry) and at offset 0, six writes each. The H2D span from the first to the last beat is
       compared between the two. A walker that reads the second group one host latency later
       leaves a gap of at least 460 cycles less the 256 beats of the first two pages.
       Measured: spans of 511 and 2,047 cycles, one beat a cycle, in both layouts, so the
       one-entry first group added 0 cycles.
     - A one-entry first group that adds 100 cycles or more to the average span.

The list-entry stall count of ``list_write_bw_group1`` leaves out every cycle with a data read
outstanding. The wait for the second group overlaps the data reads of the first two pages, and one
such wait in a 2 MiB write is below 0.2 % of its H2D time, so that test does not detect fault 12,
and ``list_group1_stall`` is the top-level test for it. The short
group phase of the walker's own testbench (``tb_mbo_prp_walk_list``) bounds the consumer wait for
a one-entry first group ahead of a chain slot, which is a neighboring layout rather than the
case of fault 12.


Design review
=============

Before design work, concrete cases were worked through the architecture against the requirements,
and each finding below is a fault that one of them showed. The architecture was changed for each
finding, and the last column names the tests and runs that exercise the case in the design. The
figures of a failing case (985 commands, 357 cycles, 80% and 81%) were worked out from the
architecture before the change and were not measured. The cases that the protocol models found
are listed in the second table and in Protocol models (Counterexamples).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - exercised by
   * - A fetch in flight when CC.EN clears returns after the function's tags were closed, allocates
       new tags and releases them, so data and CQEs reach freed host memory after CSTS.RDY clears.
     - high
     - Disable first marks the function disabling and advances its epoch. The parser discards the
       function's entries, no CQE or MSI-X write is started, older-epoch completions free their tags
       silently, and queued completions and interrupts are discarded after outstanding host accesses
       return.
     - ``disable_inflight`` (the disable lands with a fetch, a list read, a data read, a data
       write and a CQE write outstanding), ``disable_fetch_race``, ``disable_traffic``, and the fetcher's and parser's own testbenches (``tb_mbo_sq_fetch``,
       ``tb_mbo_cmd_parse``).
   * - A list command waiting for its first group leaks its tag when a disable closes it, because
       firmware never learned of it.
     - high
     - A tag closed before its release is returned to the pool by the front end once its list reads
       have returned or been dropped.
     - ``disable_list_inflight`` and ``disable_list_leak`` (forty disables, each with a list read
       outstanding), and ``tb_mbo_prp_walk_list`` (disable while list reads are in flight).
   * - A PRP list read error on a D2H command completes as success with data missing.
     - high
     - Every data error the front end sees sets the tag's data-error flag, and the completion engine
       turns a success status into the matching error status.
     - ``data_errors`` for data read and write errors, ``list_read_errors_d2h``,
       ``list_read_errors_h2d`` and ``list_bad_entry`` for list errors at the first group, a later
       group and a chain slot.
   * - A normal completion closes a tag while its last D2H data is still buffered, so the CQE either
       hangs, reports success with data missing, or translates through a reused list slot.
     - high
     - A completion drains its tag first. The close and the CQE follow only when every accepted D2H
       byte is written and acknowledged.
     - ``cpl_drain_tail`` (8 KiB and 128 KiB list reads whose completion arrives with bytes not
       yet written) and ``cpl_after_last_beat``
   * - A full error FIFO drops records that carry tags, so those commands are never completed and
       the tag pool drains away.
     - high
     - A record with a tag is never dropped, and its sender waits. Only tagless records are dropped
       and counted.
     - ``err_fifo_full`` (the error stream held until tagless records are dropped, so the
       FIFO is shown full). ``err_burst_slow_fw`` does not show that the FIFO filled.
   * - Admin commands with data had no data path, and 32 admin tags inside a 1,024-entry table
       capped I/O in flight near 985.
     - high
     - 1,024 I/O tags and a separate pool of 64 admin tags, with 1,088-entry command table and PRP
       contexts. Admin entries register PRPs, and release to the mailbox counts as release for the
       movers. A grant needs one unpromised free tag and is capped at the unpromised count.
     - ``admin_data``, ``all_tags``
   * - The read mover's rotation was said to change after the first page, which misplaces every later
       beat by the PRP1 offset.
     - medium
     - The rotation is PRP1 modulo 32 for the whole command.
     - ``dword_offsets``, ``prp2_page``, and the read mover's own testbench
   * - A bounded grant wait cannot hold across strict-priority classes.
     - medium
     - The bound is stated per class and holds across high, medium and low only while no admin or
       urgent queue is ready.
     - The grant-wait assertion in the arbiter's bound checker (per class), ``arb_urgent`` and
       ``arb_rr_bound``, and the bounded proofs ``arb_wait_pf`` and ``arb_wait_sriov`` of
       ``make formal`` with their covers ``arb_reach_pf`` and ``arb_reach_sriov``, which have one
       group per function. The group ring of the PF build is proved to a depth of 24 by
       ``arb_wait_ring`` (two groups of two SQs, so the ring hands over inside that depth) with
       its cover ``arb_reach_ring``, and checked at full size by the arbiter's own testbench with one SQ
       alone in the upper group.
   * - A reassembly buffer banked by beat index with a yielding drain caps H2D near 80% under beat
       interleaving.
     - high
     - The reassembly buffer takes one write and one read every cycle without conflict.
     - ``list_write_bw_interleave`` (2 MiB list writes with interleaved read beats against the
       88% target) and the read mover's own testbench measure the H2D busy fraction under beat
       interleaving. ``list_write_bw`` measures the 2 MiB write target without interleaving.
   * - A completion pool of 32 entries lets one full CQ stall every CQ.
     - medium
     - A parked completion is held in its tag's entry and linked on a list per CQ, retried in order at
       that CQ's head doorbell.
     - ``cq_full_isolation`` and ``cq_full_isolation_fn`` (SR-IOV), which park 63 completions
       on one full CQ, past the old pool of 32, while other CQs complete. ``cq_full`` parks fewer
       than 32.
   * - An offset PRP1 doubles the write count, and 48 write IDs then cap the 128 KiB read target near
       81%.
     - medium
     - The write mover takes from its buffer exactly the length the walker returns, so writes follow
       host 512-byte boundaries.
     - ``list_read_bw_offset`` (PRP1 offset 1000, writes per command reported).
   * - A one-entry first list group stalls the walker for up to about 357 cycles.
     - low
     - The walker asks for the first groups of a list at registration (three in the design, one
       for each bank of the list cache).
     - ``list_group1_stall`` (one write at a time, so the added latency of the one-entry group is
       measured alone) and ``tb_mbo_prp_walk_list``. ``list_write_bw_group1`` cannot show the stall,
       because it leaves out the cycles with data reads outstanding.

Protocol model findings
-----------------------

The protocol models found these cases while they were written. Each was found by leaving out the
rule in the fix column, and the shipped rules pass both models (``make model``).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - exercised by
   * - A tag held by the back end across two disables looks current again when the epoch wraps,
       and its completion heads for a CQE after its queues were deleted.
     - high
     - A disable marks every tag the function holds as stale, and a stale completion frees its tag
       without a CQE however many disables have passed.
     - ``nvme_queue`` model, and ``tb_mbo_cmd_parse`` (16 disables wrap the epoch while firmware
       holds a tag).
   * - A stale tag is freed while its data write is still in flight.
     - high
     - A stale tag is drained like any other before it is freed.
     - ``nvme_queue`` model and ``tb_mbo_cpl_wr`` (stale completions are drained and closed before
       the free).
   * - A fetch slot outlives the disable and retires against the deleted SQ, or dispatches an
       abandoned entry after the next enable.
     - high
     - CSTS.RDY clears only when no host access is outstanding and every fetch slot of the function
       has retired.
     - ``nvme_queue`` model. The fetcher marks every held slot of the function dropped when its
       disable begins, so a late slot never dispatches (``tb_mbo_sq_fetch``).
   * - A pending doorbell survives the disable and commits its tail into the newly created SQ.
     - medium
     - Deleting a queue discards its pending doorbell.
     - ``nvme_queue`` model and ``db_deleted``.
   * - Completions to one CQ read the SQ head in one order and claim CQ slots in the other, so the
       host sees the SQ head move backward.
     - medium
     - Completions to one CQ read the head and claim slots in one order, through one list per CQ.
     - ``nvme_queue`` model. The scoreboard checks every SQ head against the command's own entry but
       not the order between CQEs.
   * - A create followed one cycle later by a tail commit takes the valid flag from the flops at S2
       and rejects the commit.
     - medium
     - The flags reach S2 through the same S3 bypass as the context.
     - ``sq_pipeline`` model and the queue context store's own testbench.
   * - Without the S5 history register, a tail commit three cycles after another reads stale RAM.
     - high
     - The compute stage takes the youngest of S3, S4 and S5.
     - ``sq_pipeline_without_s5``, the negative check of ``make model``, and the queue context
       store's own testbench.

Second pass
-----------

A second pass over the architecture against the requirements worked six more cases through it.
The table gives the outcome of each in the design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - exercised by
   * - A write completed early with an error frees its tag while its H2D data is still queued in
       the read mover. The tag goes to a read, and the mover later asks the walker for chunks of
       the reused tag, so the read's buffer leaves as H2D data.
     - high
     - The read mover answers a close only after the command's ``tlast`` has left, and a command
       closed before its data has all left is cut short with one beat carrying ``tuser`` and
       ``tlast``. The H2D stream section states this for the back end.
     - ``early_cpl_cut``, ``early_cpl_cut_pages``, and ``tb_mbo_rd_mover``
   * - Shutdown waits for every outstanding command, so a held Asynchronous Event Request hangs it,
       and without one SHST reports complete before firmware has saved its cached data.
     - high
     - A shutdown request is reported to firmware (``EVT_SHUTDOWN_REQ``), and SHST becomes
       complete only after ``FWC_SHUTDOWN_ACK`` and the function's completion and interrupt
       writes. Commands that firmware holds do not count.
     - ``shutdown_normal``, ``shutdown_abrupt``, ``shutdown_aer``, ``shutdown_idle``, and ``tb_mbo_regs_ctrl``
   * - An entry fetched before a controller reset waits behind a stalled entry of another function
       and is dispatched after the re-enable with the new epoch.
     - high
     - Each fetch slot records the epoch at its claim, the fetcher marks the function's held
       slots dropped when its disable begins, and the parser discards entries of an old epoch.
     - ``fetched_before_reset`` (SR-IOV), ``tb_mbo_sq_fetch`` (the stalled case), and ``tb_mbo_cmd_parse``
   * - A tag handed to firmware in an error record is freed by a disable as if it had never been
       released, then reused while firmware still completes the old record.
     - high
     - A tagged error record counts as release to firmware, including list errors before
       dispatch. After a disable only firmware's completion frees such a tag.
     - ``disable_err_tag``, and ``tb_mbo_cmd_parse`` (disable with tags at every owner)
   * - A completion parks on a full CQ just as the head doorbell that empties it commits, finds no
       link yet, and is never retried.
     - medium
     - The design already links a completion on its CQ's list before the post, and a head commit
       sets a retry flag that only a new pick clears, so the case cannot occur.
     - ``tb_mbo_cpl_park`` (the head commit swept over the cycles around the failing post), the
       parked-retry assertion (``a_park_bound``), and ``park_race``
   * - Two admin tags per function let held Asynchronous Event Requests block a virtual function's
       admin queue for good.
     - high
     - Eight admin tags per function in the SR-IOV build (1,280 tags in all), and an advertised
       event request limit of at most four.
     - ``fn_aer_tags``

Two limits were worked out from the architecture and noted without a change. They are the spread in
host read latency that reads of 512 bytes retired in order tolerate, and the back end's mean service
time that the 90% D2H target needs while list commands hold their list slot. Both are given in the
README under Measured results.

Faults found in the RTL
-----------------------

These faults were found in the RTL. The fix column describes the design, and the last column names
the tests that exercise the case.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - exercised by
   * - The W beats of a write burst wait for the AW handshake of the burst before it, so a
       subordinate that takes an AW only while WVALID is high stalls the write port.
     - high
     - W bursts are steered in grant order without waiting for AWREADY, up to eight bursts ahead
       of the AW offers. The first beat of a burst commits its held AW, which is then issued
       whatever its function's bus master enable.
     - ``aw_wait_for_w`` and ``aw_only_with_w`` (both builds), and the AW with W phase of
       ``tb_mbo_host_port``
   * - With one-beat D2H packets across more than 32 interleaved tags, each eviction waits for
       the open contexts to settle, then for a round of checks and then for the victim's flush, so
       the D2H input falls below the floor of the interface specification (Data transfer).
     - medium
     - The victim sends its check at once, alongside the checks of the held parts, and its open
       answer writes its held part when no other answer is owed and no other context has work
       left or is closing, so an eviction takes about one walker round trip.
     - ``unit_tb_mbo_wr_mover_hold_evict_rate`` and ``d2h_many_tags_rate`` (both builds)
   * - In the SR-IOV build the admin SQs of the 32 functions take the 4 admin fetch slots in the
       order the function round robin meets them, so an admin SQ can wait past the bound of its
       function rounds while other admin SQs take the slots it waits for.
     - medium
     - An admin SQ that finds no admin slot free, or other admin SQs waiting, joins the admin wait
       list, which hands the slots out in joining order. The head goes ahead of the function round
       robin while its function has credit. Once the other functions have had
       S − (weight + 1) − 2 grants during a wait, their I/O is held until the SQ is granted, unless
       the admin class is held downstream.
     - ``sriov_admin_wait`` (SR-IOV), the admin slots cases of the arbiter's own testbench
       (``unit_sq_arb``), with I/O reads slow and fast, and the admin wait list assertions and
       ``a_admin_wait_bound`` of the arbiter's checker
   * - Admin fetch reads share fetch ID 7 with four I/O slots and wait with the I/O reads of that
       ID in one queue in claim order. Under I/O load the ID is nearly always full, so an admin
       read waits behind every I/O read of ID 7 claimed before it while its admin slot stays
       taken.
     - medium
     - The reads of ID 7 wait in an admin and an I/O queue, and the admin head is offered first
       whenever the ID has room. An I/O read of ID 7 is passed by at most one admin read per admin
       slot.
     - the admin first and admin load cases of ``tb_mbo_sq_fetch``, the checker's
       ``a_admin_passes``, and the exactly-once fetch proofs ``fetch_once`` and
       ``fetch_once_ids`` of ``make formal``

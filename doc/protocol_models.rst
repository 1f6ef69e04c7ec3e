Protocol models
===============

Two Murphi models check the NVMe queue protocol of the block at the smallest sizes at which
requests collide. The message model, ``model/nvme_queue.m``, follows commands from the host through
doorbells, fetch, dispatch, data, completion and interrupt, with a disable and a new enable in the
middle of traffic. The pipeline model, ``model/sq_pipeline.m``, follows the SQ context pipeline of
``mbo_qctx`` cycle by cycle. Rumur explores every reachable state of each model, and ``make model``
runs them.

Message model
-------------

The model has one function with one SQ and one CQ, two tags and three command identifiers. Its
actors are the host, host memory, the front end and the back end, and each step of each actor is one
Murphi rule, so the steps of different actors interleave in every order.

The host writes SQ entries at its tail, rings the SQ tail doorbell after one or more entries, reads
CQEs by phase, frees a command's data buffer when it has read the command's CQE, and rings the CQ
head doorbell after one or more CQEs. It takes the SQ head of each CQE as its new head. While it is
enabled it can clear CC.EN at any point. It then waits for CSTS.RDY to clear, abandons every
command it still holds, clears its CQ memory and later sets CC.EN again. Host memory serves each
request at a time of its own choosing, so requests and their acknowledgements are delayed and
reordered freely.

The front end is built from these steps:

* A doorbell write stores its value in the pending doorbell table, which merges writes to one queue.
  A drain step commits the value into the queue context with the tail or head check.
* A claim takes up to two entries from the fetch pointer, capped at the tail, the ring end and the
  free tags that no earlier claim has counted on. It takes a fetch slot and issues the read.
* A fetch returns when host memory serves it. The oldest returned slot retires and advances the
  consumed head by its count. The parser then takes its entries in order, allocates a tag for each
  and hands the command to the back end, or discards the entry while the function is disabling or
  not ready.
* The write mover turns the back end's D2H data into one host write and counts it against the tag.
* A completion request drains its tag until the write mover has no write outstanding for it, then
  closes the tag, reads the consumed SQ head and joins the CQ's post queue.
* The head of the post queue claims the CQ slot and phase and issues the CQE write, or parks the CQ
  when it is full. A CQ head commit clears the park.
* The CQE acknowledgement frees the tag and sets the interrupt pending, and the MSI-X write follows.
* Clearing CC.EN marks the function disabling, marks every tag in use stale and closes it. Once no
  host access is outstanding and no fetch slot is held, the front end discards the queued and parked
  completions and the pending interrupt, deletes both queues with their pending doorbells, and
  clears CSTS.RDY.

The back end takes a command, offers its D2H data, waits until the write mover has accepted it and
then sends the completion request.

Every message has a channel of its own: the read of a fetch slot, the data write and the CQE write of
a tag, the MSI-X write, and the completion request of a tag. The step that receives a message fires
whenever one is in its channel and stops the run with ``error`` when the receiver's state does not
expect it, so an unexpected message is never dropped silently.

.. list-table:: Sizes of the message model
   :header-rows: 1

   * - constant
     - value
     - effect
   * - ``SQ_SIZE``
     - 3
     - two entries can be outstanding, and the ring wraps
   * - ``CQ_SIZE``
     - 2
     - one CQE can be outstanding, so a second completion parks
   * - ``TAG_COUNT``
     - 2
     - claims are capped by free tags
   * - ``CID_COUNT``
     - 3
     - the host can hold more commands than there are tags
   * - ``FETCH_SLOTS``
     - 2
     - two claims can be in flight and return out of order
   * - ``CLAIM_LIMIT``
     - 2
     - a claim can take more than one entry
   * - ``DISABLE_LIMIT``
     - 1
     - one disable and one new enable in each run

.. list-table:: Checks of the message model
   :header-rows: 1
   :widths: 30 70

   * - property
     - how it is checked
   * - each SQ entry is fetched, dispatched and completed exactly once under its own CID
     - Host memory marks an entry fresh when the host writes it and stale when it is read, and a
       read of a stale entry fails. The parser fails on an entry whose CID the host does not hold or
       that was dispatched already. The host fails on a CQE for a CID it does not hold. The liveness
       property requires that from every state the host can reach a state with no command
       outstanding.
   * - no CQE before every data write of its command is acknowledged
     - The post step fails if the tag's data write is still in its channel, and host memory fails if
       a CQE lands before its command's data.
   * - no tag reused while owned
     - A free tag must have no command, completion request, data write or CQE write in any of its
       channels, and the parser fails if it allocates a tag that does.
   * - no host access of the function between CSTS.RDY clear and the next enable
     - Host memory fails on any fetch, data, CQE or MSI-X request in that window, and on a data
       write into a buffer the host has freed.
   * - no CQE in a slot the host has not released
     - A CQ slot is released by the host's CQ head doorbell, and a CQE that lands in an unreleased
       slot fails.
   * - the consumed head in a CQE never passes an entry still being read
     - The post step fails if the head it reports lies past the first entry of a fetch still in
       flight. The host fails if it overwrites an entry that is being read or was never fetched, and
       if the SQ head of a CQE moves backward or past its tail.
   * - deadlock freedom
     - Deadlock detection in the stuck mode fails on any state without an enabled rule, and the
       liveness property above fails on any state from which the commands cannot drain.

Eight cover properties make sure the run reaches the cases that matter: a completion parked with a
second one queued behind it, two fetches in flight, a claim of two entries, the host holding every
CID, a disable with a data write and with a CQE write in flight, and a stale tag draining and its
D2H data dropped after the new enable. Rumur fails the run when a cover is never reached.

SQ context pipeline model
-------------------------

The pipeline model runs one cycle per rule and has no stalls. Every stage advances in every cycle.

.. list-table:: Pipeline stages
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - S0
     - One op is accepted and the context RAM read is issued. The read returns the RAM contents from
       before the write of this cycle.
   * - S1
     - The RAM data arrives.
   * - S2
     - The op is computed on the context of the youngest op in S3, S4 or S5 that targets the same
       queue, or else on the RAM data with the valid, failed and deleting flops.
   * - S3
     - The new context is written to the RAM, the flops and the ready bit are set from it, and the
       result is produced.
   * - S4, S5
     - The contexts written one and two cycles earlier are held for the bypass.

.. list-table:: Clients of the pipeline model
   :header-rows: 1
   :widths: 20 20 60

   * - client
     - op
     - when it is presented
   * - controller
     - create, delete
     - Create with size 2 or 3 while the valid flop is clear, delete while it is set and deleting is
       clear, and never with another create or delete in S0 to S3.
   * - doorbell drain
     - tail commit
     - Any cycle, with any value from 0 to 2, so a queue of size 2 also sees a value equal to its
       size.
   * - arbiter
     - claim
     - Any cycle in which no claim of the same queue is in S1, S2 or S3, with a limit of 1 or 2.
   * - fetcher
     - retire
     - The oldest claim of the queue that took entries, from the cycle after its result left S3, with
       or without the failed mark.
   * - completion engine
     - head read
     - Any cycle.

The block accepts one op a cycle by the fixed priority create and delete, retire, tail commit, head
read, claim. A client that loses keeps no state in the model, so the model lets any single op win in
any cycle, which covers every outcome of the priority. For the same reason the arbiter may present
a claim whether or not the ready bit is set, because a claim that waited behind other ops can be
accepted after its queue stopped being ready. The arbiter limit of 1 to 8 is drawn as 1 or 2 only.
No claim at these sizes can take more than two entries, so every limit from 3 to 8 acts as 2.

The ring base is page aligned and a page holds two entries (``PAGE_ENTRIES``) instead of 64, so the
cap at the page boundary bites inside a ring of three.

Every op that reaches S3 is checked against a shadow context that applies the ops one at a time in
program order. The new context and the result must both match it, or the run fails with "op did not
see the result of the op before it". Each entry also carries a checker state (empty, posted or
claimed). A tail commit may post only empty entries, a claim may take only posted ones, and a retire
may free only claimed ones. An invariant requires that the entries from the consumed head to the
fetch pointer are claimed, those from the fetch pointer to the tail are posted and the rest are
empty, and a second invariant requires that the flops and the ready bit match the shadow. The RAM of
a queue is undefined before its create and after its delete, and Rumur stops on any read of an
undefined value, so no result depends on those contents.

.. list-table:: Instances run by make model
   :header-rows: 1
   :widths: 26 34 40

   * - instance
     - constants
     - contents
   * - ``sq_pipeline_one_queue``
     - as in the file
     - one queue of size 2 or 3, chosen at each create, with every client
   * - ``sq_pipeline_two_queues``
     - ``QUEUE_COUNT`` 2, ``MAX_SIZE`` 2
     - queue 0 with every client, queue 1 created at reset with size 2 and driven by tail commits,
       claims and retires
   * - ``sq_pipeline_without_s5``
     - ``BYPASS_STAGES`` 2
     - the one-queue instance with S5 left out of the bypass, which must fail

Nine cover statements make sure that the bypass takes its context from each of S3, S4 and S5, that
the bypass passes over an op of another queue, and that a tail commit is rejected, a claim takes
zero entries, a claim stops at a page boundary, a retire marks the queue failed and the last retire
completes a delete.

Rules of the design
-------------------

The models settle these rules, which the RTL must follow.

Disable and enable:

* Clearing CC.EN marks every tag that the function holds as stale. A completion for a stale tag
  frees it without a CQE, however many disables and enables have passed since the tag was
  allocated. An epoch compare alone cannot decide this, because firmware can keep a tag across as
  many disables as the epoch has values. The stale mark can be set by a walk of the command table
  during the disable, which must end before CSTS.RDY clears. While the function is disabling, every
  completion is handled as stale.
* A stale tag is drained like any other before it is freed. Its completion waits until the write
  mover has no write outstanding for it, because a data write issued before the disable can still
  be on its way.
* The disable clears CSTS.RDY only when no host access of the function is outstanding and every
  fetch slot of the function has retired, with its entries discarded by the parser. No fetched entry
  survives into the next enable.
* Deleting a queue discards its pending doorbell entry, so a doorbell written before the disable
  can never commit into the queue created by the next enable.
* A closed tag stays closed until it is freed, so D2H data of a stale tag is dropped even after the
  next enable.

Completions:

* Completions to one CQ read the consumed SQ head and claim CQ slots in the same order. They pass
  through one queue per CQ from the head read to the slot claim, and a completion that finds the CQ
  full parks at the head of that queue with the head value it read. The SQ heads that the host reads
  from one CQ therefore never move backward.
* A completion that arrives while a CQ has parked completions is placed behind them, even when the
  CQ has room by then.
* The check for a full CQ and the park are one operation of the CQ context pipeline, and a CQ head
  commit releases the park. A head commit can therefore never fall between the check and the park.

SQ context pipeline:

* S2 takes the valid, failed and deleting flags from the same bypass as the RAM fields. When the op
  in S3 targets the same queue, its new context supplies the flags, because the flops are written
  only at the end of S3. Otherwise the flops are current.
* A claim computes zero entries when the queue is not valid, failed or deleting, because the ready
  bit that the arbiter used can be up to three cycles old.
* A tail commit is rejected when the queue is not valid or is deleting, when ``new_tail`` is not
  below the size, or when ``(new_tail − tail) mod size > size − 1 − (tail − head) mod size`` with
  ``head`` the consumed head. A rejected commit changes nothing.
* A delete of a queue whose consumed head equals its fetch pointer clears valid at once. Otherwise
  it sets deleting, and the retire that brings the consumed head to the fetch pointer clears valid
  and deleting. Firmware sees the delete complete when the valid bit clears.
* A retire advances the consumed head even on a failed queue, and its failed mark sets the failed
  flag. A failed queue claims nothing until it is deleted and created again.
* A head read of a queue that is not valid returns 0.
* The controller keeps at most one create or delete in the pipeline and creates a queue only while
  its valid flop is clear.

The arbiter waits until the result of its previous claim has left S3, which keeps it from issuing
claims that take nothing. The model keeps that wait, and no instance of ``make model`` checks the
context without it.

Counterexamples
---------------

Each counterexample below was found by running a model with the rule that prevents it left out. The
second table of the Design review names the tests that exercise each case in the design.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - case
     - failing sequence
     - fix
   * - epoch wraps under a held tag
     - A command takes tag 0 and reaches the back end. The host clears CC.EN, waits for CSTS.RDY to
       clear, enables again and clears CC.EN again, so a one-bit epoch is back at its first value.
       The back end now completes tag 0, the tag looks current, and the front end goes on to post a
       CQE for it although its queues were deleted. A four-bit epoch wraps the same way after 16
       disables.
     - stale mark on every held tag at disable
   * - stale tag freed with its data write outstanding
     - The write mover accepts the D2H data of tag 0 and issues the host write. The host clears
       CC.EN, and the completion for tag 0 arrives. Freeing the stale tag at once leaves its write
       response in flight for a free tag.
     - drain stale tags before freeing them
   * - fetch slot outlives the disable
     - One entry is claimed and its read is issued. The host clears CC.EN, the read returns, and the
       disable ends because no host access is outstanding. The slot then retires against the
       deleted SQ, or after the next enable its entry is dispatched although the host abandoned it.
     - wait for every fetch slot to retire before clearing CSTS.RDY
   * - pending doorbell survives the disable
     - The host writes one entry and rings tail 1, then clears CC.EN before the doorbell drains. The
       disable ends, the host enables again, and the drain commits tail 1 into the new SQ, whose
       entry 0 the host never wrote.
     - discard the pending entry when the queue is deleted
   * - SQ head moves backward
     - Two entries are claimed separately, and commands A and B complete. A reads head 1, then the
       second retire advances the head and B reads head 2. B claims the CQ slot first and the host
       takes head 2, then A's CQE arrives with head 1. The host sees the head move backward, and its
       count of free entries no longer matches the front end's.
     - one in-order queue per CQ from head read to slot claim
   * - CQE reports the fetch pointer
     - Two entries are claimed separately. Entry 0 is read, dispatched and completed while the read
       of entry 1 is in flight. Its CQE reports head 2, so the host may overwrite entry 1 before it
       is read.
     - report the consumed head
   * - CQE before its data
     - The write mover accepts the D2H data of tag 0, the completion arrives, and the CQE write is
       issued before the data write is acknowledged.
     - drain before the CQE
   * - parked completion never retried
     - A CQE fills the CQ of size 2, and the next completion parks behind it. The host consumes the
       CQE and rings the head doorbell, but the head commit does not release the park, and every
       actor stops.
     - head commit releases the park
   * - disable ends with a data write in flight
     - The write mover issues a data write for tag 0 and the host clears CC.EN. The disable ends at
       once and the data write lands after CSTS.RDY has cleared.
     - wait for outstanding host accesses
   * - flags read from the flops at S2
     - A create in cycle 0 is followed by a tail commit to the same queue in cycle 1. The tail
       commit reaches S2 while the create is in S3, reads valid clear from the flop and is rejected,
       though the shadow accepts it.
     - flags through the S3 bypass
   * - bypass without S5
     - A tail commit to 1 in cycle 0 is followed by a tail commit to 0 in cycle 3. The second reads
       the RAM in the cycle the first writes it, sees tail 0 and accepts, though the shadow
       rejects it. ``make model`` runs this case and expects it to fail, and it first finds the same
       hazard after a create, where the stale RAM data is still undefined.
     - bypass from S3, S4 and S5

Running the models
------------------

You need Rumur, which the Debian package ``rumur`` provides (``apt-get install -y rumur``), and
gcc. Run ``make model`` from the repository root. The target is defined in ``model/model.mk``, and
``make -f model/model.mk model`` runs it alone. It is not part of CI.

The target stops with a message if ``rumur`` or ``gcc`` is missing. For each check it copies the
model into ``$(BUILD_DIR)/model``, sets the instance constants there (Rumur has no option to set
them), generates the verifier, compiles it with ``-O2 -mcx16`` and runs it under a time limit.
``model/run_check.sh`` does one check and reports its progress. A check passes when its outcome is
the expected one, which is a failure with an error trace for ``sq_pipeline_without_s5`` and a clean
run for the others. A time-out, a cover that is never reached, or a Rumur or compiler failure fails
the check. The target ends with a line ``N passed, N failed`` and fails when any check failed.

.. list-table:: Variables of make model
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``BUILD_DIR``
     - ``build`` in the repository root
     - outputs go to ``$(BUILD_DIR)/model``, with one ``.log`` per check
   * - ``MODEL_THREADS``
     - 2
     - threads of each verifier
   * - ``MODEL_TIMEOUT``
     - 300
     - time limit of each check in seconds
   * - ``RUMUR``, ``MODEL_CC``
     - ``rumur``, ``gcc``
     - the tools

.. list-table:: Results of make model (Rumur 2025.02.02, 2 threads)
   :header-rows: 1

   * - check
     - states
     - rules fired
     - time
     - outcome
   * - ``nvme_queue``
     - 2,861,859
     - 12,150,712
     - 128 s
     - no error
   * - ``sq_pipeline_one_queue``
     - 355,147
     - 2,613,833
     - 27 s
     - no error
   * - ``sq_pipeline_two_queues``
     - 1,096,964
     - 9,665,784
     - 145 s
     - no error
   * - ``sq_pipeline_without_s5``
     - about 5,000
     - about 17,000
     - under 1 s
     - error found, as expected

The whole target took 6 minutes 10 seconds. The times were measured on an 8-core machine
that was running other builds at the same time, so they can be shorter on an idle machine. The
models do not read the RTL, so a change of the RTL does not change these results. Of the
128 seconds of ``nvme_queue``, the search took 51 and the liveness pass, which runs on one thread,
took the rest. The state count of the failing check varies from run to run, because the threads
reach the error at different points.

What the models leave out
-------------------------

The message model leaves out:

* more than one function or queue pair, admin commands, the mailbox, firmware and the SR-IOV build
* H2D data, the PRP walker and its list reads, so a list read in flight at disable is not covered
* error responses, failed fetches, bus master enable and shutdown
* interrupt coalescing, masking and the PBA (the one vector has a pending bit that every
  acknowledged CQE sets and that the MSI-X write clears, so a message can cover several CQEs)
* doorbell values that the pending doorbell table rejects, because the host is well behaved and any
  rejected commit fails the run
* a second disable, which the shipped run leaves out to stay under five minutes (the epoch case above
  was found with ``DISABLE_LIMIT`` 2)

It also treats as single steps what the RTL spreads over cycles. Host memory answers the read of
one claim with all of its entries at once, and the answer reaches the fetcher in the same step. The
check for a full CQ and the park are one step, and so are the MSI-X write and its acknowledgement,
and the back end's take of a command and the offer of its data.

The pipeline model leaves out the CQ context pipeline and the order in which the fetcher retires
claims of different queues, which it lets happen in any order. Its two-queue instance uses size 2
for both queues and drives the second queue with tail commits, claims and retires only, so that
the run stays under five minutes. The one-queue instance covers sizes 2 and 3, creates, deletes,
failed retires and head reads.

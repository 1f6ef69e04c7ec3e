Implementation
==============

Maribo-NVMe is implemented on ASAP7 with the stock OpenROAD flow scripts at one clock of 575 MHz
(1,739 ps). You run the flow through three make targets, none of them in CI. ``make synth``
synthesizes and times a whole build and then each of its units alone. ``make pnr`` lays out the
units one by one, because a whole build is far past the 40,000 cells that one layout run can take
on the project's machines. ``make gl`` checks the synthesized netlist in simulation.

Every run reads the same flow configuration (``syn/config.mk``) and the same constraints
(``syn/constraints.sdc``). The configuration takes either a whole build (``MBO_BUILD``) or one unit
of a build (``MBO_UNIT`` with its parameters in ``MBO_UNIT_PARAMS``). The units, their modules and
their parameters are listed once, in ``syn/units.mk``. The flow must be installed in
``$FLOW_HOME`` (``/opt/orfs/flow`` by default).

Constraints
-----------

The clock ``clk`` has a period of 1,739 ps. Every input except the clock gets an input delay and
every output an output delay of 30% of the period (521.7 ps, ``-max``), which is the budget left to
the logic outside the block until the SoC integration supplies real budgets. For hold, every input
has a minimum delay of 100 ps and every output one of 0 (``-min``). A neighbour flop sits behind
the same balanced clock tree, so its data leaves one clock insertion delay after the ideal edge
that the port delays refer to, and 100 ps is just under the least insertion delay of the
controller's clock tree at BC (108 ps in ``make pnr-ctrl``), the smallest tree of the units. A flop
behind an input whose clock arrives later than that, less its own path, gets hold buffers. The output side needs
no budget of its own, because the flop that drives it sits behind a tree at least as deep, so the
input check of the neighbour covers the whole path. Before the clock tree is built the clock is
ideal, so the hold figures of a synthesis alone say little about the ports. Every input is driven
by a ``BUFx2_ASAP7_75t_R`` cell, and outputs drive 4 fF.

The unit runs use the same constraints, so the 30% budgets leave 70% of the period on each side of
a unit boundary. A register-to-register path from one unit to another can therefore take up to
140% of the period while both unit runs meet timing, and units that meet timing alone do not bound
the assembled build. The unit runs do not cover paths between units. Only the whole-build synthesis
times them, and it does so before placement.

The reset of a whole build has one timing exception. ``rst_n`` is not timed from the port of
``mbo_nvme_pf`` or ``mbo_nvme_sriov``, because it is asserted asynchronously and enters the clock
domain only through the reset synchronizer. A unit receives its reset from that synchronizer, so in
a unit run ``rst_n`` is timed like every other input, and its recovery and removal checks count.

Synthesis
---------

``make synth`` runs the flow's synthesis of the PF build (``SYN_BUILD=sriov`` for the other one),
resizes drivers against slew and load limits, and times the netlist at the WC and BC corners. Data
pins only are timed before placement, because the resets are not yet buffered. It then synthesizes
each unit of the build alone, at the sizes that the top gives it, and times each one with the same
script at both corners. It prints a table of cells, area and macros per unit, and then a table
with the worst setup slack, the setup TNS and the worst hold slack of each unit at each corner and
the two ends of its worst setup path. The whole build is flattened, so its netlist keeps no unit
boundary to count by. A unit's own count can differ a little from its share of the whole build,
because optimization across unit ports is lost. ``make synth-units`` runs the unit part alone, and
``SYN_UNITS`` selects some units. Both summaries fail on a missing report or a figure that cannot
be read.

A unit alone gets the same budgets on each of its ports as a whole build. A path that runs
straight from an input to an output of a unit therefore has 695.6 ps, less than most such paths
have inside the build, where one end is usually a register of the next unit. Such a path must
still meet timing, and it is fixed in the RTL rather than by a timing exception.

Layout
------

``make pnr`` takes every unit of the PF build and the function arbiter of the SR-IOV build
(``mbo_sq_arb_fn`` at 32 functions) through the flow to a routed design, then checks each result.
The runs go one after another in ``PNR_DIR`` (``build/pnr`` by default) on ``PNR_CORES`` cores
(4 by default). ``PNR_UNITS`` selects some units, and ``make pnr-<unit>`` lays out one.
``make pnr-report`` prints the table again from the folders that exist. At SR-IOV size the
arbiter has 78,106 cells (commit 66aa8e7), so the unit list lays it out at PF size and the SR-IOV
function arbiter on its own.

A unit is laid out at the size it has in its build where it is under about 40,000 cells. A larger
unit is laid out at reduced parameters, or in pieces, both given in ``syn/units.mk`` (see Units in
pieces below). ``make pnr`` synthesizes each unit or piece first through ``make pnr-synth-<unit>``,
which fails when the run has more than ``PNR_MAX_CELLS`` (40,000) cells. The layout then stops
after synthesis with a message, so a unit that has grown past the limit never starts a layout that
the machine cannot hold. The synthesis log is ``synth.log`` in the unit's folder and the log of the
later steps is ``flow.log``. The flow does not track the parameters, so ``make pnr-synth-<unit>``
clears the unit's folder when they differ from those of its last run.
The table gives the parameters that ``make pnr`` uses and the cells of each unit synthesized
alone. A count at PF size comes from ``make synth-units`` at the commit given (see Results), and a
count at a reduced size from ``make pnr-synth-<unit>``. The function arbiter is counted at SR-IOV
size.

.. list-table:: Units and their layout parameters
   :header-rows: 1

   * - unit
     - module
     - parameters in layout
     - cells alone
   * - regs
     - ``mbo_regs``
     - PF size
     - 15,179 and 18 macros (commit b54f89d)
   * - qctx
     - ``mbo_qctx``
     - PF size
     - 37,071 and 30 macros (commit 11b65ff)
   * - sq_arb
     - ``mbo_sq_arb``
     - PF size
     - 13,945 (commit 66aa8e7)
   * - sq_fetch
     - ``mbo_sq_fetch``
     - 16 I/O and 4 admin slots (``IO_SLOTS``, ``ADMIN_SLOTS``), which keep the 8 read IDs, both
       class rings, the admin slots with their buffer macro and shared read ID, the parser queues
       and the drain and offer paths, and leave out half of the I/O slot records, read queues
       and slot lists and one of the two I/O buffer macros
     - 32,665 and 2 macros at the layout size (commit 1246d39), 46,643 and 3 macros at PF size
       (commit 00cb76f)
   * - cmd_parse
     - ``mbo_cmd_parse``
     - in three pieces at PF size (see Units in pieces)
     - 99,115 and 129 macros (commit 4867dc7)
   * - prp_walk
     - ``mbo_prp_walk``
     - in two pieces, the list block at 13 list slots (see Units in pieces)
     - 57,406 and 6 macros at 192 I/O tags and 16 list slots (commit be73727), 107,841 and 20
       macros at PF size (commit 4cc8acc)
   * - rd_mover
     - ``mbo_rd_mover``
     - ``NUM_TAGS`` 64, ``NUM_SLOTS`` 16, the largest powers of two under the limit, because the
       FIFOs and the slot table that the slot count sets hold most of the flops
     - 39,295 and 8 macros at the layout size (commit 25d1e47), 75,893 and 24 macros at PF size
       (commit c1ba143)
   * - wr_mover
     - ``mbo_wr_mover``
     - in five pieces at PF size (see Units in pieces)
     - 109,651 and 64 macros (commit 0b9c719)
   * - cpl
     - ``mbo_cpl``
     - in five pieces at PF size (see Units in pieces)
     - 90,460 and 86 macros (commit 102db99)
   * - intr
     - ``mbo_intr``
     - PF size
     - 25,891 and 12 macros (commit b54f89d)
   * - host_port
     - ``mbo_host_port``
     - PF size
     - 23,120 (commit 11b65ff)
   * - ctrl
     - ``mbo_ctrl``
     - PF size
     - 9,673 (commit 651a010)
   * - err_merge
     - ``mbo_err_merge``
     - as the top sets it (11 sources, 65-bit records, 32 entries)
     - 20,149 (commit 4cc8acc)
   * - fn_arb
     - ``mbo_sq_arb_fn``
     - SR-IOV size (32 functions)
     - 27,268 (commit 00cb76f)

Six units are past the limit at PF size: the fetcher, the parser, the PRP walker, both movers and
the completion engine. The fetcher and the read mover are laid out at reduced sizes. The parser,
the walker, the write mover and the completion engine stay past the limit at every reduced size
that their benches run, so they are laid out in pieces (see Units in pieces). The size parameters
of the six units default to the sizes of their build, so the tops set none of them. You set them for layout through
``mbo_unit_<unit>_pnr_params`` in ``syn/units.mk``.

.. list-table:: Size parameters of the large units
   :header-rows: 1

   * - module
     - parameter
     - default
     - what it sizes
   * - ``mbo_sq_fetch``
     - ``IO_SLOTS``, ``ADMIN_SLOTS``
     - ``FETCH_IO_SLOTS`` and ``FETCH_ADMIN_SLOTS`` of the package
     - slot records, read queues, slot lists and fetch buffers of each class
   * - ``mbo_cmd_parse``
     - ``IO_TAG_COUNT``
     - 1,024
     - tag state, command table, I/O free list and disable sweep
   * - ``mbo_prp_walk``
     - ``NUM_IO_TAGS``
     - 1,024
     - per-tag state, whose rows hold the I/O tags and then the admin tags
   * - ``mbo_prp_walk``
     - ``NUM_LIST_SLOTS``
     - 32
     - list cache slots, their banks and the list read state
   * - ``mbo_rd_mover``
     - ``NUM_TAGS``
     - tags of the build (1,088 at PF size)
     - busy and stop bits per tag
   * - ``mbo_rd_mover``
     - ``NUM_SLOTS``
     - 48, the read IDs of the host port
     - slot table, reassembly buffer and drain FIFO
   * - ``mbo_wr_mover``
     - ``CONTEXTS``
     - 32
     - open chunk contexts and their rings
   * - ``mbo_cpl``
     - ``NUM_TAGS``
     - tags of the build
     - data error flags, context RAM and list RAMs per tag

The parser's admin tags keep their numbers from 1,024 on at every ``IO_TAG_COUNT``. ``NUM_SLOTS``
and ``CONTEXTS`` must not exceed their defaults, because the queued reads and writes carry the slot
and the context in fields of the package width. A tag at or above ``NUM_TAGS`` must never reach the
completion engine. The read mover moves such a tag, but it cannot stop it and does not wait for its
beats or its read error record at a close. The benches of these units also run at a reduced size in
``make test`` (the suite names that end in ``_reduced`` or ``_layout``), with their tags and queues
drawn within range. The read mover's bench checks the H2D rate only at 48 slots, because fewer
slots cannot cover the 460-cycle host latency.

The figures below come from ``make pnr-synth-<unit>`` with ``mbo_unit_<unit>_pnr_params`` given on
the command line.

.. list-table:: Cells synthesized alone at reduced sizes
   :header-rows: 1

   * - unit
     - parameters
     - cells
   * - cmd_parse
     - ``IO_TAG_COUNT`` 256
     - 92,072
   * - cmd_parse
     - ``IO_TAG_COUNT`` 32
     - 75,641
   * - prp_walk
     - ``NUM_IO_TAGS`` 192, ``NUM_LIST_SLOTS`` 16
     - 57,406 and 6 macros
   * - rd_mover
     - ``NUM_TAGS`` 256
     - 56,190 and 24 macros
   * - rd_mover
     - ``NUM_TAGS`` 256, ``NUM_SLOTS`` 16
     - 41,468 and 8 macros
   * - rd_mover
     - ``NUM_TAGS`` 128, ``NUM_SLOTS`` 16 (commit 74d947b)
     - 39,594 and 8 macros
   * - rd_mover
     - ``NUM_TAGS`` 64, ``NUM_SLOTS`` 16 (commit 25d1e47)
     - 39,295 and 8 macros
   * - wr_mover
     - ``CONTEXTS`` 16
     - 62,202 and 32 macros
   * - cpl
     - ``IOQ_PER_FUNC`` 32, ``NUM_TAGS`` 256
     - 79,519 and 4 macros

The parser's cells fall far less than its tag count, because most of them hold and move the
64-byte entries in the five pipeline stages, the two six-entry dispatch queues and the two offer
stages. A layout of the parser therefore takes its submodules one by one (see Units in pieces). In
the read mover the busy and stop bits take about 13 cells a tag and the record bit about 5 more
(4,994 cells at the 1,088 tags of the PF build), and 32 slots fewer save about 14,700 cells. The
release FIFO of 64 commands, the AR queue and the 256-bit data path stay at every size.
Halving the write mover's contexts saves 12,000 cells, and its finish and record bits per tag, the
16 drain slots, the 48 write IDs and the realigner stay. The completion engine keeps 79,519 cells at a
quarter of its queues and tags, because its list RAMs then fall under the macro threshold and are
built from flops (see Units in pieces).

The PRP walker has a reduced size in the unit list (192 I/O tags and 16 list slots, set through
``NUM_IO_TAGS`` and ``NUM_LIST_SLOTS``), at which its layout benches run, but at 57,406 cells it is
still past the limit, so it is laid out in pieces. Most of its cells are in the list slots, so the
slot count sets the size. The RAM wrapper takes a macro shape only when its macros hold at most a
quarter more bits than the RAM, so the list cache stays in the 256 × 256 macros that the flow loads
down to 13 slots (208 lines a bank). At 12 slots or fewer each bank needs the 64 × 256 shape, which
the flow's macro list does not hold. The 192 I/O tags and the 64 admin tags of the PF build fill the
256 rows of one PRP macro and two chunk state macros. The walker's figures come from
``make synth-units`` at PF size and from ``make pnr-synth-prp_walk`` at the reduced size (57,406
instances with the 6 macros), both at the RTL of commit be73727, whose walker commit 74d947b leaves
unchanged.

Units in pieces
~~~~~~~~~~~~~~~

A unit that stays past the limit at every size its bench runs is laid out one submodule at a time.
Each piece is one submodule, synthesized and laid out as its own top with the parameters that the
unit passes it or at a reduced size of its own, and named ``<unit>_<piece>`` in ``syn/units.mk``.
The unit counts as laid out only when every piece is. ``make pnr-<unit>`` then runs the pieces one
after another, ``make pnr-<unit>_<piece>`` and ``make pnr-synth-<unit>_<piece>`` run one piece, and
``make pnr-report`` lists the pieces under their unit and fails the unit on any piece without
figures. ``make pnr-synth-<unit>`` still synthesizes the whole unit. Every piece runs at PF size
except the walker's list block, which is past the limit at every slot count its benches run. The
figures of this section come from synthesis. The pieces that are laid out are given under Layout
results.

The logic of a unit that lies outside its pieces (its own glue, and the small submodules that are
not pieces) goes through no layout. Its cells are counted against one piece, whose count with them
must stay under the limit. Ports between two pieces, and between a piece and that glue, are timed
only against the port budgets of the constraints, as the ports of a unit are. A path that crosses a
piece boundary is split into two paths with a fixed share of the clock each, so a piece can meet
timing alone while the whole path fails, or the other way round. A path from an input to an output
of a piece has 695.6 ps. ``make pnr-time-<unit>_<piece>`` times a piece after synthesis, as
``make synth-units`` times a unit.

.. list-table:: Layout plan of the four large units
   :header-rows: 1

   * - unit
     - plan
     - layout runs
   * - cmd_parse
     - pieces ``queue`` (serving both dispatch queues), ``held`` and ``tags`` at PF size
     - 3
   * - prp_walk
     - pieces ``list`` at 13 list slots and ``queue``
     - 2
   * - wr_mover
     - pieces ``align``, ``ctx``, ``req``, ``drain`` and ``resp`` at PF size
     - 5
   * - cpl
     - pieces ``list``, ``derr``, ``head``, ``pick`` and ``close`` at PF size
     - 5

``make pnr-hier-<unit>`` synthesizes a unit with the flow's hierarchical synthesis
(``SYNTH_HIERARCHICAL`` 1, ``SYNTH_MINIMUM_KEEP_SIZE`` 0) and prints the cells of each instance, on
its own and with its submodules, macros included. The sum is 4% to 14% above the flat count of
``make pnr-synth-<unit>``, because no optimization crosses an instance port. It takes the same
``mbo_unit_<unit>_pnr_params`` as the other targets, so you give a reduced size on the command
line.

The tables below give the cells of each instance at the smallest size measured for each unit, and
the pieces chosen from them. A submodule without cells of its own (a RAM wrapper around its macros,
for example) is folded into its parent, and small FIFOs and skid buffers are grouped.

.. list-table:: Parser at 32 I/O tags, hierarchy kept (``make pnr-hier-cmd_parse``)
   :header-rows: 1

   * - instance
     - module
     - own cells
     - with submodules
   * - top
     - ``mbo_cmd_parse``
     - 17,283
     - 84,294 and 35 macros
   * - ``u_dispatch``
     - ``mbo_cmd_parse_dispatch``
     - 5,031
     - 57,979 and 13 macros
   * - ``u_dispatch.u_io_queue``
     - ``mbo_cmd_parse_queue``
     - 20,215
     - 20,215
   * - ``u_dispatch.u_admin_queue``
     - ``mbo_cmd_parse_queue``
     - 20,215
     - 20,215
   * - ``u_dispatch.u_held``
     - ``mbo_cmd_parse_held``
     - 3,519
     - 5,503 and 13 macros (five round-robin pickers of 1,957 cells among them)
   * - ``u_dispatch.u_cmd_offer``, ``u_mbx_offer``
     - ``mbo_cmd_parse_offer``
     - 273 each
     - 2,167 each
   * - ``u_dispatch.g_head[0..1].u_head``
     - ``mbo_cmd_parse_head``
     - 885 each
     - 885 each
   * - FIFOs and skid buffers of ``u_dispatch``
     - ``mbo_fifo``, ``mbo_skid``
     - 911
     - 911
   * - ``u_tags``
     - ``mbo_cmd_parse_tags``
     - 3,583
     - 8,359 and 6 macros
   * - ``u_opcode_table``
     - ``mbo_ram_1r1w``
     - 641
     - 673 and 16 macros

Half of the parser is in the two dispatch queues, which keep their six 64-byte entries in flops.
Neither queue depends on the tag count, and only the tag block grows with it, so the parser is laid
out in three pieces at PF size. Both queues have the same parameters, so the queue piece serves
the two instances. The pipeline stages, the opcode table and the dispatch logic around the queues
(the two heads, the offer stages, the skid buffers and the free FIFOs) stay outside the pieces.
They take 30,002 cells at 32 tags and are counted with the held-command piece.

.. list-table:: Write mover at 16 contexts, hierarchy kept (``make pnr-hier-wr_mover``, RTL before commit ee1c835)
   :header-rows: 1

   * - instance
     - module
     - own cells
     - with submodules
   * - top
     - ``mbo_wr_mover``
     - 6
     - 65,613 and 32 macros
   * - ``u_align``
     - ``mbo_wr_align``
     - 10,070
     - 21,512 and 32 macros
   * - ``u_align.u_out_fifo``
     - ``mbo_fifo``
     - 11,378
     - 11,378
   * - ``u_req``
     - ``mbo_wr_req``
     - 7,511
     - 15,069
   * - ``u_req.u_desc_fifo``, ``u_err_fifo``, ``u_walk_fifo``
     - ``mbo_fifo``
     - 4,650, 2,096 and 595
     - 7,341
   * - ``u_ctx``
     - ``mbo_wr_ctx``
     - 11,270
     - 11,270
   * - ``u_drain``
     - ``mbo_wr_drain``
     - 7,684
     - 7,684
   * - ``u_resp``
     - ``mbo_wr_resp``
     - 6,864
     - 6,864
   * - ``u_w_queue``
     - ``mbo_fifo``
     - 2,477
     - 2,477
   * - ``u_aw_skid``
     - ``mbo_skid``
     - 731
     - 731

The write mover's top is only wiring, a four-entry W queue and the AW skid buffer (3,214 cells
outside the pieces, counted with the response piece). Every block is far under the limit, so it is
laid out in five pieces at PF size (32 contexts).

The request piece keeps the descriptors it builds and passes the context piece only the context of
each push (``desc_push_ctx``), because no other descriptor field leaves the piece. Its round-robin
arbiter over the contexts is built into the piece and arbitrates twice from one pointer, once with
the drops and once without them. The walker's response valid holds back the drops of its cycle and
arrives late, so it only selects between the two results at the end. The grant, the drop record,
the push and its context are decoded from both halves of each arbitration before that select, and
the grants are those of one arbiter over the requests of the cycle. The checks on the walk requests
and the record queue are bound to the request block itself, because those signals do not leave it.

.. list-table:: Completion engine, hierarchy kept (``make pnr-hier-cpl``), cells with submodules
   :header-rows: 1

   * - instance
     - module
     - 32 queues, 256 tags
     - PF size (128 queues, 1,088 tags)
   * - top
     - ``mbo_cpl``
     - 82,729 and 4 macros
     - 90,448 and 86 macros
   * - ``u_cq``
     - ``mbo_cpl_cq``
     - 62,718
     - 54,633 and 68 macros
   * - ``u_cq.u_list``
     - ``mbo_cpl_cq_list``
     - 45,157
     - 32,242 and 68 macros
   * - ``u_cq.u_list.u_next_ram``
     - ``mbo_ram_1r1w``
     - 15,465 (flops)
     - 1,221 and 34 macros
   * - ``u_cq.u_list.u_sq_head_ram``
     - ``mbo_ram_1r1w``
     - 22,208 (flops)
     - 1,550 and 34 macros
   * - ``u_cq.u_pick``
     - ``mbo_cpl_cq_pick``
     - 1,841
     - 5,535
   * - ``u_cq.u_ids``
     - ``mbo_cpl_cq_ids``
     - 1,947
     - 1,949
   * - FIFOs and skid buffers of ``u_cq``
     - ``mbo_fifo``, ``mbo_skid``
     - 12,881
     - 13,801
   * - ``u_derr``
     - ``mbo_cpl_derr``
     - 4,012
     - 17,895
   * - ``u_head``
     - ``mbo_cpl_head``
     - 5,345
     - 5,346
   * - ``u_close``
     - ``mbo_cpl_close``
     - 2,465
     - 2,465
   * - ``u_ctx_ram``
     - ``mbo_ram_1r1w``
     - 1,655 and 4 macros
     - 3,550 and 18 macros
   * - ``u_retire``
     - ``mbo_cpl_retire``
     - 675
     - 675
   * - FIFOs and skid buffer of the top
     - ``mbo_fifo``, ``mbo_skid``
     - 5,349
     - 5,349

The completion engine hardly shrinks at 32 queues and 256 tags, because its two list RAMs then
hold fewer than the 4,096 bits at which the RAM wrapper moves to macros and are built from
37,673 cells of flops. At PF size they are macros, and the CQ engine is past the limit only
together with its list. The engine is therefore laid out in five pieces at PF size: the list, the
data error flags, the head stage, the CQ pick and the close stage. The CQ engine's FIFOs, skid
buffers and ID table, the context RAM, the retire stage, the top's FIFOs and the glue of both stay
outside the pieces (26,965 cells at PF size) and are counted with the close piece.

Each piece below was synthesized with ``make pnr-synth-<unit>_<piece>`` and timed with
``make pnr-time-<unit>_<piece>`` (after driver resizing, as in the unit runs). Cells include the
macros. The cells outside the pieces come from the hierarchy tables above.

.. list-table:: Pieces at PF size
   :header-rows: 1

   * - piece
     - module and parameters
     - cells
     - setup WC
     - hold BC
   * - cmd_parse_queue
     - ``mbo_cmd_parse_queue``, ``DEPTH`` 6, ``NUM_FUNCS`` 1
     - 20,525
     - +296.3
     - +36.6
   * - cmd_parse_held
     - ``mbo_cmd_parse_held``
     - 5,143 and 13 macros
     - +280.1
     - +37.3
   * - cmd_parse_tags
     - ``mbo_cmd_parse_tags``, ``NUM_FUNCS`` 1, ``IO_TAG_COUNT`` 1024
     - 31,823 and 100 macros
     - +443.6
     - +19.3
   * - outside the parser's pieces
     - pipeline, opcode table, dispatch logic
     - 30,002 at 32 tags, 35,505 with the held-command piece
     - not timed alone
     - not timed alone
   * - wr_mover_align
     - ``mbo_wr_align``, ``CONTEXTS`` 32, ``RING_BEATS`` 64
     - 24,861 and 64 macros
     - +328.6
     - +7.5
   * - wr_mover_ctx
     - ``mbo_wr_ctx``, ``CONTEXTS`` 32
     - 32,069
     - +153.3
     - +38.2
   * - wr_mover_req
     - ``mbo_wr_req``, ``NUM_FUNCS`` 1, ``CONTEXTS`` 32
     - 29,203
     - +335.4
     - +37.3
   * - wr_mover_drain
     - ``mbo_wr_drain``, ``NUM_FUNCS`` 1, ``CONTEXTS`` 32
     - 19,826
     - +515.0
     - +38.5
   * - wr_mover_resp
     - ``mbo_wr_resp``
     - 8,719
     - +435.1
     - +36.1
   * - outside the write mover's pieces
     - W queue, AW skid buffer
     - 3,214 at 16 contexts, 9,950 with the response piece
     - not timed alone
     - not timed alone
   * - cpl_list
     - ``mbo_cpl_cq_list``, ``NUM_FUNCS`` 1, ``IOQ_PER_FUNC`` 128, ``NUM_TAGS`` 1088
     - 35,132 and 68 macros
     - +211.0
     - +13.3
   * - cpl_derr
     - ``mbo_cpl_derr``, ``NUM_TAGS`` 1088
     - 18,004
     - +622.1
     - +48.8
   * - cpl_head
     - ``mbo_cpl_head``, ``NUM_FUNCS`` 1, ``IOQ_PER_FUNC`` 128
     - 4,411
     - +498.6
     - +49.8
   * - cpl_pick
     - ``mbo_cpl_cq_pick``, ``NUM_FUNCS`` 1, ``IOQ_PER_FUNC`` 128
     - 4,742
     - +155.8
     - +37.2
   * - cpl_close
     - ``mbo_cpl_close``
     - 2,417
     - +611.4
     - +45.3
   * - outside the completion engine's pieces
     - CQ engine queues, ID table, context RAM, retire stage, top queues
     - 26,965, 29,382 with the close piece
     - not timed alone
     - not timed alone

Every piece fits the limit and meets setup at WC and hold at BC alone. The write mover's request
piece registers its drop grant, record flag and covered write position, so no path runs from a
context's walk request (``ctx_want_walk``) through the arbitration to an output. It passes the
walker's answer and the cursor of the answer's request slot to the context piece, which does the
cursor and beat sums of the answer itself, so only the answer's status check (``rsp_ok``) lies
between the walker port and an output. The request piece's worst path runs from ``ctx_want_walk``
through the arbitration into the round-robin pointer (``priority_mask``). The context piece sets
``evict_ready`` a cycle ahead from the next values of the registers that the eviction settle reads,
so the output comes straight from a flop. The drain piece's worst path runs from a slot's context flags
(``slot_ctxs``) through the slot pick to ``finish``, because a slot's answer depends on registered
flags only. The response piece's worst path runs from the error port's ready (``err_wr_ready``) to
``req_err_out_ready``, an input-to-output path. The context piece flushes a drained context from a registered
copy of the drain's tag match, and its worst path runs from the drain's tag (``drain_tag``)
through the tag compare to ``ctx_drain_match``, also from an input to an output. Synthesis maps
the compare into four levels behind the tag's buffer tree, so this path keeps little margin for
the layout. The CQ pick registers the CQ it picks (``pick_post_valid_s1`` and ``pick_post_cq_s1``)
inside the piece, so no path runs from the function state through its arbiters to an output. Its
worst path runs from ``list_pick_dropping`` through the OR of the per-function activity to
``pick_all_fn_list_active``, where the disabling bit is applied once per function after the OR. The
worst paths of the list and the tag block also run from an input to an output (a CQ index or tag
selecting one row of flops), and the list's ``list_post_sq_head`` output comes straight from the
read of its RAM macro. The data error piece registers its answer (``derr_cq_query_list`` and
``derr_cq_query_transfer``) inside the piece, so its worst path runs from the query tag
(``cq_derr_query_tag``) through the select of one of 1,088 flag rows into that register. The CQ
engine queries in the cycle of its context RAM read and uses the registered answer beside the RAM
data in the next cycle, so the register adds no cycle to the CQE build and takes no pick slot. The
registered CQ of the pick selects a list head in the list piece, and the head tag is registered in
the CQ engine. The realigner holds only +7.5 ps at BC before clock tree synthesis, and the tag block
carries 100 of the parser's 129 macros, more than any other unit or piece.

A path from an input to an output of a piece loses up to about 240 ps in layout, because the
router buffers the fan-out of the input. The list and the tag block have worst paths of this kind,
and each needs a register inside the piece, as the pick and the data error piece have, before its
layout can be expected to meet setup.

.. list-table:: PRP walker at 192 I/O tags and 13 list slots, hierarchy kept (``make pnr-hier-prp_walk``)
   :header-rows: 1

   * - instance
     - module
     - own cells
     - with submodules
   * - top
     - ``mbo_prp_walk``
     - 6,713
     - 56,098 and 6 macros
   * - ``u_list``
     - ``mbo_prp_list``
     - 35,493
     - 42,582 and 3 macros
   * - ``u_list.u_read``
     - ``mbo_prp_list_read``
     - 3,939
     - 3,939
   * - ``u_list.u_issue``
     - ``mbo_prp_list_issue``
     - 2,447
     - 2,622
   * - release, free and report arbiters of ``u_list``
     - ``mbo_rr_arb_core``
     - 525
     - 525
   * - ``u_queue``
     - ``mbo_prp_walk_queue``
     - 1,617
     - 6,152
   * - ``u_sweep``
     - ``mbo_prp_walk_sweep``
     - 504
     - 504
   * - ``u_state_ram``
     - ``mbo_ram_1r1w``
     - 142
     - 146 and 2 macros

The walker is laid out in two pieces, its list block (``u_list``) and its translation queue
(``u_queue``). The list block holds most of its cells in the state of the slots and has no
submodule large enough to take out, so its piece runs at 13 slots instead of the 32 of the build.
At 16 slots it has 44,317 cells alone, past the limit. At 13 it keeps the structure that sets its
timing: every per-slot compare and update, selects over the slots four levels deep as at 16 slots,
the issue and read blocks, the arbiters, and cache banks of 256-bit lines in one 256 × 256 macro
each. It leaves out the other 19 slots, the fifth level of every select over the slots, and the
second macro of each cache bank with its read select. The top with its PRP and chunk state RAMs and
the sweep stay outside the pieces (7,363 cells and 3 macros at 192 I/O tags, counted with the queue
piece). The hierarchy of ``make pnr-hier-prp_walk`` above was run with ``NUM_LIST_SLOTS`` 13 given
on the command line.

.. list-table:: Pieces of the PRP walker
   :header-rows: 1

   * - piece
     - module and parameters
     - cells
     - setup WC
     - hold BC
   * - prp_walk_list
     - ``mbo_prp_list``, ``NUM_SLOTS`` 13
     - 37,355 and 3 macros
     - +143.7
     - +4.5
   * - prp_walk_queue
     - ``mbo_prp_walk_queue``
     - 6,572
     - +487.6
     - +47.5
   * - outside the walker's pieces
     - top, PRP and chunk state RAMs, sweep
     - 7,363 and 3 macros at 192 I/O tags, 13,935 with the queue piece
     - not timed alone
     - not timed alone

Each piece was synthesized and timed with ``make pnr-time-prp_walk_<piece>``. The list piece's
worst path runs from the entry of a lookup (``lookup_entry``) through the bank compares to
``lookup_go``, a path from an input to an output of the piece, and the queue's from ``lookup_go`` to
``lookup_next_slot``. The list piece has only +4.5 ps of hold at BC before clock tree synthesis.
The walker's layout benches run at 16 slots, so no bench runs the list block at the size of its
piece.

The detailed router sets the time of a layout. Its first two passes take most of that time, and the
later passes, which work on the violations left, take minutes each (see Layout results). The global
routes of the laid-out units have no overflow on any layer and use at most 37% of a layer, so no
unit has a congestion setting of its own. Most of the violations after the first pass are M2
end-of-line keep-out at cell pins. The iteration limit of the detailed router is left at the flow's
default, so a run never ends early with violations left, and the report fails on any that remain.

The detailed router also needs far more memory than the earlier steps. The largest peaks are 19.4 GB
for the walker's list piece (``prp_walk_list``, stopped after its first pass), 17.5 GB for the queue
contexts in a core of 30%, 16.1 GB for the write context piece (``wr_mover_ctx``, stopped by the
out-of-memory handler) and 15.9 GB for the queue contexts in the core of 40% that they take. These
peaks were reached with at most two layouts on the machine at once, and the table under Layout
results gives the peak of every finished run. Two routers beside a whole-build synthesis and
testbench builds can leave less than 1 GB of a 23 GB machine, so run at most two unit layouts at
once, with no whole-build synthesis beside them. A rerun of ``make pnr-<unit>`` goes on from the
last step that the flow finished, and the log of the run before it is kept as ``flow.previous.log``.

The flow runs with the settings below besides the platform defaults.

.. list-table:: Flow settings
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang``, ``-noabc``
     - SystemVerilog front end, and no ripple-carry adders from the generic abc pass
   * - ``ADDER_MAP_FILE``
     - empty
     - no full-adder chains are extracted, so the generic techmap builds each carry as a Brent-Kung prefix tree
   * - ``CORNERS``
     - ``WC BC``
     - slow and fast corners, each with the macro Liberty files
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 30, 0.55
     - room for buffering and hold repair
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - keeps standard cells off the macro edges
   * - ``TNS_END_PERCENT``
     - 100
     - repairs every failing endpoint, not only the worst ones
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - leaves hold positive after routing
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the RAM macros have no layout

Some runs take settings of their own in ``syn/config.mk``. Their constraints are those of every
run, and the hook (``syn/cts_repair.tcl``, set as ``POST_CTS_TCL``) runs the flow's repair after
clock tree synthesis with the setup and hold margins of every run, followed by detailed placement.

.. list-table:: Settings of single runs
   :header-rows: 1

   * - run
     - settings
     - reason
   * - ``cmd_parse_held``
     - ``CORE_UTILIZATION`` 40, ``SKIP_CTS_REPAIR_TIMING`` 1, ``POST_CTS_TCL``
       ``syn/cts_repair.tcl``, ``MBO_HOLD_BUFFER_PERCENT`` 50
     - Its inputs reach the write data of its 13 ``fakeregfile_32x46`` macros through little more
       than an input buffer, and every macro input has a hold time of 50 ps. Against the 100 ps
       hold budget of the ports the clock tree leaves about 80 ps to repair at WC on each of about
       570 data pins, about four buffers a pin, which is more than the flow's limit of 20% of the
       instance count. The hook repairs with a limit of 50%, and the smaller core (73 µm instead of
       84 µm a side) shortens the clock tree to the macros. The layout inserts 2,529 hold buffers,
       and the piece grows from 5,156 cells after synthesis to 8,828.
   * - ``err_merge``
     - the same as ``cmd_parse_held``
     - Its eleven record inputs reach their hold registers in the same way. The layout inserts
       3,403 hold buffers.
   * - ``sq_fetch``
     - the same as ``cmd_parse_held``, and ``HOLD_SLACK_MARGIN`` 25 ps and ``SETUP_SLACK_MARGIN``
       20 ps
     - Its R beats pass one register (``r_s1``) into the write data of its buffer macros. Under
       the flow's limit the repair in clock tree synthesis stops at 7,008 hold buffers with 3,491
       endpoints still failing hold. With the hook and the common hold margin the BC hold after
       routing ended 0.2 ps short on the R beat register into the admin buffer macro, and with the
       wider hold margin alone the path from the parser's admin ready to the entry output
       (``parse_fetch_admin_ready`` to ``fetch_parse_sqe``) ended 0.8 ps short after the repair at
       global routing.
   * - ``rd_mover``
     - the same as ``cmd_parse_held``
     - The read mover passes its read data through one register into its buffer macros.
   * - ``cmd_parse_tags``
     - the same as ``cmd_parse_held``, and ``CORE_UTILIZATION`` 25 and ``MACRO_PLACE_HALO``
       ``3 3``
     - The tag piece passes its command entries into the write registers of every bank group. Its
       100 macros leave slivers of rows between them, where the hold buffers of the hook and the
       buffers of the repair after global routing could not be placed in a core of 40% or with
       the common halo.
   * - ``host_port``
     - the same as ``cmd_parse_held``
     - The bus master enables of the functions reach the grant registers of both channels through
       little more than an input buffer. Without the hook the repair in clock tree synthesis
       stopped at the flow's buffer limit with hold at −139.2 ps on a grant register
       (``enabled_s1``).
   * - ``qctx``
     - ``CORE_UTILIZATION`` 40
     - Its input ports reach about 4,000 flops and the context macros behind a clock tree five
       levels deep, so the hold repair for the 100 ps input budget puts delay buffers on input
       paths into the macros that are also long for setup. The smaller core shortens the clock
       tree and the repair.
   * - ``wr_mover_req``
     - ``CORE_UTILIZATION`` 22
     - Its 5,315 ports need a longer die edge than a core of 30% gives.
   * - ``wr_mover_ctx``
     - ``CORE_UTILIZATION`` 25, ``GLOBAL_ROUTE_ARGS`` with ``-allow_congestion``,
       ``PRE_GLOBAL_ROUTE_TCL`` ``syn/grt_layers.tcl`` with ``MBO_GRT_LAYER_ADJUSTMENT`` 0.12
     - Its 5,611 ports are more than the pin positions on the edge of a core of 30% or 26%, where
       pin placement stops. At the RTL before commit 3032028, in a core of 26%, the global route
       ended with an overflow of 149 in a small patch where the D2H data crosses to the ring write
       data, and the incremental route after the repair stopped on it. The script lowers the
       capacity cut of the signal layers from the platform's 25% to 12%, and the route then ends
       without overflow (22.9% use at the present RTL in a core of 25%).
   * - ``wr_mover_align``
     - ``CORE_UTILIZATION`` 20, ``MACRO_PLACE_HALO`` ``5 5``
     - Its 64 ring macros sit close together in a core of 30%, and the global router could not
       clear the overflow between their pins.
   * - ``fn_arb``
     - ``CORE_UTILIZATION`` 40
     - Its room and limit outputs come from a deep select after the grant registers, and in a
       core of 30% the clock tree latency left them 55.4 ps short of the output budget after the
       repair at global routing. In a core of 40% the estimate after the repair at global routing
       is 12.5 ps short, and the routed design meets setup with +30.8 ps.

After the flow's last step a check script (``syn/pnr_check.tcl``) loads the routed design with its
extracted parasitics and reports the cell count without fill and tap cells, the cell area, the
worst setup and hold slack at each corner over every path group (the reset's recovery and removal
included), and the signal nets that have two or more pins and no wire. ``syn/pnr_report.py`` reads
these figures and the router's DRC report for every unit and prints them in one table. It fails on a
missing report or an unparsed figure, and on any unit with negative slack, a DRC violation or an
unrouted net.

Layout results
~~~~~~~~~~~~~~

Each run below was laid out with ``make pnr-<unit>`` and read with ``make pnr-report
PNR_UNITS=<unit>`` under the present port budgets (see Constraints). Cells are counted after layout,
so they include the buffers that placement, clock tree synthesis and timing repair add. Slack is in
ps. The table holds the runs whose RTL is the same in the tree as laid out.

.. list-table:: Routed units and pieces at the present RTL
   :header-rows: 1

   * - unit
     - cells
     - area (µm²)
     - macros
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
   * - ctrl
     - 10,532
     - 1,476.9
     - 0
     - +606.2
     - +31.2
     - +928.0
     - +24.6
     - 0
     - 0
   * - regs
     - 15,937
     - 2,225.0
     - 18
     - +413.6
     - +83.2
     - +829.4
     - +21.6
     - 0
     - 0
   * - qctx
     - 41,760
     - 5,478.4
     - 30
     - +33.1
     - +84.2
     - +395.7
     - +9.7
     - 0
     - 0
   * - host_port
     - 28,788
     - 3,727.0
     - 0
     - +108.7
     - +40.9
     - +426.4
     - +37.4
     - 0
     - 0
   * - cpl_head (piece)
     - 4,780
     - 647.1
     - 0
     - +366.7
     - +19.6
     - +553.7
     - +44.8
     - 0
     - 0
   * - cpl_close (piece)
     - 2,390
     - 343.7
     - 0
     - +437.7
     - +19.9
     - +617.8
     - +46.8
     - 0
     - 0
   * - cpl_pick (piece)
     - 4,922
     - 655.1
     - 0
     - +27.1
     - +27.3
     - +399.1
     - +37.5
     - 0
     - 0
   * - cpl_derr (piece)
     - 17,143
     - 2,337.6
     - 0
     - +430.2
     - +31.6
     - +825.4
     - +42.8
     - 0
     - 0
   * - cmd_parse_held (piece)
     - 8,828
     - 981.5
     - 13
     - +20.9
     - +31.6
     - +454.3
     - +26.5
     - 0
     - 0
   * - prp_walk_queue (piece)
     - 6,748
     - 969.0
     - 0
     - +381.0
     - +30.6
     - +553.6
     - +46.0
     - 0
     - 0
   * - err_merge
     - 23,438
     - 3,146.6
     - 0
     - +35.1
     - +47.9
     - +394.8
     - +39.3
     - 0
     - 0
   * - intr
     - 25,978
     - 3,750.0
     - 12
     - +242.6
     - +82.1
     - +711.8
     - +5.8
     - 0
     - 0
   * - wr_mover_drain (piece)
     - 19,852
     - 2,893.0
     - 0
     - +30.9
     - +38.8
     - +615.4
     - +39.2
     - 0
     - 0
   * - cmd_parse_queue (piece)
     - 23,493
     - 3,046.2
     - 0
     - +56.8
     - +63.0
     - +438.9
     - +37.3
     - 0
     - 0
   * - wr_mover_resp (piece)
     - 9,320
     - 1,179.4
     - 0
     - +210.0
     - +29.2
     - +497.7
     - +37.2
     - 0
     - 0
   * - rd_mover (64 tags, 16 slots)
     - 44,949
     - 6,014.7
     - 8
     - +37.5
     - +50.4
     - +397.0
     - +8.3
     - 0
     - 0
   * - fn_arb
     - 28,936
     - 3,817.6
     - 0
     - +33.0
     - +52.9
     - +390.7
     - +37.6
     - 0
     - 0
   * - sq_fetch (16 I/O and 4 admin slots)
     - 39,002
     - 5,164.8
     - 2
     - +22.0
     - +82.1
     - +319.8
     - +17.0
     - 0
     - 0
   * - sq_arb
     - 14,581
     - 1,693.2
     - 0
     - +101.2
     - +38.0
     - +697.2
     - +37.0
     - 0
     - 0

Every run in the table routed every net with 0 DRC violations and meets setup and hold at both
corners. The queue contexts ran at commit 8722552, whose queue context logic is that of the present RTL,
in a core of 40% utilization (see Settings of single runs), and their worst WC path runs from ``ctrl_qctx_op_valid`` to
``qctx_regs_commit_ready``, a path from an input to an output. The host port's worst WC path runs
from the fetcher's AR request (``fetch_hport_ar``) to the walker's AR ready (``hport_walk_ar_ready``),
again from an input to an output. The held-command piece's worst WC path
runs from a slot flag (``slot_stale``) through the entry picks to ``rd_claim``, and its worst hold at
BC is at the write data of a macro.

.. list-table:: Detailed router of the layouts
   :header-rows: 1

   * - unit
     - threads
     - first pass
     - second pass
     - third pass
     - end
   * - regs
     - 3
     - 4,438, 7 minutes
     - 460, 9 minutes
     - 285, 3 minutes
     - 0 after 7 passes, 27 minutes, 7.8 GB, 46 minutes in all
   * - qctx
     - 3
     - 12,867, 15 minutes
     - 1,439, 16 minutes
     - 739, 7 minutes
     - 0 after 6 passes, 47 minutes, 15.9 GB, 65 minutes in all
   * - host_port
     - 2
     - 6,258, 11 minutes
     - 669, 12 minutes
     - 279, 5 minutes
     - 0 after 4 passes, 35 minutes, 8.4 GB
   * - cpl_head
     - 3
     - 1,004, 3 minutes
     - 55, 2 minutes
     - 28, under 1 minute
     - 0 after 4 passes, 8 minutes, 2.8 GB, 18 minutes in all
   * - cpl_close
     - 3
     - 466, 2 minutes
     - 43, 1 minute
     - 4, under 1 minute
     - 0 after 4 passes, 3 minutes, 2.2 GB, 6 minutes in all
   * - cpl_pick
     - 3
     - 1,783, 9 minutes
     - 234, 2 minutes
     - 139, 2 minutes
     - 0 after 4 passes, 15 minutes, 3.1 GB, 26 minutes in all
   * - cpl_derr
     - 3
     - 6,371, 8 minutes
     - 1,103, 8 minutes
     - 1,034, 7 minutes
     - 0 after 7 passes, 28 minutes, 7.2 GB, 36 minutes in all
   * - cmd_parse_held
     - 2
     - 3,728, 7 minutes
     - 924, 9 minutes
     - 507, 5 minutes
     - 0 after 7 passes, 25 minutes, 3.9 GB, 32 minutes in all
   * - prp_walk_queue
     - 2
     - 1,191, 3 minutes
     - 80, 3 minutes
     - 40, 1 minute
     - 0 after 4 passes, 9 minutes, 3.1 GB, 12 minutes in all
   * - err_merge
     - 2
     - 5,579, 9 minutes
     - 939, 10 minutes
     - 587, 6 minutes
     - 0 after 5 passes, 32 minutes, 7.2 GB, 42 minutes in all
   * - fn_arb
     - 2
     - 7,355, 14 minutes
     - 669, 14 minutes
     - 424, 7 minutes
     - 0 after 7 passes, 39 minutes, 9.2 GB, the router started again after two stops to leave memory
   * - sq_arb
     - 2
     - 5,714, 8 minutes
     - 1,138, 9 minutes
     - 826, 7 minutes
     - 0 after 6 passes, 29 minutes, 5.6 GB, the router started again after a stop to leave memory
   * - intr
     - 3
     - 8,067, 10 minutes
     - 1,340, 11 minutes
     - 973, 8 minutes
     - 0 after 7 passes, 37 minutes, 10.6 GB, the router resumed after a stop to leave
       memory
   * - sq_fetch
     - 2
     - 8,356, 20 minutes
     - 902, 24 minutes
     - 515, 10 minutes
     - 0 after 7 passes, 59 minutes, 13.2 GB, the router started again after a stop to leave memory
   * - wr_mover_drain
     - 3
     - 8,372, 18 minutes
     - 1,700, 12 minutes
     - 1,426, 7 minutes
     - 0 after 7 passes, 45 minutes, 8.8 GB
   * - cmd_parse_queue
     - 3
     - 3,793, 7 minutes
     - 309, 7 minutes
     - 122, 2 minutes
     - 0 after 5 passes, 21 minutes, 8.2 GB
   * - wr_mover_resp
     - 3
     - 2,817, 3 minutes
     - 291, 4 minutes
     - 166, 2 minutes
     - 0 after 5 passes, 13 minutes, 4.2 GB
   * - ctrl
     - 3
     - 2,230, 4 minutes
     - 132, 4 minutes
     - 53, 1 minute
     - 0 after 4 passes, 10 minutes, 4.7 GB, 16 minutes in all
   * - rd_mover
     - 3
     - not kept
     - not kept
     - not kept
     - 0, 50 minutes, 15.2 GB

Each run took 2 or 3 threads beside builds, tests and syntheses on the other cores of an 8-core
machine. The time "in all" runs from the start of synthesis to the end of the flow's last step. The
read mover's run was made on the read mover RTL of the present tree at its present layout size, and
its folder, with the router's log, was not kept.

The write mover's context piece was taken through the flow once at the present RTL, and the
request piece only at the RTL before commit 3032028, which moved the sums of the walker answer from
the request piece into the context piece and registered ``evict_ready``. Neither run reached the
check script, so their figures come from the flow's reports.

.. list-table:: Runs of the write mover's context and request pieces that miss a check
   :header-rows: 1

   * - piece
     - attempts
     - best run
   * - ``wr_mover_ctx``
     - Three at the RTL before commit 3032028, in a core of 26%. The global route of the first
       stopped on an overflow of 149 in the patch where the D2H data crosses to the ring write
       data. In the second, with ``-allow_congestion``, the incremental route after the repair
       stopped on the same overflow (GRT-0232). The third, with the layer capacity of
       ``syn/grt_layers.tcl``, routed globally without overflow and left −63.4 ps setup at WC on
       ``evict_ready``. Its detailed router left 17,292, 3,640, 3,169 and 1,066 violations after its
       first four passes and 520 after its eleventh, at 15.8 GB, and was stopped. At the present
       RTL the piece has 5,611 ports, and pin placement stopped in the core of 26% because the
       edge holds only 5,592 positions.
     - The fourth, at the present RTL in a core of 25% with a placement density of 0.45, routed
       globally without overflow at 22.9% use with 45,674 instances, and after the repair at global
       routing setup at WC was +4.4 ps (on ``ctx_close``) with hold met. Its detailed router on 2
       threads left 15,890 violations after its first pass (25 minutes) and still 5,792 at 90% of
       its second (28 minutes), at 15.9 GB, more than the third run at that point. It was stopped
       to free the memory for the SR-IOV synthesis and the other layouts.
   * - ``wr_mover_req``
     - Two at the RTL before commit 3032028. In a core of 25% pin placement stopped, because its
       5,275 ports need a longer edge.
     - In its core of 22% the global route had no overflow at 29.5% use, with 35,302 placed
       instances. After the repair at global routing the setup slack at WC was −38.8 ps on the
       path from the walker's answer (``walk_wr_rsp``) through the beat count to
       ``rsp_beats_m1``, a path that the present RTL no longer has. Its detailed router on 2
       threads was stopped at 40% of its first pass with 3,339 violations at 10.9 GB. In earlier
       runs at this core it left 14,900, 3,593 and 3,109 violations after its first three passes
       (57, 35 and 20 minutes on 3 threads, 15.3 GB). The piece has not been run at the present
       RTL, because the memory of the machine held only one of the two write pieces' routers
       beside the other runs.

The parser's tag piece (``cmd_parse_tags``, 31,823 cells and 100 macros after synthesis) routed
globally without overflow at 23.0% use with +0.9 ps setup at WC after the repair, in a core of 25%
with the halo of Settings of single runs. Its detailed router passed 20 GB at 30% of its first pass on
3 threads and 21.8 GB at 60% of it on 2 threads (11,535 violations), and was stopped both times to
keep the memory of the machine. The write mover's realigner piece (``wr_mover_align``, 24,861 cells and
64 macros) routed globally without overflow at 15.9% use in a core of 20%, and its incremental
route after the repair had not ended after 90 minutes, when it was stopped. In a third run with the
global route arguments of the context piece, the clock tree reached the registers after about
777 ps, so after clock tree synthesis the piece was −109 ps short at WC from the output FIFO's read
pointer to ``w_beat`` and needed 984 hold buffers on its input registers. The repair at global
routing brought setup to +10.1 ps in 41 minutes, and the incremental route after it again had not
ended after 37 minutes, when it was stopped.

The walker's list piece (``prp_walk_list``) has 37,892 cells after synthesis and 46,630 before
detailed routing. Its global route had no overflow at 10.1% use. Its detailed router was stopped
after the first pass (12,894 violations) at 19.4 GB, in a run on the present walker RTL. The
detailed router of the completion engine's list piece (``cpl_list``, 35,132 cells after synthesis)
passed 15 GB in its first pass in an earlier run, and the piece was not run again.

The fetcher is past the limit at PF size (46,643 cells and 3 macros) and is laid out at 16 I/O and
4 admin slots with the hold repair settings of ``cmd_parse_held`` and margins of its own (see
Settings of single runs). At that size ``make pnr-synth-sq_fetch`` gives 32,893 cells and 2
macros at the present RTL. At the RTL before commit 00cb76f ``make pnr-time-sq_fetch`` gave
+165.9 ps setup at WC and +1.4 ps hold at BC from the R beat register (``r_s1``) into the write data
of the admin slots' 64 × 256 macro. At PF size the worst setup path runs from
``parse_fetch_io_ready`` to ``fetch_parse_sqe`` (+226.6 ps at WC), and the same hold path has
+4.5 ps at BC.

``wr_mover_ctx``, ``wr_mover_req``, ``cmd_parse_tags``, ``wr_mover_align``, ``prp_walk_list`` and
``cpl_list`` have no layout at the present RTL that meets every check. ``make pnr`` as a whole has
therefore not run, and ``make pnr-report`` over every unit fails on the units that have no check
log.

Gate-level checks
-----------------

``make gl`` simulates synthesized netlists with the ASAP7 cell models of the installed platform
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the ``*RVT*.v`` files and ``empty.v``) and the
macro models in ``rtl/common/asap7``. It runs four checks, which are also make targets of their
own: flop pairs of the cell models that show whether a flop can see another flop's new value at
the same clock edge (``make gl-race``), a unit netlist against its RTL (``make gl-unit``), reset of
the PF build from unknown state in Icarus Verilog (``make gl-reset``) and a top-level test of the PF
build in Verilator (``make gl-test``).

The PF checks read the netlist that ``make synth`` writes,
``build/syn/pf/results/asap7/mbo_nvme_pf/base/1_2_yosys.v``. When that file is missing, ``make gl``
runs ``make synth-pf`` first, whose synthesis took 26 minutes on 3 cores at 4.7 GB at commit
b1d4182. You can name another netlist with ``GL_NETLIST``, for example one from a synthesis
run in another tree, and it is then used as it is and never synthesized. The netlist is not remade
when the RTL changes, because a touched file would otherwise start a whole-build synthesis. Each
check prints a note when a file in ``rtl/`` is newer than the netlist, and you then run
``make synth-pf`` again.

The whole PF build is simulated, not a build with fewer queues, because the tag, buffer and list
storage does not shrink with the queue count.

Cell models
~~~~~~~~~~~

Verilator reads a copy of the cell models in ``build/gl/cells`` with
the notifier rows of the flop primitives removed (the rows that make a flop unknown on any change of
its timing-check notifier). Verilator ignores timing checks, so a notifier never changes and these
rows can never match. With them, Verilator gives every flop a trigger of its own, and the time of
its scheduling step grows far faster than the flop count. Without them every flop shares the clock
trigger. The copy is never committed.

The copy also replaces the two flop primitives that every flop cell of the library is built on
(``altos_dff`` and ``altos_dff_sr_0``) with the modules in ``dv/gl/gl_cell_flops.sv``. These update
their output with a nonblocking assignment on the rising clock edge, as an RTL flop does, and give
the asynchronous set and reset the priority that the primitive gives them. Verilator schedules a
flop primitive apart from the RTL flops and changes its output as soon as it has run. At zero delay
a flop can then sample a value that another flop has already updated at the same edge, and a unit
netlist among RTL units or around RTL macro models can run a cycle early on some of its paths. The
copy stops the build when a flop primitive is left in it. The latch primitive is kept, because no
unit netlist has a latch cell. The flop modules react to edges of the asynchronous set and reset,
so a reset that is already low at time 0 acts only at the first clock edge. The 20-cycle reset of
the testbench covers this.

The copy also leaves out everything that only the timing checks read: the specify blocks, the gates
that form the timing conditions of the flop cells, the check primitives on the flop inputs
(``altos_dff_err`` and its kin) and the delayed copies of the pins, whose users then read the pins
themselves. None of it reaches a cell output in Verilator, but it is about 29% of the primitive
instances in the PF netlist (524,000 of 1,827,000), and Verilator carries it through its early
passes. The copy stops the build when any of it is left.

Icarus Verilog reads a copy of its own in ``build/gl/cells_icarus``, in which each of the two flop
primitives is placed in a module of ``dv/gl/gl_cell_flops_icarus.sv``. The primitive keeps its
table there, and the module passes its output on with a nonblocking assignment. A flop primitive
changes its output in the active region of the clock edge, as a gate does. A flop whose clock
passes more buffer or gate cells than the clock of the flop that feeds it can therefore sample the
new value, depending on the event order. In the pairs below, flops whose clock pins are on one net
never did so, in either placement order. The modules of the Verilator copy are not used here,
because in a four-state simulator they turn an unknown set or reset into a known flop value, and
unknown values are what ``make gl-reset`` looks for.

``make gl-race`` runs twelve flop pairs of the cell models for 200 cycles of random data. On every
falling edge it checks that the launch flop holds the data of the last rising edge and the capture
flop the data of the edge before. Six pairs are skewed, in that the capture clock passes one to four
buffers or a clock gate that the launch clock does not. The others have equal clock paths or an RTL
flop at one end, and one skewed pair uses the flop with set and reset. With the unchanged
primitives in Icarus Verilog, the pair with four buffers sampled a cycle early on all 87 cycles in
which the data changed, and the other skewed pairs happened to agree. The target fails unless at
least one skewed pair does so, to show that the pairs can see the race at all. With the Icarus copy
and with the Verilator copy every pair agrees.

The output copy of each flop module is made once at time 0 and then on every change of the
primitive. A primitive held in set or reset from the start can settle at time 0 before a plain
``always`` block waits on it, and the cell output then stays unknown. With such a block the Icarus
replay of ``make gl-unit`` fails from its second cycle on, so ``make gl-race`` also holds one flop
in reset and one in set from time 0.

The unit netlists of ``make synth-units`` that were examined have no cell on the clock. Every flop
and macro clock pin is on the clock port, as in the unskewed pairs, in the error merge (3,465
flops), the PRP walker (14,403 flops and 20 macros) and the write mover (12,323 flops and 64
macros), so ``make gl-unit`` on these netlists does not depend on the race. The PF netlist of
``make gl-reset`` has not been examined for this. A netlist named with ``GL_NETLIST`` after clock
tree synthesis would be exposed to the race with the unchanged primitives.

Unit netlist against its RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gl-unit`` synthesizes the error merge alone (``make synth-units SYN_UNITS=err_merge``,
20,149 cells) and runs its netlist beside its RTL in Verilator for 20,000 cycles
(``GL_UNIT_CYCLES``) of random source records, drops and output back-pressure. Every output is
compared in every cycle, the record only while it is valid. The Verilator run writes its inputs and
the RTL's outputs to a trace, and Icarus Verilog replays the trace on the netlist. Either run fails
on a mismatch, or if no record left the block. The check shows in a few minutes that both
simulators run the cell models as the RTL runs, before the long builds of the whole netlist.

Top-level test
~~~~~~~~~~~~~~

``make gl-test`` builds the top-level testbench in Verilator around the netlist and runs
``first_release_rw`` (``GL_TEST``, ``GL_SEED``). The bound assertion checkers and the coverage
points are left out, because they name RTL signals that the netlist no longer has. The build is
split into two steps, so that the Verilator front end has freed its memory before the C++ compiler
starts, and the compiler runs on 2 jobs (``GL_JOBS``) at ``-O1``. Each step prints its wall time
and the peak memory of its largest process. The top-level testbench probes the parser's intake
inside the DUT, and a flattened netlist has no unit hierarchy, so this build ties that probe off.

Verilator 5.052 decides which modules to inline by counting the instances of each module once for
every instance, so the decision grows with the square of the instance count of one cell (AO21x1
alone has 84,120 instances in the PF netlist). ``make gl-test`` therefore spreads the instances
over numbered copies of their cell modules, at most 1,000 instances to a copy
(``GL_SPREAD_SIZE``), which gives 662 copies of 51 cell types for the PF netlist at commit b1d4182. The copies and
the renamed netlist are written to ``build/gl/spread``. Keeping the cells as modules instead
(``no_inline``) is not used, because the linking after scoping then grows as fast and takes about
45% more memory.

On the netlist of ``make synth-pf`` at commit 0b9c719 (628,554 cells and 386 macros, 671 module
copies of 58 cell types after the spread), ``first_release_rw`` seed 1 passes with 0 errors after
106,188 cycles, 320 commands and 32 admin commands, the same counts as the RTL run of the suite
(``top_first_release_rw_s1``).

.. list-table:: ``make gl-test`` on the whole PF netlist (commit 0b9c719)
   :header-rows: 1

   * - step
     - wall time
     - peak
   * - Verilator
     - 690 s
     - 13.39 GB
   * - C++ compile on 3 jobs
     - 507 s
     - 1.29 GB
   * - ``first_release_rw`` seed 1
     - 49 s
     - 0.04 GB

The whole target took 22 minutes. Start ``make gl-test``
only on a machine that has at least 15 GB free for the Verilator step.

Top-level test with unit netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gl-test-units`` runs the same test on the RTL top with the units named in ``GL_UNITS``
replaced by their own netlists from ``make synth-units``
(``build/syn/pf_units/<unit>/results/asap7/<module>/base/1_2_yosys.v``), for example::

   make gl-test-units GL_UNITS="err_merge ctrl host_port"

The rest of the top stays RTL. A unit whose netlist is missing is synthesized first. A unit
netlist has flat vector ports and no parameters, so it is renamed to ``<module>_gl`` and placed
behind a wrapper that has the header of the unit's RTL module. The top then instantiates the unit
with its parameters and struct ports unchanged. The wrapper packs each unpacked array port with
element 0 in the top bits, as the flow writes it. It stops the run at time 0 when a parameter or a
port width differs from the size that the unit was synthesized at, which ``syn/units.mk`` gives.

Every bound checker and cover point stays in, except the binds into a replaced unit. For a unit
with a folder of its own, these are the binds into every module of that folder, and for the error
merge the binds into its module only. The build prints how many binds of each file it keeps.
Cover points are counted without line coverage, into ``<test>.dat``. The two build steps, the
cell models and the compiler settings are those of ``make gl-test``, and each set of units is built
in a folder of its own in ``build/gl/units``. A run passes on the same verdict as the RTL test,
that is, 0 errors from the test's checks, the reference model and the bound checkers. The compile
of the RTL part takes most of the build time, so you can shorten it by about a third with
``GL_CXX_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"`` at the cost of a slower run. ``make gl``
does not run this target.

To find where a failing run leaves the RTL, set ``GL_SHADOW=1``. Each wrapper then also runs a
renamed copy of its unit's RTL on the same inputs and prints the first four differences of each
output on the falling clock edge after reset. These lines never change the verdict. A payload that
is not qualified by its valid can differ from the start, because the netlist's flops without reset
start from other values than the RTL's. The build goes to a folder of its own with the suffix
``-shadow``.

The table below gives the builds at commit b54f89d, which together replace every unit of the PF
build at least once. Their netlists come from ``make synth-units`` at commit 328317b, whose
``rtl/`` and ``syn/`` are the same as those of commit b54f89d. The RTL has changed since in 32
files, the whole write mover among them, and these builds have not been rerun.

When you bring netlists from another tree, also name the error merge netlist with ``-o`` and its
full path, for example::

   make -o $PWD/build/syn/pf_units/err_merge/results/asap7/mbo_err_merge/base/1_2_yosys.v \
       gl-test-units GL_UNITS="err_merge ctrl"

Its rule is that of ``make gl-unit``, which synthesizes the unit again whenever one of its RTL
files is newer, whereas the other units are synthesized only when their netlist is missing.

Each build ran with the flop modules in the cell models and was compiled at ``-O0`` on 2 jobs, one
build at a time on a machine shared with two layouts and other builds, so the step times are wall
times on that loaded machine. The test of one build ran while the next build was made. A build
passes only when every figure of its final lines equals that of the RTL run of the same test at
the same RTL (``make test``, ``top_first_release_rw_s1``), which ends with 0 errors after 103,809
cycles, 320 commands and 32 admin commands, with the controller ready at cycle 1,890. In every build
below, each of the 12 progress lines of the log also equals that of the RTL run. Every command also
sets ``GL_CXX_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"``.

.. list-table:: First-release test with unit netlists at commit b54f89d
   :header-rows: 1

   * - command
     - netlist
     - Verilator step
     - compile
     - run
     - result
   * - ``make gl-test-units GL_UNITS="qctx sq_arb intr regs host_port ctrl err_merge"``
     - 138,749 cells and 60 macros
     - 267 s at 3.21 GB
     - 432 s at 0.75 GB
     - 110 s
     - passes with 0 errors after 103,809 cycles, 320 commands and 32 admin commands, controller
       ready at cycle 1,890
   * - ``make gl-test-units GL_UNITS="sq_fetch rd_mover"``
     - 110,447 cells and 26 macros
     - 300 s at 2.44 GB
     - 425 s at 0.70 GB
     - 117 s
     - passes with 0 errors after 103,809 cycles, 320 commands and 32 admin commands, controller
       ready at cycle 1,890
   * - ``make gl-test-units GL_UNITS="cpl wr_mover"``
     - 165,653 cells and 150 macros
     - 387 s at 3.87 GB
     - 433 s at 0.82 GB
     - 96 s
     - passes with 0 errors after 103,809 cycles, 320 commands and 32 admin commands, controller
       ready at cycle 1,890
   * - ``make gl-test-units GL_UNITS=cmd_parse``
     - 99,809 cells and 129 macros
     - 202 s at 2.38 GB
     - 449 s at 0.72 GB
     - 91 s
     - passes with 0 errors after 103,809 cycles, 320 commands and 32 admin commands, controller
       ready at cycle 1,890
   * - ``make gl-test-units GL_UNITS=prp_walk``
     - 107,030 cells and 20 macros
     - 201 s at 2.77 GB
     - 610 s at 0.72 GB
     - 115 s
     - passes with 0 errors after 103,809 cycles, 320 commands and 32 admin commands, controller
       ready at cycle 1,890
   * - ``make gl-test-units GL_UNITS=``
     - none, the RTL run
     - 28 s at 0.38 GB
     - 416 s at 0.64 GB
     - 87 s
     - passes with 0 errors after 103,809 cycles, 320 commands and 32 admin commands, controller
       ready at cycle 1,890

Each build with netlists took 11 to 14 minutes from the wrappers to the compiled testbench. The
peak of its Verilator step grows roughly with the cells it holds, from 2.38 GB for the parser to
3.87 GB for the completion engine and the write mover together, so make sure that well over 4 GB
is free before you start a build of that size.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``make gl-reset`` simulates the netlist in Icarus Verilog, where every flop and macro starts
unknown. It holds reset for 20 cycles with every request input low and every ready input high, and
then checks on every clock for 200 cycles after the release that each control output is 0 or 1.
The control outputs are every valid and ready of the AXI4, AXI4-Lite and stream ports and the
status output ``cfg_flr_done``. MSI-X messages are writes on the AXI4 port, so their valids are
among them. Response codes and payloads are qualified by their valid and are not checked. The write
data and H2D data outputs have no reset, so the check fails unless they are still unknown at the
end of reset, which shows that the run started from unknown state.

Results
-------

Each figure names the make target that measured it and the commit of the RTL it was measured on.
The layouts are given under Layout results.

.. list-table:: Measured results
   :header-rows: 1

   * - figure
     - result
     - measured by
   * - synthesized PF build (commit 0b9c719, the present RTL and port budgets)
     - 628,554 standard cells (86,905.7 µm²) and 386 macros (89,194.7 µm²), synthesis 34 minutes
       on 3 cores at 4.7 GB beside layouts
     - ``make synth-pf``
   * - timing of the synthesized PF build before placement (commit 0b9c719)
     - setup +338.9 ps at WC (TNS 0) and +855.9 ps at BC, hold +61.3 ps at WC and +4.5 ps at BC.
       The worst WC path runs inside the fetcher, from the read pointer of the admin class list to
       the count of the I/O class list, and the worst BC path from the D2H input (``d2h_tid``) to
       the write mover's registered ``evict_ready``
     - ``make synth-pf``
   * - synthesized SR-IOV build (commit 0b9c719, the present RTL and port budgets)
     - 907,698 standard cells (123,965.9 µm²) and 491 macros (101,587.6 µm²), synthesis 67
       minutes on 3 cores at 6.7 GB beside layouts
     - ``make synth-sriov``
   * - timing of the synthesized SR-IOV build before placement (commit 0b9c719)
     - setup +225.9 ps at WC (TNS 0) and +817.9 ps at BC, hold +58.3 ps at WC and +2.3 ps at BC.
       The worst WC path runs inside the parser's held stage, from ``slot_stale`` to ``stale_s1``,
       and the worst BC path from the D2H input (``d2h_tid``) to the write mover's registered
       ``evict_ready``
     - ``make synth-sriov``
   * - reset of the PF netlist of commit 0b9c719 (628,554 cells) from unknown
       state in Icarus Verilog
     - every control output known in all 201 samples from the end of reset, compile 188 s at
       8.21 GB, simulation 172 s at 3.30 GB
     - ``make gl-reset``
   * - error merge netlist against its RTL (commit 4cc8acc, 20,149 cells)
     - all 20,000 cycles equal in Verilator and in the Icarus Verilog replay, with the taken pulse
       and the record compared, 14,986 records out, 351 s for both builds and runs
     - ``make gl-unit``
   * - same-edge race of the cell model flops in Icarus Verilog 13.0 and Verilator 5.052
     - with the unchanged primitives in Icarus Verilog, 1 of 6 skewed flop pairs sampled a cycle
       early in 87 of 200 cycles. With the Icarus and Verilator copies all 12 pairs agree and the
       flops held in set or reset are known.
     - ``make gl-race``
   * - ``first_release_rw`` seed 1 with unit netlists in the RTL top (commit b54f89d, netlists of
       ``make synth-units`` at commit 328317b)
     - passes with 0 errors after 103,809 cycles, 320 commands and 32 admin commands, controller
       ready at cycle 1,890, as in the RTL run, in each of five builds that together replace
       every unit of the PF build (see Top-level test with unit netlists)
     - ``make gl-test-units GL_UNITS="<units>"``

Each unit below was synthesized alone at the size that its build gives it and timed with the
whole build's script, so the slacks are in ps after driver resizing with the 30% port budgets.
Each row is the unit's last run, on the RTL of the commit given. Every unit meets setup and hold at
both corners at PF size.

.. list-table:: Units synthesized alone at PF size (``make synth-units SYN_UNITS=<unit>``)
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - macros
     - setup WC
     - notes
   * - regs
     - b54f89d
     - 15,179
     - 18
     - +655.5
     -
   * - qctx
     - 11b65ff
     - 37,071
     - 30
     - +438.3
     - hold +73.8 at WC, setup +574.0 and hold +10.5 at BC
   * - sq_arb
     - 66aa8e7
     - 13,945
     - 0
     - +251.4
     - hold +78.6 at WC, setup +743.1 and hold +36.5 at BC
   * - sq_fetch
     - 00cb76f
     - 46,643
     - 3
     - +226.6
     - worst path from ``parse_fetch_io_ready`` to ``fetch_parse_sqe``, hold +61.3 at WC, setup
       +470.5 and hold +4.5 at BC
   * - cmd_parse
     - 4867dc7
     - 99,115
     - 129
     - +271.1
     -
   * - prp_walk
     - 32d67c8
     - 109,551
     - 20
     - +361.5
     - worst path from ``rd_walk_req_valid`` to ``walk_wr_req_ready``, hold +67.2 at WC, setup
       +532.2 and hold +10.5 at BC
   * - rd_mover
     - c1ba143
     - 75,893
     - 24
     - +262.1
     - worst path from ``parse_rd_release`` to ``rd_cpl_close_ready``
   * - wr_mover
     - 0b9c719
     - 109,651
     - 64
     - +227.9
     - worst path from ``walk_wr_rsp`` to the registered ``evict_ready``, hold +67.6 at WC,
       setup +529.7 and hold +7.5 at BC
   * - cpl
     - 102db99
     - 90,460
     - 86
     - +262.2
     -
   * - intr
     - b54f89d
     - 25,891
     - 12
     - +498.5
     -
   * - host_port
     - 11b65ff
     - 23,120
     - 0
     - +265.0
     - worst path from ``fetch_hport_ar`` to ``hport_walk_ar_ready``, hold +79.9 at WC, setup
       +492.6 and hold +37.0 at BC
   * - ctrl
     - 651a010
     - 9,673
     - 0
     - +771.1
     -
   * - err_merge
     - 4cc8acc
     - 20,149
     - 0
     - +146.4
     - hold +82.5 at WC, setup +430.3 and hold +38.4 at BC

At SR-IOV size every unit was timed at the RTL of its last change, with the present port budgets,
and meets setup and hold at both corners. The error merge has no size parameter, so its PF row also
stands for the SR-IOV build.

.. list-table:: Units synthesized alone at SR-IOV size (``make synth-units SYN_UNITS=<unit> SYN_BUILD=sriov``)
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - setup WC
     - hold WC
     - setup BC
     - hold BC
   * - regs
     - b54f89d
     - 55,609
     - +488.2
     - +78.4
     - +869.8
     - +27.8
   * - qctx
     - ec10ef2
     - 67,115
     - +400.2
     - +73.8
     - +553.4
     - +10.5
   * - sq_arb
     - 66aa8e7
     - 78,106
     - +179.4
     - +79.3
     - +724.4
     - +36.8
   * - sq_fetch
     - 00cb76f
     - 46,643
     - +226.6
     - +61.3
     - +470.5
     - +4.5
   * - cmd_parse
     - 4867dc7
     - 138,808
     - +148.4
     - +74.7
     - +442.4
     - +22.7
   * - host_port
     - 11b65ff
     - 49,525
     - +181.6
     - +79.2
     - +457.3
     - +36.9
   * - prp_walk
     - 32d67c8
     - 111,307
     - +354.4
     - +67.2
     - +530.5
     - +10.5
   * - rd_mover
     - ff4ab2d
     - 78,583
     - +308.5
     - +67.2
     - +508.1
     - +13.4
   * - wr_mover
     - 0b9c719
     - 113,319
     - +250.2
     - +67.6
     - +538.9
     - +7.5
   * - cpl
     - ff4ab2d
     - 138,194
     - +247.7
     - +79.1
     - +489.7
     - +17.2
   * - intr
     - ff4ab2d
     - 32,331
     - +260.3
     - +73.8
     - +698.9
     - +10.5
   * - ctrl
     - ff4ab2d
     - 15,671
     - +733.9
     - +65.1
     - +988.0
     - +36.0
   * - fn_arb
     - 00cb76f
     - 27,268
     - +185.2
     - +80.6
     - +461.1
     - +37.3

The arbiter's SR-IOV worst path runs from ``parse_arb_entry_done`` into the admin claim size
register ``admin_limit_s1``, and the host port's from ``cpl_hport_aw`` into the per-function count of
outstanding writes, from an input to a register. The function arbiter's runs from ``fn_work`` to
``fn_request``, from an input to an output.

Timing notes
~~~~~~~~~~~~

The PF build meets setup before placement with +114.8 ps at WC. At WC the driver resizing of the
timing script (``repair_design``) finds 218 slew and 33 load violations on the unplaced netlist,
resizes 120 drivers and inserts no buffer. The worst WC path lies inside the parser's held stage.

The parser picks the owner of the walker port from the wants of its two dispatch heads alone, so
the registration payload does not wait for the epoch checks and only the registration valid reads
the function state. To keep the epoch checks short, the parser reads only its build's function
epochs and keeps each dispatch slot's function one-hot when it has more than one function. The RAM
wrapper passes its staged write address and data through an AND with the group's write enable,
because flops that drive the macro data pins directly miss hold at BC.

The walker takes the parser's registration into a flop ahead of S0, so no path runs from the
parser's dispatch queues into the walker's operation pick, its match compares or its RAM addresses,
and the registration valid no longer reaches the movers' ready. It looks up the valid bits of both
movers' tags ahead of the mover pick, so only a select follows the pick, and a registration writes
its valid bit under its own tag. Its worst path at WC is the input to output path from
``rd_walk_req_valid`` to ``walk_wr_req_ready``.

The function arbiter's ``fn_underflow`` output, which only the bound checker reads, comes from a
flop, and the checker compares it with the function state of the cycle before. Its worst path at SR-IOV
size runs from ``fn_work`` to ``fn_request``, from an input to an output.

Each pool of the arbiter adds the claim of the picked function's offer ahead of the grant, which
only selects between the two counts, so no path runs from ``ctrl_all_fn_state`` through the
function pick and the grant into the tag promises. The claim size of an I/O offer takes the pool's
unpromised tag count last, after AB, the function's room and the class credit, because that count
comes from ``parse_all_io_free`` and the parser's entry handshake late in the cycle. The count is
formed both with and without an I/O entry finishing in the cycle, and the entry handshake only
selects between the two.

The admin wait hold of the function arbiter keeps the grant path free of its counts. The
per-function I/O masks (``fn_io_hold``) are registers, so the second level only ANDs them into the
candidates and the round work. The flag that sends admin SQs through the wait list
(``admin_list_force``) is the one output of the function arbiter taken from logic, an OR of the
32 count compares, and it ends in the stall and turn registers of the wait list. The sum of the
weights and the per-function limits take three register stages.

The CQ operation select of the queue contexts takes a post as its default, so the post valid
drives only the stage valid and the RAM read enable (see the microarchitecture, Queue context
store). In the queue contexts alone at SR-IOV size the worst path from ``cpl_qctx_post_valid`` ends
at a read enable of the CQ context RAM with +896.9 ps at WC (``make synth-units SYN_UNITS=qctx
SYN_BUILD=sriov``, commit ccade84).

In the host port the read and write movers reach the grant through a skid register, the other
clients' IDs are decoded on three bits, and the enable select works from a registered enable per
client. The ready outputs come from a copy of the arbiter whose grant drives only the outputs. A
plain copy is folded by mapping, so the copy keeps its pointer inverted.

The fetcher has the two size parameters but uses neither, because its queue IDs have the package
width ``QID_W`` in both builds. At SR-IOV size it gives the same netlist and figures as at PF size.
Its slot counts (``IO_SLOTS`` and ``ADMIN_SLOTS``) are set only for layout.

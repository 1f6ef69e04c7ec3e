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
every output an output delay of 30% of the period (521.7 ps), which is the budget left to the logic
outside the block until the SoC integration supplies real budgets. Outputs drive 4 fF.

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

A unit alone gets the same 30% budget on each of its ports as a whole build. A path that runs
straight from an input to an output of a unit therefore has 695.6 ps, less than most such paths
have inside the build, where one end is usually a register of the next unit. Such a path must
still meet timing, and it is fixed in the RTL rather than by a timing exception.

Layout
------

``make pnr`` takes every unit of the PF build and the function arbiter of the SR-IOV build
(``mbo_sq_arb_fn`` at 32 functions) through the flow to a routed design, then checks each result.
The runs go one after another in ``PNR_DIR`` (``build/pnr`` by default) on ``PNR_CORES`` cores
(4 by default). ``PNR_UNITS`` selects some units, and ``make pnr-<unit>`` lays out one.
``make pnr-report`` prints the table again from the folders that exist.

A unit is laid out at the size it has in its build where it is under about 40,000 cells. A larger
unit is laid out at reduced parameters, given in ``syn/units.mk``. ``make pnr`` synthesizes each
unit first and stops that unit with a message when it has more than ``PNR_MAX_CELLS`` (40,000)
cells, so a unit that has grown past the limit never starts a layout that the machine cannot hold.
The table gives the parameters that ``make pnr`` uses at this release and the unit's cells
synthesized alone. The counts of the arbiter and the host port come from the synthesis step of
their layout runs, those of the fetcher and the interrupt block from ``make synth-units`` at an
earlier commit, that of the read mover from ``make pnr-synth-rd_mover`` at its layout size (67,010
and 24 macros at PF size), and the others from ``make synth-units`` at the RTL of commit c1d7a59.

.. list-table:: Units and their layout parameters
   :header-rows: 1

   * - unit
     - module
     - parameters in layout
     - cells alone
   * - regs
     - ``mbo_regs``
     - PF size
     - 14,918 and 18 macros
   * - qctx
     - ``mbo_qctx``
     - PF size
     - 17,464 and 30 macros
   * - sq_arb
     - ``mbo_sq_arb``
     - PF size
     - 15,925
   * - sq_fetch
     - ``mbo_sq_fetch``
     - PF size
     - 39,809 and 2 macros
   * - cmd_parse
     - ``mbo_cmd_parse``
     - none, not laid out, because no I/O tag count brings it under the limit
     - 99,471 and 129 macros
   * - prp_walk
     - ``mbo_prp_walk``
     - 192 I/O tags and 16 list slots (``NUM_IO_TAGS``, ``NUM_LIST_SLOTS``), still past the limit,
       so not laid out
     - 57,400 and 6 macros at the reduced size, 106,918 and 20 macros at PF size
   * - rd_mover
     - ``mbo_rd_mover``
     - ``NUM_TAGS`` 128, ``NUM_SLOTS`` 16, the largest powers of two under the limit, because the
       FIFOs and the slot table that the slot count sets hold most of the flops
     - 39,594 and 8 macros
   * - wr_mover
     - ``mbo_wr_mover``
     - none, not laid out, because it is still over the limit at 16 contexts (see below)
     - 74,285 and 64 macros
   * - cpl
     - ``mbo_cpl``
     - none, not laid out, because no reduced size has been measured under the limit
     - 87,124 and 86 macros
   * - intr
     - ``mbo_intr``
     - PF size
     - 26,350 and 12 macros
   * - host_port
     - ``mbo_host_port``
     - PF size
     - 17,459
   * - ctrl
     - ``mbo_ctrl``
     - PF size
     - 9,672
   * - err_merge
     - ``mbo_err_merge``
     - as the top sets it (11 sources, 65-bit records, 32 entries)
     - 19,120
   * - fn_arb
     - ``mbo_sq_arb_fn``
     - SR-IOV size (32 functions)
     - 21,049

Four units are past the limit at PF size and have no layout size at this release, so ``make pnr``
stops each of them after synthesis and the report lists it without figures. These are the parser,
the PRP walker, the write mover and the completion engine. All five large units have size
parameters that default to the sizes of their build, so both builds
elaborate as before. You set them through ``mbo_unit_<unit>_pnr_params`` in ``syn/units.mk``.

.. list-table:: Size parameters of the large units
   :header-rows: 1

   * - module
     - parameter
     - default
     - what it sizes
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
beats at a close. The benches of these units also run at a reduced size in ``make test`` (the suite
names that end in ``_reduced`` or ``_layout``), with their tags and queues drawn within range. The
read mover's bench checks the H2D rate only at 48 slots, because fewer slots cannot cover the
460-cycle host latency.

The read mover is laid out at 128 tags and 16 slots. The figures below come from
``make pnr-synth-<unit>`` with ``mbo_unit_<unit>_pnr_params`` given on the command line.

.. list-table:: Cells synthesized alone at reduced sizes
   :header-rows: 1

   * - unit
     - parameters
     - cells
   * - cmd_parse
     - ``IO_TAG_COUNT`` 256
     - 89,337
   * - cmd_parse
     - ``IO_TAG_COUNT`` 32
     - 73,082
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
     - ``NUM_TAGS`` 128, ``NUM_SLOTS`` 16
     - 39,594 and 8 macros
   * - wr_mover
     - ``CONTEXTS`` 16
     - 62,202 and 32 macros
   * - cpl
     - ``IOQ_PER_FUNC`` 32, ``NUM_TAGS`` 256
     - 79,519 and 4 macros

The parser's cells fall far less than its tag count, because most of them hold and move the 64-byte
entries in the five pipeline stages, the two six-entry dispatch queues and the two offer stages.
A reduced layout of the parser therefore needs fewer or narrower entry copies, or a layout of its
submodules one by one. In the read mover the per-tag bits take about 13 cells a tag, and 32 slots
fewer save about 14,700 cells. The release FIFO of 64 commands, the AR queue and the 256-bit data
path stay at every size. Halving the write mover's contexts saves 12,000 cells, and its finish bit
per tag, the 16 drain slots, the 48 write IDs and the realigner stay. In the walker the list
slots set the size. Sixteen slots is the smallest count whose list cache still maps to the
256x256 macro that the flow loads, and fewer slots need another macro shape in the flow
configuration. The completion engine keeps 79,519 cells at a quarter of
its queues and tags, so neither count sets most of its size.

The PRP walker has a reduced size in the unit list, set through its ``NUM_IO_TAGS`` and
``NUM_LIST_SLOTS`` parameters, but at 57,400 cells it is still past the limit, so ``make pnr``
stops it after synthesis. Most of its cells are in the list slots, so the slot count sets the size.
Sixteen is the smallest slot count whose list cache still maps onto the 256 × 256 macros that the
flow loads. Eight slots would give each bank 128 lines and need the 64 × 256 shape, which the
flow's macro list does not hold, so the walker can be laid out only once that shape is added. The
192 I/O tags and the 64 admin tags of the PF build fill the 256 rows of one PRP macro and two chunk
state macros. The walker's figures come from ``make synth-units`` at PF size and from
``make pnr-synth-prp_walk`` at the reduced size (57,406 instances with the 6 macros), both at the
RTL of commit be73727.

The detailed router sets the time of a layout. Its first two passes take most of that time, and the
later passes, which work on the violations left, take minutes each (see the results). The global
routes of the units laid out so far have no overflow on any layer and use at most 37% of a layer
(M2 of the arbiter), so no unit has a congestion setting of its own and every unit runs with the
settings below. Most of the violations after the first pass are M2 end-of-line keep-out at cell
pins. The iteration limit of the detailed router is left at the flow's default, so a run never
ends early with violations left, and the report fails on any that remain.

The detailed router also needs far more memory than the earlier steps. It peaked at 7.7 GB for the
error merge on 4 threads, at 7.7 GB for the host port on 3 threads, at 7.1 GB for the arbiter on 4
threads and at 4.6 GB for the controller on 3 threads. Two routers beside a whole-build synthesis
and testbench builds left less than 1 GB of a 23 GB machine. Run at most two unit layouts at once,
with no whole-build synthesis beside them. A rerun of ``make pnr-<unit>`` goes on from the last step
that the flow finished, and the log of the run before it is kept as ``flow.previous.log``.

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

After the flow's last step a check script (``syn/pnr_check.tcl``) loads the routed design with its
extracted parasitics and reports the cell count without fill and tap cells, the cell area, the
worst setup and hold slack at each corner over every path group (the reset's recovery and removal
included), and the signal nets that have two or more pins and no wire. ``syn/pnr_report.py`` reads
these figures and the router's DRC report for every unit and prints them in one table. It fails on a
missing report or an unparsed figure, and on any unit with negative slack, a DRC violation or an
unrouted net.

Layout results
~~~~~~~~~~~~~~

Each routed unit below was laid out with ``make pnr-<unit>`` and read with ``make pnr-report
PNR_UNITS=<unit>``. Cells are counted after layout, so they include the buffers that placement,
clock tree synthesis and timing repair add. Slack is in ps.

.. list-table:: Routed units
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - area (um2)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
   * - err_merge
     - 5ffb63b
     - 18,947
     - 2,753.5
     - +78.8
     - +91.5
     - +411.5
     - +40.2
     - 0
     - 0
   * - host_port
     - c1d7a59
     - 19,842
     - 2,687.2
     - +29.7
     - +83.2
     - +357.2
     - +37.5
     - 0
     - 0
   * - sq_arb
     - c1d7a59
     - 16,709
     - 1,924.7
     - +90.2
     - +83.1
     - +678.1
     - +37.2
     - 0
     - 0
   * - ctrl
     - c1d7a59
     - 9,477
     - 1,398.6
     - +600.3
     - +77.7
     - +924.9
     - +31.9
     - 0
     - 0
   * - regs
     - 499de8e
     - 14,761
     - 2,139.3
     - +415.1
     - +80.2
     - +810.8
     - +19.9
     - 0
     - 0

The worst setup path of the host port is the combinational path from the read mover's AR request
(``rd_hport_ar``) to the fetcher's AR ready (``hport_fetch_ar_ready``), which has 695.6 ps between
the two port budgets. In the arbiter it is the input path from ``ctrl_all_fn_state`` to the
group pick index registered at S1 (``group_index_s1``).

The detailed router's passes are given below for the runs that reached it. A pass is counted with
the violations left at its end.

.. list-table:: Detailed router
   :header-rows: 1

   * - unit
     - threads
     - first pass
     - second pass
     - third pass
     - end
   * - err_merge
     - 4
     - 5,224 (2,979 M2 end-of-line keep-out), 45 minutes
     - 1,062, 40 minutes
     - not recorded
     - 0, about 2 hours in all, 7.7 GB
   * - host_port
     - 3
     - 4,667 (1,914 M2 end-of-line keep-out), 26 minutes
     - 536, 30 minutes
     - 325, 15 minutes
     - 0 after 7 passes, 88 minutes in all, 7.7 GB
   * - sq_arb
     - 4
     - 6,162 (2,574 M2 end-of-line keep-out), 46 minutes
     - 1,083, 35 minutes
     - 1,007, 19 minutes
     - 0 after 8 passes, 117 minutes in all, 7.1 GB
   * - ctrl
     - 3
     - 2,327 (861 M2 end-of-line keep-out), 9 minutes
     - 150, 11 minutes
     - 81, 3 minutes
     - 0 after 4 passes, 24 minutes in all, 4.6 GB
   * - regs
     - 3
     - 4,625, 48 minutes
     - 462, 28 minutes
     - 365, 10 minutes
     - 0 after 7 passes, 114 minutes in all, 7.4 GB

Five units are routed and meet every check. The register block's layout ran beside a second
layout, the queue contexts, whose detailed router reached 9.3 GB and was stopped in its second pass
to leave memory to the suite. After global routing the queue contexts had +92.8 ps setup slack at
WC and +10.1 ps hold slack at BC in the run before. The fetcher, the interrupt block and the
function arbiter have not been started, and the units past the limit are not laid out, so
``make pnr`` as a whole has not run and ``make pnr-report`` over every unit fails on the units that
have no check log.

Gate-level checks
-----------------

``make gl`` simulates synthesized netlists with the ASAP7 cell models of the installed platform
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the ``*RVT*.v`` files and ``empty.v``) and the
macro models in ``rtl/common/asap7``. It runs three checks, which are also make targets of their
own: a unit netlist against its RTL (``make gl-unit``), reset of the PF build from unknown state in
Icarus Verilog (``make gl-reset``) and a top-level test of the PF build in Verilator
(``make gl-test``).

The PF checks read the netlist that ``make synth`` writes,
``build/syn/pf/results/asap7/mbo_nvme_pf/base/1_2_yosys.v``. When that file is missing, ``make gl``
runs ``make synth-pf`` first, whose synthesis step took two hours on 2 cores of a loaded machine
in this release. You can name another netlist with ``GL_NETLIST``, for example one from a synthesis
run in another tree, and it is then used as it is and never synthesized. The netlist is not remade
when the RTL changes, because a touched file would otherwise start a synthesis of two hours. Each
check prints a note when a file in ``rtl/`` is newer than the netlist, and you then run
``make synth-pf`` again.

The whole PF build is simulated, not a build with fewer queues. A build with one function and 16
I/O queue pairs, the smallest on which the first-release test runs, had 509,317 cells and 325
macros in the previous release, against 544,941 cells and 385 macros for the PF build in this one,
because the tag, buffer and list storage does not shrink with the queue count.

Cell models
~~~~~~~~~~~

Icarus Verilog reads the cell models unchanged. Verilator reads a copy in ``build/gl/cells`` with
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
unit netlist has a latch cell.

Unit netlist against its RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gl-unit`` synthesizes the error merge alone (``make synth-units SYN_UNITS=err_merge``,
19,154 cells) and runs its netlist beside its RTL in Verilator for 20,000 cycles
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
and the peak memory of its largest process.

The build of the whole PF netlist (544,941 cells at commit c1d7a59) has never finished on the
project's machines. It was not started at the final RTL, because no whole-build netlist of that RTL
existed yet and because less than 10 GB was free for most of the time while the layouts and the
whole-build synthesis ran. The two builds of ``make gl-test-units`` give the scale. Their Verilator
step took 100 s at 0.84 GB with 17,548 cells in the netlist and 254 s at 1.46 GB with 44,005
cells, so it grows by about 6 s and 23 MB for every 1,000 cells. At that rate the whole netlist would need about an hour and 13 GB for the Verilator
step alone, and the C++ compile, which took about half an hour for either build, would grow far
more. These figures are extrapolated from the two builds and were not measured on the whole
netlist.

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

.. list-table:: Measured results
   :header-rows: 1

   * - figure
     - result
     - measured by
   * - synthesized PF build (RTL of commit c1d7a59)
     - 544,941 standard cells (75,998.3 um2) and 385 macros (87,638.6 um2)
     - ``make synth-pf``
   * - timing of the synthesized PF build before placement (RTL of commit c1d7a59)
     - setup +253.7 ps at WC and +907.8 ps at BC, TNS 0, hold +47.8 ps at WC and -1.9 ps at BC
       (TNS -233.0 ps, the completion engine's staged context RAM writes into the macro data pins)
     - ``make synth-pf``
   * - PF netlist for the gate-level checks (RTL of commit c1d7a59)
     - 544,941 standard cells and 385 macros
     - ``make synth-pf``, counted by ``make gl-reset``
   * - error merge netlist against its RTL (RTL of commit 74d947b, 19,154 cells)
     - all 20,000 cycles equal in Verilator and in the Icarus Verilog replay, 14,986 records out
       (984 s for both builds and runs, 0.49 GB at most), and the same again with the flop modules
       in the Verilator cell models (commit 012961b)
     - ``make gl-unit``
   * - ``first_release_rw`` seed 1 with the host port netlist (17,548 cells, RTL of commit 74d947b)
     - passes with 0 errors after 99,889 cycles, 320 commands and 32 admin commands, as in the RTL
       run. Verilator 65 s at 0.81 GB, compile at ``-O1`` 577 s at 0.64 GB with part of the objects
       from the compiler cache, run 23 s
     - ``make gl-test-units GL_UNITS=host_port``
   * - ``first_release_rw`` seed 1 with the netlists of the error merge, controller and register
       block (44,005 cells and 18 macros, RTL of commit 74d947b)
     - passes with 0 errors after 99,889 cycles, 320 commands and 32 admin commands, as in the RTL
       run, controller ready at cycle 1,890. Verilator 125 s at 1.34 GB, compile at ``-O0`` 540 s
       at 0.66 GB with part of the objects from the compiler cache, run 240 s
     - ``make gl-test-units GL_UNITS="err_merge ctrl regs"
       GL_CXX_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"``
   * - ``first_release_rw`` seed 1 with the netlists of the error merge, controller and host port
       (46,374 cells, RTL of commit 74d947b, flop modules of commit 012961b)
     - passes with 0 errors after 99,889 cycles, 320 commands and 32 admin commands, as in the RTL
       run, controller ready at cycle 1,890. Verilator 127 s at 1.47 GB, compile at ``-O1`` 673 s
       at 0.65 GB with part of the objects from the compiler cache, run 32 s
     - ``make gl-test-units``
   * - reset of the PF netlist from unknown state in Icarus Verilog
     - every control output 0 or 1 in all 201 samples, at the end of reset and on each of the 200
       cycles after it; compile 200 s at 6.31 GB, simulation 205 s at 2.31 GB
     - ``make gl-reset``

The layouts are given in the layout section. The first-release test on the whole PF netlist
(``make gl-test``) has no result, for the reasons given under the top-level test. The RTL run of
``first_release_rw`` seed 1 (``make test``, with the RTL and testbench of commit 74d947b) ends with
0 errors after 99,889 cycles, 320 commands and 32 admin commands, and its controller is ready at
cycle 1,890.

Both runs of ``make gl-test-units`` first failed with the flop primitives still in the cell models.
With the host port netlist, the first fetch of the admin queue failed the fetcher's bound check
``a_r_last_matches_length`` ("RLAST at beat 1 of a 1-entry read") at cycle 2,434, and the admin
command (CID c24f, opcode 05h) was never completed. With the netlists of the error merge, the
controller and the register block, the controller was ready at cycle 1,619 instead of 1,890, and no
fetch read followed the admin queue doorbell. Both failures came from the scheduling of the flop
primitives in Verilator, which is described under the cell models. The rows of
``make gl-test-units`` above were measured on the same netlists with the flop modules in place of
the primitives (commit 012961b). Both runs now end as the RTL run does, and so does the run with the
default units.

Each unit below was synthesized alone at the size that its build gives it and timed with the
whole build's script, so the slacks are in ps after driver resizing with the 30% port budgets.
Every row is measured by ``make synth-units SYN_UNITS=<unit>``, with ``SYN_BUILD=sriov`` for the
SR-IOV rows, on the RTL of the commit given. A unit with two rows was changed for timing, and its
first row gives the figures before the change. A TNS is given where it is negative. Every PF unit
was run again at the final RTL (commit 74d947b), one unit at a time on 2 cores, and meets setup and
hold at both corners. Of the SR-IOV rows, only those marked 74d947b were run again at that commit.

.. list-table:: Units synthesized alone (``make synth-units``)
   :header-rows: 1

   * - unit
     - build
     - RTL
     - cells
     - area (um2)
     - macros
     - WC setup (TNS)
     - WC hold
     - BC setup (TNS)
     - BC hold
   * - regs
     - PF
     - 74d947b
     - 15,179
     - 2,089.9
     - 18
     - +668.0
     - +79.2
     - +951.2
     - +22.2
   * - qctx
     - PF
     - 74d947b
     - 17,434
     - 2,296.4
     - 30
     - +335.9
     - +73.8
     - +526.7
     - +10.5
   * - sq_arb
     - PF
     - 74d947b
     - 14,077
     - 1,623.2
     - 0
     - +272.7
     - +79.3
     - +760.9
     - +36.8
   * - sq_fetch
     - PF
     - 74d947b
     - 40,839
     - 5,530.6
     - 2
     - +626.6
     - +54.8
     - +935.2
     - +1.4
   * - cmd_parse
     - PF
     - c1d7a59
     - 99,342
     - 14,126.9
     - 129
     - -105.7 (-14,834.3)
     - +54.9
     - +318.8
     - +1.4
   * - cmd_parse
     - PF
     - 74d947b
     - 96,009
     - 13,833.9
     - 129
     - +126.6
     - +77.9
     - +425.5
     - +19.3
   * - prp_walk
     - PF
     - c1d7a59
     - 103,499
     - 13,893.5
     - 20
     - -250.5 (-165,474.6)
     - +66.5
     - +562.4
     - +13.4
   * - prp_walk
     - PF
     - 74d947b
     - 106,918
     - 14,291.1
     - 20
     - +293.9
     - +67.2
     - +499.8
     - +13.4
   * - rd_mover
     - PF
     - 74d947b
     - 66,986
     - 9,015.1
     - 24
     - +460.2
     - +67.2
     - +863.7
     - +13.4
   * - wr_mover
     - PF
     - 74d947b
     - 73,902
     - 10,530.1
     - 64
     - +338.2
     - +67.6
     - +530.9
     - +7.5
   * - cpl
     - PF
     - c1d7a59
     - 87,038
     - 11,910.4
     - 86
     - +135.9
     - +47.8
     - +438.8
     - -1.9
   * - cpl
     - PF
     - 74d947b
     - 86,605
     - 11,669.8
     - 86
     - +23.4
     - +79.1
     - +386.9
     - +14.1
   * - intr
     - PF
     - 74d947b
     - 25,891
     - 3,597.9
     - 12
     - +506.4
     - +61.3
     - +880.9
     - +4.5
   * - host_port
     - PF
     - 74d947b
     - 17,548
     - 2,431.1
     - 0
     - +19.4
     - +79.4
     - +372.3
     - +37.0
   * - ctrl
     - PF
     - 74d947b
     - 9,672
     - 1,363.7
     - 0
     - +811.7
     - +78.3
     - +1,021.5
     - +36.6
   * - err_merge
     - PF
     - 74d947b
     - 19,154
     - 2,669.7
     - 0
     - +87.7
     - +80.6
     - +399.4
     - +37.3
   * - regs
     - SR-IOV
     - c1d7a59
     - 56,720
     - 7,818.9
     - 36
     - +548.2
     - +78.6
     - +899.2
     - +27.8
   * - qctx
     - SR-IOV
     - c1d7a59
     - 24,080
     - 3,229.2
     - 37
     - +331.5
     - +74.6
     - +524.8
     - +11.0
   * - sq_arb
     - SR-IOV
     - c1d7a59
     - 68,972
     - 8,679.0
     - 0
     - -59.0 (-4,939.2)
     - +78.4
     - +601.7
     - +36.1
   * - sq_arb
     - SR-IOV
     - 74d947b
     - 66,530
     - 8,359.1
     - 0
     - +59.4
     - +79.3
     - +660.5
     - +36.8
   * - cmd_parse
     - SR-IOV
     - be266cc
     - 125,204
     - 17,693.3
     - 173
     - -89.8 (-12,869.0)
     - +74.7
     - +323.8
     - +19.3
   * - cmd_parse
     - SR-IOV
     - f13b0b8
     - 126,986
     - 18,004.7
     - 173
     - +72.7
     - +74.7
     - +398.2
     - +20.8
   * - rd_mover
     - SR-IOV
     - c1d7a59
     - 69,603
     - 9,372.6
     - 24
     - +386.4
     - +67.2
     - +825.6
     - +13.4
   * - cpl
     - SR-IOV
     - c1d7a59
     - 135,426
     - 18,403.7
     - 100
     - +205.7
     - +54.8
     - +466.9
     - +1.4
   * - cpl
     - SR-IOV
     - 25500d5
     - 135,865
     - 18,379.0
     - 100
     - +200.8
     - +78.7
     - +466.4
     - +16.0
   * - intr
     - SR-IOV
     - c1d7a59
     - 31,955
     - 4,263.3
     - 29
     - +319.9
     - +73.8
     - +701.7
     - +10.5
   * - host_port
     - SR-IOV
     - 74d947b
     - 43,010
     - 5,795.3
     - 0
     - +4.0
     - +79.8
     - +364.4
     - +37.0
   * - ctrl
     - SR-IOV
     - c1d7a59
     - 15,587
     - 2,217.5
     - 4
     - +773.3
     - +76.6
     - +1,007.4
     - +35.7
   * - fn_arb
     - SR-IOV
     - c1d7a59
     - 21,049
     - 2,657.3
     - 0
     - -137.9 (-1,078.1)
     - +88.4
     - +295.9
     - +40.8
   * - fn_arb
     - SR-IOV
     - 74d947b
     - 19,305
     - 2,480.9
     - 0
     - +227.8
     - +88.4
     - +509.8
     - +40.8

The parser failed alone on paths from the function state inputs to the walker registration
payload, which run through the epoch checks of its two dispatch heads into the select of the
payload. The parser now reads only its build's function epochs, keeps each dispatch slot's
function one-hot when it has more than one function, and lets the epoch check of the head whose
turn it is flip an owner and payload that are formed ahead of the check. The completion engine
missed hold at BC by 1.9 ps, on the same path as the whole PF build, because the flops of its
staged context RAM write drove the macro data pins directly. The RAM wrapper now passes its staged
write address and data through an AND with the group's write enable.

The PRP walker alone met setup at WC by 127.2 ps at commit bd39f6b, just before its change, with
its worst path from ``wr_walk_req_valid`` through the mover pick, the tag select and the lookup of
the tag's valid bit into its S1 operation register. The pick also drove the tag of the valid bit
write of a registration. The walker now looks up the valid bits of both movers' tags ahead of the
pick, so only a select follows it, and a registration writes its valid bit under its own tag. Its
worst path at WC is now the input to output path from ``rd_walk_req_valid`` through the pick to
``walk_wr_req_ready``.

The function arbiter failed alone on the path from ``done_fn`` through the outstanding count to
``fn_underflow``, an output that only the bound checker reads. The flag now comes from a flop, and
the checker compares it with the function state of the cycle before. Its worst path is now from
the registered claim size to ``fn_room``.

The arbiter at SR-IOV size failed on paths from ``ctrl_all_fn_state`` through the function pick
and the grant into its tag promises. Each pool now adds the claim of the picked function's offer
ahead of the grant, which only selects between the two counts. The arbiter then meets setup at SR-IOV size
by 59.4 ps at WC, with its worst path from ``parse_arb_entry_done_valid`` into the outstanding
limit register (``io_limit_s1``). At PF size it meets setup by 272.7 ps at WC at the final RTL,
with 14,077 cells.

At the final RTL two PF units have the least setup margin alone at WC. The host port has
+19.4 ps from the interrupt block's AW request to ``hport_cpl_aw_ready``, and the completion engine
+23.4 ps from ``ctrl_all_fn_state`` to ``cpl_ctrl_fn_idle``. Both are paths from an input to an
output of the unit, which the 30% port budgets make tighter than they are in the build.

The host port at SR-IOV size misses by 9.1 ps on one path, from the fetcher's function through the
bus master enable lookup and the read arbitration to the walker's ready output, whose net also
selects the address of the grant. Taking the address select from a second copy of the client
arbiter cleared the read side, but ``make synth-units SYN_BUILD=sriov SYN_UNITS=host_port`` then
gave -41.2 ps (TNS -75.2 ps) at WC from the completion engine's AW function to
``hport_wr_aw_ready``, because mapping folds the copy into the request nets and buffers them in a
chain. The copy was therefore removed again. At the final RTL the host port meets setup alone at
SR-IOV size by 4.0 ps at WC (43,010 cells), with its worst path from the walker's AR request to
``hport_fetch_ar_ready``. It has the least margin of every unit run at that commit.

At PF size the parser, the walker, both movers, the completion engine and the fetcher are past the
40,000 cells of one layout run. The write mover, the fetcher and the walker were not run at SR-IOV
size.

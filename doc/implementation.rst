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
The table gives the parameters that ``make pnr`` uses at this release and the unit's cell count
from ``make synth-units``. Every unit measured so far is under the limit and runs at full size.

The detailed router needs far more memory than the earlier steps. The error merge (19,120 cells)
reached 7.7 GB on 4 threads, and the detailed routing of the arbiter (15,409 cells) was stopped
twice by the machine for lack of memory, at 4.9 GB and 4.2 GB on 3 threads, while other jobs held
the rest. Run at most two unit layouts at once on a 23 GB
machine, with no whole-build synthesis beside them. A rerun of ``make pnr-<unit>`` goes on from the
last step that the flow finished, and the log of the run before it is kept as ``flow.previous.log``.

.. list-table:: Units and their layout parameters
   :header-rows: 1

   * - unit
     - module
     - parameters in layout
     - reason
   * - regs
     - ``mbo_regs``
     - PF size
     - not yet synthesized alone
   * - qctx
     - ``mbo_qctx``
     - PF size
     - not yet synthesized alone
   * - sq_arb
     - ``mbo_sq_arb``
     - PF size
     - 14,434 cells alone
   * - sq_fetch
     - ``mbo_sq_fetch``
     - PF size
     - 39,809 cells and 2 macros alone
   * - cmd_parse
     - ``mbo_cmd_parse``
     - PF size
     - not yet synthesized alone
   * - prp_walk
     - ``mbo_prp_walk``
     - PF size
     - not yet synthesized alone
   * - rd_mover
     - ``mbo_rd_mover``
     - PF size
     - not yet synthesized alone
   * - wr_mover
     - ``mbo_wr_mover``
     - PF size
     - not yet synthesized alone
   * - cpl
     - ``mbo_cpl``
     - PF size
     - not yet synthesized alone
   * - intr
     - ``mbo_intr``
     - PF size
     - 26,350 cells and 12 macros alone
   * - host_port
     - ``mbo_host_port``
     - PF size
     - 17,459 cells alone
   * - ctrl
     - ``mbo_ctrl``
     - PF size
     - not yet synthesized alone
   * - err_merge
     - ``mbo_err_merge``
     - as the top sets it (11 sources, 65-bit records, 32 entries)
     - 19,120 cells alone
   * - fn_arb
     - ``mbo_sq_arb_fn``
     - SR-IOV size (32 functions)
     - not yet synthesized alone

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
     - the Kogge-Stone carry logic is mapped instead of chains of full-adder cells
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

Gate-level checks
-----------------

``make gl`` synthesizes a reduced PF build and runs two checks on its netlist. The netlist is
``mbo_nvme`` with one function and 16 I/O queue pairs (``GL_FUNCS``, ``GL_IOQ``), renamed to
``mbo_nvme_pf`` so that the top-level testbench takes it unchanged. The first release read and write
test needs 16 I/O queue pairs, so that is the smallest build on which it runs. The reduced build
keeps every unit and all 1,024 I/O tags, and only the state indexed by queue is smaller, so it still
has 509,317 standard cells and 325 macros. Its synthesis took 95 minutes on a loaded machine, nearly
all of it in technology mapping. The whole
PF build (about 540,000 cells) was not simulated at gate level. Its netlist comes from the release
run of ``make synth``, and a Verilator model of that size was not tried on the project's 23 GB
machines.

``make gl-test`` builds the top-level testbench in Verilator around the netlist, the ASAP7 cell
models of the installed platform (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the ``*RVT*.v``
files and ``empty.v``) and the macro models in ``rtl/common/asap7``, and runs ``first_release_rw``
(``GL_TEST``, ``GL_SEED``). The bound assertion checkers are left out, because they name RTL signals
that the netlist no longer has. The reference model still reports 128 I/O queue pairs to the host
driver, and the test uses only the first 16.

``make gl-reset`` simulates the netlist in Icarus Verilog from unknown state. It holds reset for 20
cycles with every request input low and every ready input high, and then checks on every clock for
200 cycles after the release that each control output is 0 or 1. The control outputs are every
valid and ready of the AXI4, AXI4-Lite and stream ports and ``cfg_flr_done``. Response codes and
payloads are qualified by their valid and are not checked. The write data and H2D data outputs have
no reset, so the check fails unless they are still unknown at the end of reset, which shows that the
run started from unknown state.

Results
-------

.. list-table:: Measured results
   :header-rows: 1

   * - figure
     - result
     - measured by
   * - synthesized PF build (RTL of commit c1d7a59)
     - 544,941 standard cells (75,998.3 um2) and 385 macros (87,638.6 um2)
     - ``make synth``
   * - timing of the synthesized PF build before placement (RTL of commit c1d7a59)
     - setup +253.7 ps at WC and +907.8 ps at BC, TNS 0, hold +47.8 ps at WC and -1.9 ps at BC
       (TNS -233.0 ps, the completion engine's staged context RAM writes into the macro data pins)
     - ``make synth``
   * - error merge after placement and clock tree synthesis
     - worst setup slack +85.3 ps, worst hold slack +40.6 ps (before routing)
     - ``make pnr-err_merge`` (the flow's clock tree metrics)
   * - error merge after global routing
     - worst setup slack +61.1 ps at WC, worst hold slack +41.9 ps at BC
     - ``make pnr-err_merge`` (the flow's global route report)
   * - error merge, detailed router
     - 5,224 violations after the first pass (2,979 of them M2 end-of-line keep-out, 45 minutes
       on 4 threads), 1,062 after the second (40 minutes), 0 at the end
     - ``make pnr-err_merge`` (the flow log)
   * - error merge, routed and checked (RTL of commit 5ffb63b, unchanged since)
     - 18,947 cells (2,753.5 um2), every net routed, 0 DRC violations, setup +78.8 ps and hold
       +91.5 ps at WC, setup +411.5 ps and hold +40.2 ps at BC
     - ``make pnr-err_merge`` and ``make pnr-report PNR_UNITS=err_merge``
   * - cells of the submission arbiter in its layout run
     - 15,409 (1,768.9 um2), no macros
     - ``make pnr-sq_arb`` (its synthesis step)
   * - submission arbiter after clock tree synthesis
     - worst setup slack +157.6 ps at WC, worst hold slack +38.6 ps at BC
     - ``make pnr-sq_arb`` (the flow's clock tree report)
   * - submission arbiter after global routing
     - worst setup slack +75.9 ps at WC, worst hold slack +39.3 ps at BC
     - ``make pnr-sq_arb`` (the flow's global route report)
   * - reduced build for the gate-level checks (1 function, 16 I/O queue pairs)
     - 509,317 standard cells and 325 macros, 148,415 um2 with the macros
     - ``make gl-syn``
   * - reset of the reduced netlist from unknown state in Icarus Verilog
     - every control output 0 or 1 in all 201 samples, at the end of reset and on each of the 200
       cycles after it (8 minutes to compile and simulate)
     - ``make gl-reset``

The error merge is the only unit whose layout has finished. The arbiter's figures are estimates
from before detailed routing, whose runs the machine stopped for lack of memory, and the other
units have not started. The first-release test on the netlist (``make gl-test``) has not run.
Its Verilator build of 509,317 cells was not started, because the machine had only a few GB free
beside the layouts. The slack figures before detailed routing are estimates from the
placement or the global routes.

Each unit below was synthesized alone at the size that its build gives it and timed with the
whole build's script, so the slacks are in ps after driver resizing with the 30% port budgets.
Every row is measured by ``make synth-units SYN_UNITS=<unit>``, with ``SYN_BUILD=sriov`` for the
SR-IOV rows, on the RTL of the commit given. A unit with two rows was changed for timing, and its
first row gives the figures before the change. A TNS is given where it is negative.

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
     - c1d7a59
     - 14,900
     - 2,054.1
     - 18
     - +664.1
     - +78.6
     - +954.1
     - +22.2
   * - qctx
     - PF
     - c1d7a59
     - 17,434
     - 2,296.4
     - 30
     - +335.9
     - +73.8
     - +526.7
     - +10.5
   * - sq_arb
     - PF
     - c1d7a59
     - 15,925
     - 1,820.9
     - 0
     - +111.7
     - +78.1
     - +684.7
     - +36.5
   * - sq_fetch
     - PF
     - c1d7a59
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
     - f13b0b8
     - 95,112
     - 13,774.5
     - 129
     - +113.0
     - +77.9
     - +414.6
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
   * - rd_mover
     - PF
     - c1d7a59
     - 66,986
     - 9,015.1
     - 24
     - +460.2
     - +67.2
     - +863.7
     - +13.4
   * - wr_mover
     - PF
     - c1d7a59
     - 74,221
     - 10,541.9
     - 64
     - +245.4
     - +67.6
     - +531.3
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
     - 25500d5
     - 86,714
     - 11,714.7
     - 86
     - +44.1
     - +78.5
     - +396.5
     - +14.1
   * - intr
     - PF
     - c1d7a59
     - 26,350
     - 3,680.8
     - 12
     - +450.4
     - +61.3
     - +847.1
     - +4.5
   * - host_port
     - PF
     - c1d7a59
     - 17,459
     - 2,434.5
     - 0
     - +90.8
     - +79.9
     - +407.4
     - +37.0
   * - ctrl
     - PF
     - c1d7a59
     - 9,672
     - 1,363.7
     - 0
     - +811.7
     - +78.3
     - +1,021.5
     - +36.6
   * - err_merge
     - PF
     - c1d7a59
     - 19,120
     - 2,662.0
     - 0
     - +175.6
     - +82.2
     - +441.0
     - +37.8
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
     - c1d7a59
     - 43,165
     - 5,810.9
     - 0
     - -9.1 (-9.1)
     - +79.9
     - +352.6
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

The parser failed alone on paths from the function state inputs to the walker registration
payload, which run through the epoch checks of its two dispatch heads into the select of the
payload. The parser now reads only its build's function epochs, keeps each dispatch slot's
function one-hot when it has more than one function, and lets the epoch check of the head whose
turn it is flip an owner and payload that are formed ahead of the check. The completion engine
missed hold at BC by 1.9 ps, on the same path as the whole PF build, because the flops of its
staged context RAM write drove the macro data pins directly. The RAM wrapper now passes its staged
write address and data through an AND with the group's write enable.

Four units still fail setup alone. The PRP walker's worst path runs from ``rd_walk_req_valid``
into its S1 operation register. At SR-IOV size the arbiter's runs from ``ctrl_all_fn_state``
through the function pick into its tag promises, and the function arbiter's from ``done_fn`` to
``fn_underflow``. The host port at SR-IOV size misses by 9.1 ps on one path, from the fetcher's
function through the bus master enable lookup and the read arbitration to the walker's ready
output, whose net also selects the address of the grant. At PF size the parser, the walker, both
movers, the completion engine and the fetcher are past the 40,000 cells of one layout run. The
write mover, the fetcher and the walker were not run at SR-IOV size.

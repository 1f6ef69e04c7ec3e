# Maribo-NVMe

Maribo-NVMe is the command and data path front end of an enterprise NVMe SSD controller for a
PCIe Gen5 x4 host link. It sits between the PCIe endpoint's DMA bridge and the flash back end. It
takes BAR0 doorbells, fetches commands from host submission queues, hands I/O commands to the back
end and admin commands to firmware under internal tags, moves their data through a 256-bit AXI4
host port and two tagged AXI4-Stream ports, and writes completions and MSI-X messages. It is written
in SystemVerilog for one 575 MHz clock on ASAP7.

```
                 +------------------------------------------------------------+
  BAR0 AXI4-Lite | mbo_regs ---> mbo_qctx <--- mbo_sq_arb                      |
  -------------->|  (doorbells)   (contexts)       |                            |
                 |      |            |         mbo_sq_fetch --> mbo_cmd_parse ---+--> command stream
  firmware ctrl  |  mbo_ctrl --------+                 |              |    |     +--> admin mailbox
  -------------->|                                     |        mbo_prp_walk     |
                 |                                     |          |       |      |
                 |  mbo_rd_mover <---------------------+----------+       |      +--> H2D stream
                 |  mbo_wr_mover <--------------------------------+-------+      |<-- D2H stream
                 |  mbo_cpl <------------------------------------------------------<-- completions
                 |  mbo_intr (MSI-X)                                           |
                 |  mbo_host_port  <== every host access ==>                    |==> host AXI4
                 |  error merge  ----------------------------------------------+--> error stream
                 +------------------------------------------------------------+
```

## Builds

| build | top module | file list | functions | I/O queue pairs |
|---|---|---|---|---|
| PF | `mbo_nvme_pf` | `rtl/top/mbo_nvme_pf.f` | 1 | 128 |
| SR-IOV | `mbo_nvme_sriov` | `rtl/top/mbo_nvme_sriov.f` | 32 | 8 each |

The SRAM arrays sit behind `mbo_ram_sp` and `mbo_ram_1r1w`, which map arrays over 4,096 bits to
ASAP7 fakeram and fakeregfile macros. Simulation models of those macros are listed in
`rtl/common/asap7/asap7_models.f`. You add that list for simulation and leave it out for synthesis.

## Features in this release

- Register set per function (CAP, VS, INTMS, INTMC, CC, CSTS, NSSR, AQA, ASQ, ACQ), MSI-X table and
  PBA.
- Pending-tail table that merges repeated doorbells into one fetch request, with range, value and
  overrun checks.
- Queue context store with bypassed read-modify-write pipelines.
- Round robin and weighted round robin with the urgent class and arbitration burst, with new
  settings taken at the next round, and in the SR-IOV build a firmware-weighted round robin across
  functions, which also serves each function's admin SQ, with a per-function limit on outstanding
  I/O commands.
- Submission fetch of up to eight entries a read, with 32 claims in flight, returned in ring order.
  Each claim carries its function's epoch, so entries fetched before a reset are discarded.
- Command parser with opcode and namespace tables, 1,024 I/O tags, 64 admin tags (PF) or eight per
  function (SR-IOV), the admin mailbox, the error stream and a stale mark per tag.
- PRP walker with PRP1 at any dword offset, PRP2 as a page or a list pointer at any qword offset,
  page sizes from 4 KiB to 64 KiB, a 32-command list cache of three 64-entry banks each, early chain
  reads, bank refill and generation drop of late list reads.
- Host read mover with 48 reads of 512 bytes in flight, a conflict-free reassembly buffer and a
  cut-short end for closed commands and for early completions, which stop the tag's reads at the
  claim.
- Host write mover with open chunks for up to 32 tags across interleaved D2H packets, writes on
  host 512-byte boundaries and per-command write tracking.
- Completion engine with drain before close, CQ-full parking per CQ, data-error status, and
  discard of completions of deleted CQs and disabled functions.
- Interrupt coalescer with aggregation threshold and time per function, coalescing disable per
  vector, a programmable tick, and MSI-X masking with pending bits.
- Host port arbiter with the fixed ID map and bus master gating.
- Controller state with enable, disable under traffic, shutdown acknowledged by firmware, and
  function-level reset through `cfg_flr_req` and `cfg_flr_done`.

The documents are in `doc/`: the interface specification (`interface.rst`), the microarchitecture
(`architecture.rst`), the design review (`design_review.rst`), the protocol models
(`protocol_models.rst`), the verification plan (`verification.rst`) and the implementation guide
(`implementation.rst`). Software sees the block
through `sw/mbo_nvme_regs.h`.

## Release status

This tree is not release 1.0. Every feature of the first three releases is in RTL and runs at the
top level of both builds, and `make lint elab test coverage formal mutants` passes, with one new
test listed as failing in each build. Five of the release checks below are not met.

| release check | status |
|---|---|
| every unit laid out with every net routed, no DRC violation and no negative slack at WC and BC | not met: 8 of 14 units, and 5 of the 13 pieces of the three units laid out in pieces. The completion engine's data error piece routed but misses setup by 39.7 ps at WC on its first attempt (see the known issues) |
| both whole builds synthesized and timed at the final RTL, setup met at WC and BC | not met: the PF build meets setup and hold at both corners at the final RTL (+197.8 ps setup at WC, +1.4 ps hold at BC). The SR-IOV build at the final RTL misses setup by 52.3 ps at WC before placement (see the known issues) and meets setup (+904.6 ps) and hold (+1.4 ps) at BC |
| every unit meeting timing alone | met: every unit meets setup and hold at both corners at the final RTL, at PF size and at SR-IOV size |
| the first-release test on the synthesized netlist | not met for the whole netlist (`make gl-test` was killed for lack of memory in its Verilator step). With unit netlists in the RTL top it passes with every one of the thirteen PF units at gate level, each in at least one build and the large units alone (`make gl-test-units`) |
| no listed failing test | not met: `top_list_report_held_s1` and `sriov_list_report_held_s1` fail, because a list record reaches the error port after its command's CQE while the port is held (see the known issues). `top_list_error_order_s1`, the failing test of the release before, passes |
| CI within half an hour, the aim of the requirements once every unit runs at the top level | not met: the final suite run took 113.2 minutes on 6 to 8 cores of a loaded machine, and the 2-core timed run 116.2 minutes (see the known issues) |

## Running the checks

You need Verilator 5.052, slang, Yosys with `read_slang`, and SymbiYosys with yices and bitwuzla on
the PATH. The continuous integration script `.ci/run` installs the Debian packages it needs and runs
the same command as you do:

```
make lint elab test coverage formal mutants
```

When ccache is on the PATH, every Verilator build compiles its C++ through it, with the cache in
`build/ccache` (set `CCACHE=0` to leave it out). `.ci/run` installs it from Debian.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and bad drivers |
| `make test` | unit testbenches and the top-level tests of both builds, run in parallel on every core (set `JOBS` to change that), with a closing `N passed, N failed` line; tests named in `dv/tests/known_issues.txt` run but do not fail the suite |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`, not run in CI) |
| `make synth` | synthesis and pre-layout timing of the PF build with the OpenROAD flow scripts (`SYN_BUILD=sriov` for the other build), then each unit synthesized alone and timed at both corners, with its cells, slack, TNS and worst path; `make synth-units` runs the unit part only (not run in CI) |
| `make pnr` | layout of every unit of the PF build and the SR-IOV function arbiter, one after another, and a table of cells, area, setup and hold slack at WC and BC, DRC count and unrouted nets per unit; `make pnr-<unit>` lays out one (not run in CI, see the implementation guide) |
| `make gl` | gate-level checks (not run in CI): the error merge netlist against its RTL in Verilator and Icarus Verilog (`make gl-unit`), reset of the PF build's netlist from unknown values in Icarus Verilog (`make gl-reset`), the first-release read and write test on that netlist in Verilator (`make gl-test`), and pairs of cell-model flops with skewed clocks that show whether a simulator lets a flop sample a value updated at the same edge (`make gl-race`). `make gl-test-units` runs the same test on the RTL top with the units in `GL_UNITS` replaced by their own netlists from `make synth-units`, and is not part of `make gl`. They read the netlist of the last `make synth` and run `make synth-pf` first only when it is missing, so after an RTL change you run `make synth-pf` yourself. `GL_NETLIST` names another netlist |
| `make cdg` | the coverage-directed search over the knobs test, from the coverage of the last `make test` (not run in CI, see the verification plan) |
| `make coverage` | line and branch coverage of `rtl/` from the data of the last `make test`, per unit and in total, failing below 90%, and the hits of the test plan's cover points, failing on an unhit cover point without a written reason; exclusions and reasons for unhit cover points are in `dv/coverage/exclusions.txt` |
| `make formal` | SymbiYosys proofs at reduced sizes of exactly-once fetch (unbounded, by induction) and bounded grant wait, their cover checks, and the same properties as assertions in Verilator harness simulations |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each built into a copy of the tree and run against its unit test, failing on a survivor that is neither proved nor waived |

## Measured results

Each figure names the make target that measured it and, for a test, the test's suite name. The
final suite run is `.ci/run` on a clean clone of commit 8392e76 (the final RTL) with an empty HOME,
on 6 and then 8 cores of the 8-core machine while a layout and two syntheses ran beside it. Later
commits change only documents and the gate-level harness (`dv/gl`, not run in CI). The target tests
gave the same figures in it as in the earlier runs marked CI5 (commit 622583a) and CI3 (an earlier
release, commit 13c47c1): `top_list_read_bw_s1` 100.0%, `top_perf_rand_read_s1` 4.422 million completions a
second, `top_coal_load_s1` 2.118 million, `top_list_write_bw_s1` 99.9% with 0 list stalls. Rows
without a mark give figures of earlier runs, and their tests passed again in the final suite run.

| result | figure | measured by |
|---|---|---|
| unit testbenches and top-level tests of both builds | 151 tests, 149 passed and 2 listed known issues failed as listed (`top_list_report_held_s1` and `sriov_list_report_held_s1`, final suite run); 137 of 137 passed in the 2-core timed run of commit f977abe, before the eight review tests and the six tests added since | `make test` |
| 128 KiB sequential reads on 8 queues at depth 32, 800 ns host latency, back-end service 20 to 200 cycles | host W busy 100.0% in the window (262,272 beats in 262,272 cycles) and over the 1,344,144 beats of the run, every queue at 32 outstanding commands at every sampled cycle of the window (CI3); with PRP1 at offset 1000, 100.0% (262,336 of 262,336) and 257 writes per 256-chunk command, every queue at 32; with D2H packets of up to 4 beats interleaved across tags, 100.0% (260,991 of 260,991) and all 83,968 data writes full 512-byte bursts, every queue at 32 (CI3) | `make test` (`top_list_read_bw_s1`, `top_list_read_bw_offset_s1`, `top_list_read_bw_interleave_s1`) |
| 2 MiB writes through chained PRP lists at 4 KiB pages, 800 ns host latency, back-end service 20 cycles | H2D busy 99.9% over 196,608 beats, list-entry stalls 0 in 196,480 data cycles (CI3) | `make test` (`top_list_write_bw_s1`) |
| longest extra wait of a chunk request on the list cache, 800 ns host latency, one 512-byte request every 3 cycles, in six transfers with short list groups (chain pointers to slots 63, 447 and 127, chain-only first groups, a one-entry first group before the chain) | 0 cycles in each transfer, longest answer 7 cycles over 50,178 timed requests (seed 1) | `make test` (`unit_tb_mbo_prp_walk_list`) |
| saturated weighted round robin, HPW 7, MPW 3, LPW 1, 800 ns host latency | shares 0.5714, 0.2857 and 0.1429 over 97,901 fetched entries (100,011 commands in 5,842,667 cycles, 1,050 s on the uninstrumented build, seed 1) | `make test` (`top_arb_wrr_shares_s1`) |
| the same weights with three SQs per class at AB 0, 2 and 7 | shares 0.5714, 0.2855 and 0.1431 at each AB, over 6,822, 6,808 and 6,808 fetched entries | `make test` (`top_arb_burst_s1`) |
| weights changed by `FWC_SET_ARB` under saturated weighted traffic, host reads answered in 4 cycles, HPW 7, MPW 3, LPW 1, AB 3, then HPW 1, MPW 3, LPW 7, AB 2, then equal weights at AB 1 | shares within 0.03 points of the arbitration model in each phase (0.5714, 0.2857, 0.1429, then 0.1428, 0.2855, 0.5717, then 0.3332, 0.3334, 0.3334), largest claims 8, 4 and 2 as expected, and none of the 848, 2,579 and 7,253 claims whose limits allow 2^AB entries below the model's floor, with 996 to 1,024 free I/O tags reported (CI5) | `make test` (`top_arb_set_traffic_s1`) |
| admin SQ and 16 I/O SQs kept 64 entries ahead of their fetches, host reads answered in 1 cycle, the command stream and the mailbox held in runs (ready about 12 cycles, held about 24 and 72 cycles) | 2,916 admin and 5,605 I/O commands in a 40,000-cycle window, with both parser heads holding a parsed entry in 93.8% of the cycles and 16 fetched entries of each class waiting in 92.7%; while the parser held a parsed entry of its class and the sink was ready (9,168 cycles on the command stream, 5,457 on the mailbox), each output went at most 2 cycles without a command, against the bound of 4 (seed 1) | `make test` (`top_parse_admin_fair_s1`) |
| longest wait of the admin and I/O heads of the parser for a shared step, both heads busy | 1 grant to the other head, against the bound of 1 in the specification (seed 1) | `make test` (`unit_tb_mbo_cmd_parse`) |
| function round robin in the SR-IOV build, weights 0, 1, 3 and 7 | grant shares 0.0667, 0.1333, 0.2667 and 0.5333 over 19,348 grants, command shares 0.0668, 0.1335, 0.2668 and 0.5329 over 21,688 commands | `make test` (`sriov_fn_shares_s1`) |
| function round robin with full claims, weights 0, 1, 3 and 7, SQ reads delayed to 800 cycles | 711 of 711 claims of 8 entries, grant and command shares 0.0675, 0.1350, 0.2672 and 0.5302 over 711 grants | `make test` (`sriov_fn_shares_burst_s1`) |
| 4 KiB random reads over 128 queues at depth 64, one doorbell per command, 800 ns host latency, back end sending each command as one D2H packet in arrival order | 4.422 million completions a second (769 in 100,000 cycles after 131,499 cycles of warm-up), every queue at 64 outstanding commands at every sampled cycle of the window, and the drain of the reads left after the window finished with every check, 413 s in all (CI3, uninstrumented build) | `make test` (`top_perf_rand_read_s1`) |
| the same load on 64 queues at depth 64 with interrupt coalescing | 2.118 million completions and 0.441 million MSI-X messages a second, every SQ at 64 commands through the window (CI3, uninstrumented build) | `make test` (`top_coal_load_s1`) |
| MSI-X messages counted against the interrupt model, one vector masked and then at its aggregation threshold and time | six CQEs each under a table entry mask and under INTMS give no message and a set PBA bit, then exactly the model's one message inside its unmask window and a clear PBA bit; at THR 3 each round of four CQEs gives exactly one message, after the write response of the fourth, and at TIME 3 one and three CQEs give exactly one message inside the model's time window (CI5) | `make test` (`top_msix_merge_mask_s1`, `top_msix_merge_threshold_s1`) |
| H2D stream busy with 460-cycle host latency, beat-interleaved reads, 512 B chunks, the rate phase reseeded | 99.17% of cycles, 80,340 beats in 81,016 cycles (seed 1, CI5) | `make test` (`unit_tb_mbo_rd_mover`) |
| D2H stream busy at the write mover, 4 KiB commands on up to 64 tags, packets up to 128 beats, 460-cycle write responses | 96.48% of cycles (seed 1) | `make test` (`unit_tb_mbo_wr_mover`) |
| host W busy at the write mover, 16 KiB commands on 32 tags, packets up to 4 beats, 460-cycle write responses | 99.81% of cycles, and 5,891 of 6,224 writes full, as many as the bench's model predicts (seed 1) | `make test` (`unit_tb_mbo_wr_mover`) |
| round-robin grant bound over ready I/O SQs in the arbiter alone | 127 grants (PF), 7 (SR-IOV, per function); with only the lower half and the last I/O SQ busy, which puts ready SQs in both groups of 64, at most 64 (PF) and 4 (SR-IOV), and no SQ passed over twice by the same rival (CI3) | `make test` (`unit_sq_arb`) |
| wait of a busy admin SQ in the arbiter alone, SR-IOV, function weights 0 to 3, every SQ busy | at most 78 grants to other functions, against the bound of 107 to 110 | `make test` (`unit_sq_arb`) |
| line and branch coverage of `rtl/` (the instrumented unit and top-level tests that passed, both builds, merged from 141 data files, the two failing known issues giving none) | lines 99.2% (4,920 of 4,959), branches 98.4% (2,137 of 2,172), every unit at least 95.7% of lines and 93.0% of branches (control); 292 of 298 cover points hit, and each of the 6 unhit has a written reason (final suite run) | `make coverage` |
| formal proofs: exactly-once fetch (4 slots, 2 IDs, 2 queues, 2 functions, unbounded by induction), grant wait (PF-like, SR-IOV-like and two-group arbiters, depth 24), covers and harness simulations | 23 passed, 0 failed in 125 s on 8 jobs after the harness builds (final suite run), and in 225 s on 2 jobs in the 2-core timed run; in CI3, one job at a time, `fetch_once` 15 s, `arb_wait_pf` 48 s, `arb_wait_sriov` 76 s, `arb_wait_ring` 49 s; `fetch_reach` reaches the claim that reuses slot 0 at step 12 and its first entry at the parser at step 26 (CI3) | `make formal` |
| planted one-line faults in the unit benches (30, shared by unit size, 15 in control logic) | 28 killed, 2 waived, 0 proved, 0 survived, 0 errors in 33.1 minutes on 8 jobs of a loaded machine after the bench builds (final suite run) and in 35.9 minutes on 2 jobs (2-core timed run); `m17` is killed again by the read mover bench's check of stops that land while a command drains | `make mutants` |
| protocol models: queue protocol, SQ pipeline with one and two queues, and the negative check without S5 | 4 passed, longest check 145 s (not rerun for this release) | `make model` |
| timing of units synthesized alone (after driver resizing, 30% port budgets, WC and BC) at the final RTL (tag `rtl-final`) | every PF unit meets setup and hold at both corners alone. The ten units whose RTL is that of commit 74d947b were run at that commit, and the walker, the write mover and the completion engine again at the final RTL. The least setup margin at WC is the host port (+19.4 ps, from `intr_hport_aw` to `hport_cpl_aw_ready`, a path from an input to an output of the unit), then the error merge (+87.7 ps). The completion engine went from +23.4 to +219.0 ps with the pick register inside its pick piece, the walker has +313.2 ps and the write mover +340.0 ps. The least hold margin at BC is the fetcher (+1.4 ps). At SR-IOV size every unit meets setup and hold at both corners alone. The least setup margins at WC there are the host port (+4.0 ps, 43,010 cells) and the parser (+5.3 ps, 127,835 cells, from `ctrl_all_fn_state` to `parse_walk_reg`), both at commit 74d947b, and the walker (+349.9 ps), write mover (+374.2 ps) and completion engine (+205.3 ps) at the final RTL. The least hold margin at BC is again the fetcher (+1.4 ps). Each unit's figures are in the results of the implementation guide. The unit runs do not cover paths between units, whose two halves get 70% of the period each, so only the whole-build synthesis times those paths, before placement | `make synth-units`, `make synth-units SYN_BUILD=sriov SYN_UNITS=<unit>` |
| cells of units synthesized alone at PF size (commit 74d947b, and the final RTL where given) | registers 15,179 (18 macros), queue contexts 17,434 (30), arbiter 14,077, fetcher 40,839 (2), parser 96,009 (129), PRP walker 106,918 (20), 107,074 at the final RTL, read mover 66,986 (24), write mover 73,902 (64), 75,376 at the final RTL, completion engine 86,605 (86), 86,611 at the final RTL, interrupts 25,891 (12), host port 17,548, control 9,672, error merge 19,154; the fetcher, parser, walker, both movers and the completion engine are past the 40,000 cells of one layout run | `make synth-units` |
| cells of the large units synthesized alone at reduced sizes | parser 89,337 at 256 I/O tags and 73,082 at 32; PRP walker 57,406 (6 macros) at 192 I/O tags and 16 list slots; read mover 56,190 (24) at 256 tags, 41,468 (8) at 256 tags and 16 slots, and 39,594 (8) at 128 tags and 16 slots, its layout size; write mover 62,202 (32) at 16 contexts; completion engine 79,519 (4) at 32 queues and 256 tags | `make pnr-synth-<unit>` |
| unit layouts at the size of the unit in its build | error merge (RTL of commit 5ffb63b): 18,947 cells (2,753.5 µm²), setup +78.8 ps and hold +91.5 ps at WC, setup +411.5 ps and hold +40.2 ps at BC; host port: 19,842 cells (2,687.2 µm²), +29.7 and +83.2 ps at WC, +357.2 and +37.5 ps at BC; arbiter (`mbo_sq_arb`): 16,709 cells (1,924.7 µm²), +90.2 and +83.1 ps at WC, +678.1 and +37.2 ps at BC; controller: 9,477 cells (1,398.6 µm²), +600.3 and +77.7 ps at WC, +924.9 and +31.9 ps at BC (the last three at the RTL of commit c1d7a59); register block (RTL of commit 499de8e, unchanged since): 14,761 cells (2,139.3 µm²) and 18 macros, +415.1 and +80.2 ps at WC, +810.8 and +19.9 ps at BC (setup, then hold); queue contexts (RTL of commit 499de8e, unchanged since): 18,577 cells (2,484.4 µm²) and 30 macros, +134.6 and +79.7 ps at WC, +464.4 and +11.2 ps at BC; interrupt block (RTL of commit 74d947b): 24,741 cells (3,659.4 µm²) and 12 macros, +116.0 and +80.5 ps at WC, +661.4 and +6.8 ps at BC; SR-IOV function arbiter (`fn_arb`, RTL of commit 74d947b): 20,407 cells (2,647.5 µm²), +26.9 and +90.9 ps at WC, +431.9 and +41.1 ps at BC; completion engine pieces `cpl_close` (2,374 cells, +436.1 and +103.6 ps at WC, +631.6 and +46.7 ps at BC) and `cpl_head` (4,544 cells, +377.3 and +102.1 ps at WC, +555.4 and +50.4 ps at BC), write mover pieces `wr_mover_resp` (7,288 cells, +332.9 and +82.0 ps at WC, +540.1 and +37.2 ps at BC) and `wr_mover_drain` (8,834 cells, +69.0 and +106.1 ps at WC, +614.8 and +46.3 ps at BC), and at the final RTL (tag `rtl-final`) the completion engine piece `cpl_pick` (4,918 cells, +46.0 and +82.4 ps at WC, +408.1 and +37.5 ps at BC); all with every net routed and 0 DRC violations. The other units and pieces are not laid out (see the known issues) | `make pnr-<unit>`, `make pnr-report PNR_UNITS=<unit>` |
| PF netlist at the final RTL (tag `rtl-final`, 550,016 cells and 385 macros) from unknown values in Icarus Verilog, with the nonblocking flop copy of the cell models | every valid, ready and `cfg_flr_done` output known in all 201 samples from the end of reset, and the unreset data outputs still unknown at the end of reset; compile 181 s at 6.37 GB, simulation 216 s at 2.33 GB. At commit 74d947b with the primitives, the same result | `make gl-reset` |
| error merge netlist against its RTL (RTL of commit 74d947b, 19,154 cells) | all 20,000 cycles equal in Verilator and in the Icarus Verilog replay, 14,986 records out | `make gl-unit` |
| `first_release_rw` seed 1 with unit netlists in the RTL top | passes with 0 errors after 99,889 cycles, 320 commands and 32 admin commands and the controller ready at cycle 1,890, as in the RTL run, in every build. At the RTL of commit 74d947b: with the host port netlist (17,548 cells), with the error merge, controller and register block netlists (44,005 cells and 18 macros), with the error merge, controller and host port netlists (46,374 cells), with the queue context, arbiter and interrupt netlists (57,402 cells and 42 macros), with the fetcher netlist (40,839 cells and 2 macros) and with the read mover netlist (66,986 cells and 24 macros). At the final RTL (tag `rtl-final`): with the parser netlist (96,009 cells and 129 macros), the completion engine netlist (86,611 cells and 86 macros), the PRP walker netlist (107,074 cells and 20 macros) and the write mover netlist (75,376 cells and 64 macros), each alone | `make gl-test-units GL_UNITS="<units>"` |
| synthesized PF build at the final RTL (tag `rtl-final`, commit 4a79945) | 550,016 standard cells (76,429.8 µm²) and 385 macros (87,638.6 µm²); at commit 74d947b 548,243 cells | `make synth-pf` |
| timing before placement, PF build at the final RTL (tag `rtl-final`) | setup +197.8 ps at WC (TNS 0), worst path from the controller's function state into the CQ operation register of the queue contexts, and +913.1 ps at BC; hold +54.8 ps at WC and +1.4 ps at BC. At commit 74d947b the same path had +173.1 ps. The earlier run at commit c1d7a59 had +253.7 ps at WC and missed hold at BC by 1.9 ps on the completion engine's staged context RAM writes, which the RAM wrapper now gates | `make synth-pf` |
| synthesized SR-IOV build at the final RTL (tag `rtl-final`) | 787,834 standard cells (107,763.6 µm²) and 490 macros (100,031.5 µm²); worst setup slack before placement −52.3 ps at WC (TNS −64.2 ps), from the controller's function state into the CQ operation register of the queue contexts, and +904.6 ps at BC; hold +54.8 ps at WC and +1.4 ps at BC. At commit 74d947b the same path had −49.1 ps (789,305 cells), and at commit 3ae10be −169.8 ps | `make synth SYN_BUILD=sriov` (`make synth-sriov`) |

| requirement target | status |
|---|---|
| 128 KiB sequential reads on 8 queues at depth 32, D2H busy at least 90% | met (host W channel busy 100.0% in the window, every queue at 32 at every sampled cycle) |
| 4 KiB random reads over 128 queues at depth 64, 3.5 M completions a second | met (4.422 M, every queue at 64 at every sampled cycle) |
| 2 MiB chained-list writes, H2D busy at least 88%, list stalls under 1% | met (99.9%, 0%) |
| weighted round robin 8:4:2 within 5% over 100,000 commands | met (0.5714, 0.2857 and 0.1429 over 97,900 fetched entries of 100,011 commands, CI3) |

The design tolerates about 0.5 µs of spread in host read latency beyond 800 ns, because 48 reads of
512 bytes cover 1.33 µs at full rate. The 90% D2H target assumes a mean back-end service time per
128 KiB read below about 245 µs, because list commands hold their list slot while the back end
serves them.

## Known issues

| issue | reason |
|---|---|
| MSI-X merging of an unmasked vector is checked only from the ports | Where a mask or the threshold fixes the number of messages, `msix_merge_mask` and `msix_merge_threshold` compare it with the interrupt model one for one. Six CQEs that make a vector due under its table entry mask or under INTMS give exactly one message after the unmask, and THR + 1 CQEs give exactly one message after the write response of the last, while fewer give one message inside the time window. Both tests run in the PF build only. The design merges a CQE that makes an unmasked vector due while its message is on the way to the AW port into that message. The specification leaves that merge free, so the top-level checks pass one message per CQE as well. The test plan places that merge rule in the interrupt block's own testbench (`tb_mbo_intr`), with AW held back. |
| More than 32 interleaved D2H tags | The write mover keeps open chunks for 32 tags. A new tag that finds every context open flushes the least recently written one as a partial write and waits until that context closes, so interleaving across more tags gives partial writes and slows the D2H input. With packets shorter than a chunk across more than 32 tags every write can carry as little as one packet, and the 48 write IDs, each held until its write response, limit the input to 48 packets per host write round trip, about 0.1 beats a cycle for one-beat packets at 800 ns against about one within 32 tags. With the random-read load and a back end that interleaves about 1,000 tags in packets of 1 to 128 beats, the rate was 3.760 million completions a second on one build of this release, against 4.215 million with 8 contexts and a spare in the previous release. The target test now sends each command whole, as its plan states. |
| Parser output rate | The command stream and the mailbox each take one entry every two cycles, so the parser's peak rate is one command every two cycles. This is far above the random-read target, but back-to-back tag allocation is now exercised only while the dispatch queue fills (at least four pairs per phase in `unit_tb_mbo_cmd_parse`). |
| Checks that could be tighter | Nothing checks the parser's stale answer on tag frees directly, because the parser's bench ignores that output and the arbiter's bench models it. The scoreboard checks in every test that a command handed over after a disable is exactly the one offered before it (same SQ, entry and CID) on the command stream and the mailbox. Its mark for a disable is the BAR write response of the CC.EN clear, so it is loose by any backpressure on that response, and for a function-level reset it is the first CC read after the pulse that returns the reset value, which assumes that the disable has reached the parser by then. |
| Release after a chain pointer in the first group | When a list command's first group holds the chain pointer (a chain-only first group included), the walker releases the command only once the next group is resident too, about one host latency later than a first group without it. Short groups after a chain pointer with a qword offset are exercised only in `unit_tb_mbo_prp_walk_list`, because the top-level list tests use aligned chain pointers. |
| Two planted faults are waived | The CQ operation default (m06) and the list slot pick default (m09) change only registered state that never reaches a valid output. The reasons are in `dv/mutants/mutants.tsv`. No eqy proof was written for them. |
| Planted faults leave out the top | `rtl/top` and `rtl/common/asap7` have no share of the 30 faults. A fault in the top would need a top testbench build of 10 to 20 minutes, and the asap7 folder holds macro simulation models. |
| `make mutants` on a small machine | The planted-fault benches compile one model file per compile, so a fault recompiles only the files it changes and the compiler cache serves the rest from the suite's build (six register-block faults went from 475 to 83 CPU-seconds, measured on 2 cores of a loaded machine). The write mover's two faults change nearly every file and rebuild in full. The runner starts the faults with the longest recorded runs first (`dv/mutants/durations.txt`, rewritten in the build folder by every run) and takes the suite's own pass of each named test as its base check when the command and the SHA-256 of the binary match those of that pass. A build that runs past 2,400 s counts as an error, never as a kill; `m16` had passed the earlier limit of 1,200 s on a loaded machine. On 2 cores the 30 faults took 36 minutes (28 killed, 2 waived, 0 survived) (see the suite and CI time). |
| Setup timing of the SR-IOV build | The SR-IOV build at the final RTL misses setup by 52.3 ps at WC before placement (TNS −64.2 ps, `make synth-sriov`), where the PF build has +197.8 ps on the same path. At commit 74d947b it missed by 49.1 ps. The path runs from the controller's function state (`ctrl_all_fn_state`, 32 functions) through the queue contexts' CQ operation select into `op_s1`, and its last gate, an AOI21x1 with a fanout of 28, takes 874 ps because the driver resizing before placement did not buffer it. Placement's timing repair would likely buffer that net, but no run shows it, so the miss is listed with this figure. At commit 3ae10be it missed by 169.8 ps. Every unit alone at SR-IOV size meets setup and hold at both corners at the final RTL (`make synth-units SYN_BUILD=sriov`). The least setup margins at WC are the host port (+4.0 ps) and the parser (+5.3 ps, down from +72.7 ps at commit f13b0b8). The parser's path runs from `ctrl_all_fn_state` through the 32-function epoch compare of the head whose turn it is into `reg_flip`, the payload select that is buffered out to every bit of `parse_walk_reg`, and a register stage on that payload would take it off the output at the cost of one cycle. The host port had −9.1 ps in an earlier run, and two attempts to take the address select off its walker ready net were reverted. |
| PF build timing at the final commit | The whole PF build at the final RTL meets setup and hold at both corners before placement (`make synth-pf`, see the results). Its hold margin at BC is 1.4 ps before clock tree synthesis, so the layout of the whole build must keep the hold repair of the unit layouts, which routed with +19.9 to +40.2 ps at BC. |
| Layout | Eight units of fourteen are laid out and meet every check, each at the size it has in its build: the error merge, the host port, the arbiter (`mbo_sq_arb` at PF size), the controller, the register block, the queue contexts, the interrupt block and the SR-IOV function arbiter (`fn_arb`), see the results. The fetcher (40,839 cells alone) is just past the limit of one run, and the read mover at its layout size (39,594 cells at 128 tags and 16 slots) fits one run but has not been laid out. The parser, the write mover and the completion engine are to be laid out in 3, 5 and 5 pieces (see reduced sizes and pieces below), and five pieces are laid out and meet every check (`cpl_close`, `cpl_head`, `wr_mover_resp`, `wr_mover_drain` and `cpl_pick`). The pick piece missed setup by 9.9 ps at WC in its first layout, on a path from `ctrl_all_fn_state` straight through the piece to its `pick_post_cq` output, which the 30% port budgets leave 695.6 ps. At the final RTL the flops behind that output sit inside the piece, and its second layout meets every check, with +46.0 ps at WC on another input-to-output path (`list_pick_dropping` to `pick_all_fn_list_active`). The data error piece `cpl_derr` (16,714 cells after layout) routed with 0 DRC violations but misses setup by 39.7 ps at WC (hold +105.7 ps, BC +322.4 and +49.0 ps) in its first layout, on the path from the query tag `cq_derr_query_tag` through the select of one of 1,088 flag rows to its `derr_cq_query_transfer` output, another path straight through the piece. After synthesis alone it had +194.6 ps, so the query answer needs a register inside the piece, as the pick got. The parser's queue piece (20,525 cells) was stopped in its detailed router after 2.2 hours, at 7.3 GB, to leave memory for the final suite run, and has no result. The walker has no layout plan after two attempts, and its best figure is given there. `make pnr` as a whole has not run, so the figures come from `make pnr-<unit>` runs and `make pnr-report`, with each unit's commit in the results. The interrupt block took 3 hours of flow steps and peaked at 10.6 GB in the detailed router, the queue contexts 3.4 hours and 9.8 GB, and the other units of 9,000 to 20,000 cells 1.5 to 3 hours and 4.6 to 9.3 GB, so at most two layouts can run at once on a 23 GB machine with nothing large beside them. Pieces of 2,000 to 5,000 cells take 12 to 25 minutes. At SR-IOV size the arbiter has 66,530 cells, past the limit, so the unit list lays out its PF size, and the SR-IOV function arbiter (`fn_arb`) alone. |
| Gate-level checks | `make gl-reset` passes on the whole PF netlist at the final RTL (550,016 cells), `make gl-unit` shows on the error merge that Verilator and Icarus Verilog run the ASAP7 cell models as the RTL runs, and `make gl-test-units` passes the first-release test with each of the thirteen PF units at gate level in at least one build (see the row on them). `make gl-test`, the first-release test on the whole PF netlist in Verilator, has no result. Verilator 5.052 decides which modules to inline with a cost that grows with the square of the instance count of one cell (84,120 AO21x1 cells in the PF netlist), so `make gl-test` now spreads the cells over copies of their modules of at most 1,000 instances each, and the Verilator copy of the cell models leaves out the logic that only the timing checks read. With both, the Verilator step passed the inline decision and was killed by the out-of-memory handler at 10.96 GB, beside a layout of 10 GB. The earlier attempt, without the spread, was killed at 5.44 GB after 33 minutes in the inline decision. The whole-netlist build needs well over 11 GB for itself, and the time and peak of its C++ compile and test are not known. The spread has run on a 20,000-cell sample and by hand on the host port netlist, whose first-release run matched the RTL run. The top-level testbench probes the parser's intake inside the DUT, and the netlist builds tie that probe off, because a flattened netlist has no unit hierarchy. |
| Coverage-directed search | `make cdg` ran 50 candidates over 6 generations (56.5 minutes on 2 jobs of a loaded machine) from the suite's coverage at 97ca167, whose RTL matches this release, and gained no branch over the 1,980 of 2,015 PF branches of that baseline. The best fitness came from the closeness term alone (0.969), so no winning knob set is committed. The two committed cases, `read_error_offset` and `list_read_error_h2d`, are failures the search found (see below). The search has run in the PF build only. The two committed cases also run in the SR-IOV build (`sriov_knobs_<case>_s1`). |
| Reach of the formal proofs | The grant-wait proofs are bounded at 24 cycles. The PF group ring is proved at two groups of two SQs (`arb_wait_ring`), and the SR-IOV function ring at two functions of two SQs. The exactly-once fetch proof is unbounded, and no cover shows every slot reused twice, because that cover needs about 55 cycles and was still at step 42 after 14 minutes. |
| Fetcher hand-over to the parser | The fetcher drains admin and I/O entries separately, each class in its own claim order, and offers an entry only while the parser has room for its class, so a held command stream or mailbox does not hold entries of the other class (`tb_mbo_sq_fetch` holds 60 I/O entries and delivers 10 admin entries, and the reverse). Both classes still share one port of the single-port entry buffer, and host read beats always win that port, so with an admin SQ and 16 I/O SQs kept full, host reads answered in 1 cycle and sinks that are mostly ready, the fetcher gives about one entry every four cycles and the longest gaps on the command stream and the mailbox are 83 and 103 cycles. Each output can take one command every two cycles, so `top_parse_admin_fair_s1` holds both sinks in runs to keep both parser heads busy. Slots are freed in ring order, so while one class is held the other can use only the slots up to the oldest held one, and once the ring has come round to it, claims of both classes wait for it. The arbiter has no slot limit per class, so a held class whose SQs stay rung takes every free slot in turn, and the other class then stops as well. |
| Suite and CI time | The final suite run (`.ci/run` on a clean clone of commit 8392e76, the final RTL, with an empty HOME, on 6 and then 8 cores beside a layout, the SR-IOV whole-build synthesis and unit syntheses) passed (exit 0) in 113.2 minutes. It passed lint, elaboration, the 151 tests (149 passed, the two listed known issues failed as listed), `make coverage`, `make formal` (23 passed in 125 s) and `make mutants` (28 killed, 2 waived, 0 survived, 0 errors in 33.1 minutes on 8 jobs). On the loaded machine `m16` took 1,982 s, of which most was its bench build on one core, against 490 s in the run before on a free machine. The CI run of the release before failed after 34 minutes in `make mutants`, because the disk filled: every planted fault kept its copy of the tree and its bench build, about 300 MB each, beside 50 GB of layout and suite copies on the machine. The fault runner now deletes each fault's copy and build when the fault has ended and keeps only its logs (`--keep-copies` keeps them), so the final suite run's fault folder held only logs, and `.ci/run` prints the free space before the checks and before the faults. A timed run of `.ci/run` on a clean clone of commit f977abe with an empty HOME, pinned to cores 0 and 1 (`taskset -c 0,1`, so that `nproc` gave 2) while other work ran at lower priority on the machine, passed (exit 0) in 116.2 minutes, nearly four times the aim of half an hour, so the miss is listed with this figure. Lint and elaboration took 3 minutes, the three top-level testbench builds 19 more, the unit bench builds 21 more, the 137 tests 32 minutes and coverage and formal 5 minutes, and the 30 planted faults 36 minutes (28 killed, 2 waived, 0 survived). The first attempt had not reached the tests after 68 minutes. This second attempt compiled the top-level testbenches at `-O1` in 16 file groups (the PF build with coverage went from 26.6 to 13.9 CPU-minutes, and its tests ran faster than at `-O2` in two huge groups), compiled the planted-fault benches one file per compile so that the cache serves every file a fault leaves unchanged, compiled the short unit benches at `-O0`, and took the suite's own pass of a test as the fault runner's base check. The eight review tests added after f977abe take about 3 more minutes on 2 cores. The faults that run to their cycle watchdog (`m16` 681 s, `m11` 371 s, `m24` 332 s on one core) and the unit bench builds are the next levers. |
| `rtl/top/mbo_nvme.sv` size | The top (988 lines) holds only the unit instances and their connections. The controller's `queue_index` function is written in both `mbo_ctrl_engine` and `mbo_ctrl_fwc`, because it depends on a module parameter. |
| Reduced sizes and pieces of the large units | The parser, PRP walker, read mover, write mover and completion engine take size parameters for layout, and their benches run once more at a reduced size in `make test`. Only the read mover gets under 40,000 cells (39,594 at 128 tags and 16 read slots). As a second attempt the parser, the write mover and the completion engine are split into pieces, each laid out alone and each under 40,000 cells at PF size (`make pnr-synth-<unit>_<piece>`, see the implementation guide). The logic outside the pieces (27,375 cells in the parser at 32 tags, 3,214 in the write mover, 26,965 in the completion engine) is counted with one piece for the limit but is not placed in any piece run, and no timing across the piece boundaries is checked. The write mover's request piece meets setup alone with +107.9 ps at WC after synthesis (`make pnr-time-wr_mover_req`), on an input-to-output path from a context's walk request through its arbitration to the context piece, and the CQ pick with +155.8 ps (`make pnr-time-cpl_pick`), since the flops behind both cuts moved into the pieces. The pick then met in layout with +46.0 ps, and the request piece has not been laid out. Paths from an input to an output lost 35 to 235 ps in layout (the first pick layout 35 ps, the second 110 ps, the data error piece 234 ps), so the other pieces whose worst paths run from an input to an output (the list, the data error flags, the tag block) need the same treatment before their layouts can be expected to meet. The walker's list block alone has 44,317 cells at 16 slots and no submodule large enough to take out, so after two attempts the walker has no layout plan, and its best figure is 57,406 cells at 192 I/O tags and 16 list slots (`make pnr-synth-prp_walk`). Fewer slots need the 64x256 macro shape in the flow configuration and a bench at 8 slots. The slot fields of the package structs keep their full width at every size. |
| Outputs kept for checkers | The function arbiter's `fn_underflow` output is read only by its bound checker, so a unit synthesis times it as a real output. It now comes from a flop. The host port's new grant checker (`mbo_host_port_grant_sva`) and the MSI-X merge tests were not run against a planted fault. |
| Model scans and Verilator | Verilator 5.052 compiled an increment inside a declaration's initializer in the arbitration model's doorbell scan so that a later loop ran only once in a test, and the model's free-tag floor then never saw a freed tag. Both scans of that model now step their index in a statement of their own. Every other increment that stood inside an expression in `dv/` was rewritten the same way: the scoreboard's error and vendor log scans, the host driver's PRP list writes, and one counter each in the walker list and queue context unit benches. The PF and SR-IOV tests that run through them gave the same logs before and after the rewrite. |
| Status after two list errors | A list command whose list read error is reported first and whose bad entry is found later now completes with PRP Offset Invalid (0x0013), as the status precedence of the specification gives. The walker's list report (`mbo_prp_list`) sends a second data error of the list kind for the bad entry, without a second record, and holds the slot's free until it has gone. `top_list_error_order_s1` passes with it in both builds. The specification's precedence sentence does not say whether a bad entry behind an earlier failed entry counts, and the reference model accepts either 0x0004 or 0x0013 there (`status_allowed` of the model). |
| List report and an early close | The walker's first report of a list error waits until its error output is free. It was dropped when the command's stop or close came first, so a CQE could report success for a command whose list failed (found by `top_list_report_held_s1` and the walker's list bench). The report now stays requested after a stop or a close, the slot is not freed while it is due, and the close is taken only after the free, so the CQE follows the data error. Three effects remain and are listed. `top_list_report_held_s1` and `sriov_list_report_held_s1` still fail: with the error port held and the error stream full, every CQE status is right, but the `ERR_LIST_READ` record of one list write reaches the port after the release and after its command's CQE, so the scoreboard finds no live command for its tag. The specification sets no order between a tagged record and the CQE of its command, and once the tag is reused firmware cannot tell which command such a record names. While a report waits on a held error stream, the walker holds the close, and the completion engine closes tags in order, so every later CQE waits too. A disable still drops the first report of a released command of the disabling function, because that tag ends without a CQE, although the specification says that a record with `tag_valid` is never dropped. |
| Checks of this release's RTL changes | The CQ pick's register move was checked against the RTL before it by a Yosys equivalence induction at PF and SR-IOV size, and the write request block's new arbitration by a SymbiYosys k-induction over every output and all state at 32 and 16 contexts. Both passed in build folders, and their scripts are not in the tree. The three write request assertions that moved into their own checker (`mbo_wr_req_sva`) have not been run against a planted fault. The request piece's worst path still runs from an input through its arbitration to an output, and equivalent RTL moved it by 30 to 60 ps between synthesis runs, so its +107.9 ps after synthesis may not hold in layout, as the pick's +155.8 ps became +46.0 ps. In `top_list_report_held_s1` only list writes reach the window, because a list read's data, and so its completion, waits for the list record. The new offer-cycle tracker of the testbench is checked only by the suite's logs matching those before it, and the host memory model keeps an AW tracker of its own, which clears when the AW is accepted. The repeated-code tool reads `.sv` files but not `.svh`, so its pair counts leave out the testbench classes. `make gl-test-units` warns that a netlist is stale when any RTL file is newer, not only the unit's own, and it does not spread the cells over module copies as `make gl-test` does. |
| Reference model gaps | The model predicts the error of a chain pointer that is not qword aligned and the list error that the walker finds first in time. The specification gives no time from the return of a list read to the walker's check of it, so the scoreboard accepts the code of any list error whose read began within 16 cycles after the first read that revealed an error had ended. A bad entry counts as found at the first intact read of its line. When both deciding errors are read errors and the walker also read a bad entry, either 0x0004 or 0x0013 is accepted, because the specification does not settle which. The count, `tuser`, `tkeep` and `tlast` of the beats after a list error are checked for I/O and admin data, but not their bytes, because the specification does not define them. The model's MSI-X time window ends at the due cycle plus one tick, 16 cycles and the vector count, and its unmask window opens 10 cycles before the register write returns, so an early message after an unmask is caught only by the message count. |
| Read mover stops during a drain | The specification lets a stopped command send the beats already read, then one beat with tuser and TLAST. The read mover bench now checks that no data beat after a stop carries bytes whose host read had not returned at the stop, and that a command stopped with data unread ends with tuser. When every read of a command has returned before its stop but its beats have not all left, a design that ignored the stop would send the whole command with a plain TLAST and no check at the ports would fail it, because the specification sets no limit on the beats that may still leave after a stop (the design sends up to about four). The walker cut check counts beats of issued reads as already read, and the stop check only returned data, so the specification should say which it means. |
| Disable before CSTS.RDY clears | The scoreboard checks host accesses only after CSTS.RDY clears. Nothing checks that no command, CQE or MSI-X write starts between the CC.EN write and the start of the disable, because the specification gives no latency for it; `top_review_disable_inflight_s1` counts such starts (0) without judging them. |
| Gate-level runs with unit netlists | `make gl-test-units` builds the top-level testbench with chosen PF units replaced by their own netlists from `make synth-units`, so the whole netlist is not needed. It has run `first_release_rw` seed 1 with every one of the thirteen PF units at gate level in at least one build (the error merge, controller, host port and register block, then the queue contexts, arbiter and interrupt block in one build, and the fetcher, read mover, parser, completion engine, PRP walker and write mover each alone), and every run ended exactly as the RTL run. The nine units of the first builds ran at the RTL of commit 74d947b, and only the walker, the write mover and the completion engine changed after it, all three of which ran again at the final RTL. No build holds every unit at gate level at once. The large units' builds took 20 to 66 minutes each on the shared machine, at up to 2.8 GB. A replaced unit loses its own bound checkers and the cover points bound inside it, so it is checked at gate level only through its neighbours' checkers and the reference model. Verilator ran the flop primitives of the ASAP7 cell models apart from the RTL flops and updated their outputs at once, so flops sampled values already updated at the same edge and the first runs failed. The Verilator copy of the cell models now uses flop modules with nonblocking updates. The latch primitive is left as it is, because no unit netlist holds a latch. In Icarus Verilog a flop primitive whose clock passes more cells than the clock of the flop feeding it can also sample the new value (`make gl-race` shows it with four buffers), so the Icarus copy of the cell models (`make gl-reset`, the replay of `make gl-unit`) wraps each flop primitive in a module that passes its output on with a nonblocking update. The unit netlists examined (error merge, walker, write mover) have every flop clock on the clock port, so the earlier Icarus runs were not exposed. `make gl-reset` passed with the new copy on the final PF netlist, and `make gl-race` relies on the event order of Icarus Verilog 13.0 for its check that one skewed pair races. The flop modules react to edges of the asynchronous set and reset, so a reset already low at time 0 acts at the first clock edge, which the 20-cycle reset of the testbench covers. The runs of the queue contexts, arbiter, interrupt block and fetcher used the cell copy before its timing-check logic was left out, and only the host port and the read mover have run with the shorter copy. |
| Unhit cover points | 6 of the 298 cover points were not hit by the suite (final suite run), each with its reason in `dv/coverage/exclusions.txt`. Three (a failed function going straight to off, and its two crosses) cannot occur, because the disable passes through disabling. `top_cover_chain_errors_s1` now passes, so the two points of its own (`c_bad_chain` and `c_read_error_chain`) are hit and their exclusions are removed. Three need a change of state in a window of one to a few cycles that no test times (a CQE event as its function starts to stop, another function's grant in the one cycle a function sits at its limit, a claim as its SQ's context changes). The list lookup that answers closed as its command closes is now hit once, by `top_review_disable_inflight_s1`, and its exclusion is removed. The eight tests that run on the uninstrumented build (the three depth-32 read tests, `perf_rand_read`, `coal_load`, `arb_wrr_shares`, `arb_rr_bound` and `disable_list_leak`) are not in the coverage figure; leaving them out of an earlier run's data, in which only four of the eight wrote data, gave the same figures. |

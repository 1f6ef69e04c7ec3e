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
- Submission fetch of up to eight entries a read, with 36 claims in flight (32 I/O and 4 admin), returned in ring order.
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

The documents in `doc/` are the Maribo-NVMe interface specification, the Maribo-NVMe
microarchitecture, Design review, Protocol models, Verification plan and Implementation
(the implementation guide). Software sees the block through `sw/mbo_nvme_regs.h`.


## Release status

This tree is not release 1.0. Every feature of the first three releases is in RTL and runs at the
top level of both builds, and `dv/tests/known_issues.txt` lists no failing test. The release checks
below are not all met.

| release check | status |
|---|---|
| every unit laid out with every net routed, no DRC violation and no negative slack at WC and BC | not met. The units and pieces in the first layout table under Measured results meet every check at the present RTL, among them both arbiters, the fetcher, the host port and the read mover. The write mover's context piece misses after four attempts, one of them at the present RTL, the request piece missed after two attempts at the RTL before commit 3032028 and has not been laid out since, and the parser's tag piece, the write mover's realigner piece, the walker's list piece and the completion engine's list piece have no layout that meets every check (see Known issues, Layout) |
| both whole builds synthesized and timed at the final RTL, setup met at WC and BC | met before placement at the present RTL (commit 0b9c719). The PF build has +338.9 ps setup at WC (TNS 0) and +855.9 ps at BC, with hold +61.3 ps at WC and +4.5 ps at BC, and the SR-IOV build +225.9 ps at WC (TNS 0) and +817.9 ps at BC, with hold +58.3 ps at WC and +2.3 ps at BC. No whole build has been placed |
| every unit meeting timing alone | met at both sizes: every unit meets setup and hold at both corners alone at PF size and at SR-IOV size with the present port budgets, each timed at the RTL of its last change (implementation guide, Results). At the present RTL the least setup margin at WC is that of the error merge (+146.4 ps) at PF size and of the parser at SR-IOV size (+148.4 ps) |
| the first-release test on the synthesized netlist | met for the PF build: `make gl-test` runs `first_release_rw` seed 1 on the whole PF netlist of the present RTL (commit 0b9c719) with 0 errors and the same cycle and command counts as the RTL run of the suite, and `make gl-reset` passes on that netlist. The SR-IOV netlist has not been run. The unit-netlist builds of `make gl-test-units` are of commit b54f89d and have not been rerun |
| no listed failing test | met: `dv/tests/known_issues.txt` lists no test, and in the CI run on commit 0b9c719 (2 cores, the present RTL and tests) all 235 suite entries passed |
| CI within half an hour, the aim of the requirements once every unit runs at the top level | not met. On 2 cores `.ci/run` took 107 minutes with its planted faults, beside layouts and syntheses on the other cores (see the suite wall time under Measured results) |

## Running the checks

You need Verilator 5.052, slang, Yosys with `read_slang`, and SymbiYosys with yices and bitwuzla on
the PATH. The continuous integration script `.ci/run` installs the Debian packages it needs, ccache
among them, and runs the same command as you do:

```
make lint elab test coverage formal mutants
```

When ccache is on the PATH, every Verilator build compiles its C++ through it, with the cache in
`build/ccache` (set `CCACHE=0` to leave it out).

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and bad drivers |
| `make test` | unit testbenches and the top-level tests of both builds, run in parallel on every core (set `JOBS` to change that), with a closing `N passed, N failed` line. Tests named in `dv/tests/known_issues.txt` run but do not fail the suite |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`, not run in CI) |
| `make synth` | synthesis and pre-layout timing of the PF build with the OpenROAD flow scripts (`SYN_BUILD=sriov` for the other build), then each unit synthesized alone and timed at both corners, with its cells, slack, TNS and worst path. `make synth-units` runs the unit part only (not run in CI) |
| `make pnr` | layout of every unit of the PF build and the SR-IOV function arbiter, one after another, and a table of cells, area, setup and hold slack at WC and BC, DRC count and unrouted nets per unit. `make pnr-<unit>` lays out one (not run in CI, see the implementation guide, Layout) |
| `make gl` | gate-level checks (not run in CI): the error merge netlist against its RTL in Verilator and Icarus Verilog (`make gl-unit`), reset of the PF netlist from unknown values in Icarus Verilog (`make gl-reset`), the first-release read and write test on that netlist in Verilator (`make gl-test`), and skewed pairs of cell-model flops that show whether a simulator lets a flop sample a value updated at the same edge (`make gl-race`). They read the netlist of the last `make synth` and run `make synth-pf` only when it is missing, so after an RTL change you run `make synth-pf` yourself. `GL_NETLIST` names another netlist |
| `make gl-test-units` | the first-release test on the RTL top with the units in `GL_UNITS` replaced by their netlists from `make synth-units` (not part of `make gl`, not run in CI) |
| `make cdg` | the coverage-directed search over the knobs test, from the coverage of the last `make test` (not run in CI, see the verification plan, Coverage-directed search) |
| `make coverage` | line and branch coverage of `rtl/` from the instrumented tests that passed in both builds, and the cover points of the test plan, failing below 90% of lines or branches or on an unhit cover point without a written reason |
| `make formal` | SymbiYosys proofs at reduced sizes of exactly-once fetch (unbounded, by induction) and bounded grant wait, their cover checks, and the same properties as assertions in Verilator harness simulations |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each built into a copy of the tree and run against its unit test, failing on a survivor that is neither proved nor waived |
| `make probes` | the one-line faults of `dv/mutants/probes.tsv`, each aimed at one assertion, run like the planted faults and failing when an outcome differs from the table (not part of `make mutants`, not run in CI, see the verification plan, Checker probes) |

## Measured results

Each figure names the make target that measured it and, for a test, its suite name. The suite
figures come from `.ci/run` on a clean clone of commit 0b9c719, whose RTL and tests are those of
the present tree, with an empty HOME, on 2 cores (`taskset -c 6,7`) of a machine whose other cores
ran layouts and syntheses. The bandwidth, random-read, coalesced-load, weighted-share, admin-wait,
D2H-rate, eviction-stress, coverage, formal and planted-fault rows were read from that run. The
other test rows were not compared with its logs. Both whole-build syntheses ran on the present
RTL. A row that gives an earlier commit was not rerun on the present RTL.

| result | figure | measured by |
|---|---|---|
| unit testbenches and top-level tests of both builds | 235 entries, 235 passed, and `dv/tests/known_issues.txt` lists no test | `make test` |
| suite wall time | 107 minutes on 2 cores for the whole of `.ci/run`, with the builds from an empty compiler cache, 119 minutes of test time in all (the longest test `top_arb_wrr_shares_s1` at 1,457 s), coverage, formal and 15.8 minutes of planted faults, while layouts and syntheses ran on the other 6 cores | `.ci/run` |
| 128 KiB sequential reads on 8 queues at depth 32, 800 ns host latency, back-end service 20 to 200 cycles | host W busy 100.0% in the window (262,288 beats in 262,288 cycles) and over the 1,344,144 beats of the run, every queue at 32 outstanding commands at every sampled cycle | `make test` (`top_list_read_bw_s1`) |
| the same with PRP1 at offset 1000 | host W busy 100.0% (262,336 of 262,336), 257 writes per 256-chunk command, every queue at 32 outstanding commands at every sampled cycle | `make test` (`top_list_read_bw_offset_s1`) |
| the same with D2H packets of up to 4 beats interleaved across tags | host W busy 100.0% (260,752 of 260,752), all 83,968 data writes full 512-byte bursts, every queue at 32 outstanding commands at every sampled cycle | `make test` (`top_list_read_bw_interleave_s1`) |
| 2 MiB writes through chained PRP lists at 4 KiB pages, 800 ns host latency, back-end service 20 cycles | H2D busy 99.9% over 196,608 beats, 0 list-entry stalls in 196,480 data cycles | `make test` (`top_list_write_bw_s1`) |
| 4 KiB random reads over 128 queues at depth 64, one doorbell per command, 800 ns host latency, each command one D2H packet in arrival order | 4.422 million completions a second (769 in 100,000 cycles after 131,505 cycles of warm-up), every queue at 64 outstanding commands at every sampled cycle, every check passed on the drain after the window, 310 s on the uninstrumented build on one core of the 2-core run | `make test` (`top_perf_rand_read_s1`) |
| the same load on 64 queues at depth 64 with interrupt coalescing | 1.591 million completions and 0.402 million MSI-X messages a second, every SQ at 64 commands through the window (uninstrumented build), 40,644 data writes for 4,407 commands, 28,123 of them full bursts | `make test` (`top_coal_load_s1`) |
| D2H input with one-beat packets for 96 commands of 1 KiB, each packet for a random tag with data left, host writes answered after 455 to 465 cycles | 0.105 beats a cycle over the 10,000 cycles in which at least 95 tags have data left, in both builds (1,054 beats PF, 1,051 SR-IOV), against the floor of 0.095. The write mover bench with the same load and walker answers within 10 cycles gives 0.1005 beats a cycle with 678 evictions and 719 writes and no cycle with all 48 write IDs busy (seed 1), and 0.0977 to 0.1039 at seeds 2 to 8 | `make test` (`top_d2h_many_tags_rate_s1`, `sriov_d2h_many_tags_rate_s1`, `unit_tb_mbo_wr_mover_hold_evict_rate`) |
| write path in the 60,000-cycle window of `coal_load` | the D2H input took a beat in 77.7% of the cycles and host W was busy 78.0%, with 615 evictions, 20.8 cycles of eviction wait per eviction and 2.94 walker requests in each wait, 26.0 of the 48 write IDs busy on average and never all of them | `make test` (`top_coal_load_s1`, probe lines) |
| D2H reads of 4 bytes to 14 KiB, half of them at a dword PRP1 offset, in nine rounds across 33 to 64 open tags, with packets of 1 to 6 beats, AWREADY and WREADY low in up to half of the cycles, write responses after 10 to 700 cycles, and CC.EN cleared in the seventh round while a D2H beat is held | every byte of every read in host memory equal to the model's D2H data and every byte beside the data unchanged (2,052,168 bytes PF, 1,958,968 SR-IOV). The D2H input took 0.523 beats a cycle over the stress rounds, with 2,377 evictions and 417 reads that had a block written in more than one burst (PF), and 0.507 with 2,310 evictions and 405 such reads (SR-IOV). At the RTL before the arbiter's wait hold and the walker's registration flop, seeds 2 to 4 gave 0.359 to 0.474 (PF) and 0.363 to 0.478 (SR-IOV) | `make test` (`top_d2h_evict_stress_s1`, `sriov_d2h_evict_stress_s1`, test and probe lines) |
| longest extra wait of a chunk request on the list cache, 800 ns host latency, one 512-byte request every 3 cycles, six transfers with short list groups (chain pointers to slots 63, 447 and 127, chain-only first groups, a one-entry first group before the chain) | 0 cycles in each transfer, longest answer 7 cycles over 50,178 timed requests (seed 1) | `make test` (`unit_tb_mbo_prp_walk_list`) |
| saturated weighted round robin, HPW 7, MPW 3, LPW 1, 800 ns host latency | shares 0.5714, 0.2857 and 0.1429 over 100,900 commands fetched while every class was saturated (103,011 commands in 6,017,356 cycles, uninstrumented build, seed 1). The test fails below 100,000 fetched commands in that window | `make test` (`top_arb_wrr_shares_s1`) |
| the same weights with three SQs per class at AB 0, 2 and 7 | shares 0.5714, 0.2855 and 0.1431 at each AB, over 6,822, 6,808 and 6,808 fetched entries | `make test` (`top_arb_burst_s1`) |
| weights changed by `FWC_SET_ARB` under saturated traffic, host reads answered in 4 cycles: HPW 7, MPW 3, LPW 1, AB 3, then HPW 1, MPW 3, LPW 7, AB 2, then equal weights at AB 1 | shares within 0.03 points of the arbitration model in each phase (0.5713, 0.2857, 0.1430, then 0.1428, 0.2856, 0.5716, then 0.3334, 0.3334, 0.3332), largest claims 8, 4 and 2, none of the 848, 2,578 and 7,253 claims whose limits allow 2^AB entries below the model's floor, 1,000 to 1,024 free I/O tags reported | `make test` (`top_arb_set_traffic_s1`) |
| admin SQ and 16 I/O SQs kept 64 entries ahead of their fetches, host reads answered in 1 cycle, the command stream and the mailbox held in runs (ready about 12 cycles, held about 24 and 72 cycles) | 2,916 admin and 5,605 I/O commands in a 40,000-cycle window, with both parser heads holding a parsed entry in 93.8% of the cycles and 16 fetched entries of each class waiting in 92.7%. While the parser held a parsed entry of its class and the sink was ready (9,168 cycles on the command stream, 5,457 on the mailbox), each output went at most 2 cycles without a command, against the bound of 4 (seed 1) | `make test` (`top_parse_admin_fair_s1`) |
| longest wait of the admin and I/O heads of the parser for a shared step, both heads busy | 1 grant to the other head, the bound that the parser bench checks (seed 1) | `make test` (`unit_tb_mbo_cmd_parse`) |
| round-robin grant bound over ready I/O SQs in the arbiter alone | 127 grants (PF), 7 (SR-IOV, per function). With the lower half and the last I/O SQ busy, which puts ready SQs in both groups of 64, at most 64 (PF) and 4 (SR-IOV), and no SQ passed over twice by the same rival | `make test` (`unit_sq_arb`) |
| wait of a busy admin SQ in the arbiter alone, SR-IOV, function weights 0 to 3, every SQ busy | at most 85 to 94 grants to other functions in all, of which 30 are admin grants, against the bench's bound of S − (weight_f + 1) + 31, 107 to 110 (seeds 1 to 5, runs on the present RTL outside the CI run) | `make test` (`unit_sq_arb`) |
| wait of an admin SQ rung alone in the arbiter, SR-IOV, eight functions of weight 0 (bound 62), seven with full admin SQs, reads answered after 455 to 465 cycles | at most 18 to 31 grants to other functions and 405 to 862 cycles for the SQ rung alone, and at most 31 grants for every admin SQ of the case (seeds 1 to 5, outside the CI run) | `make test` (`unit_sq_arb`) |
| the same with admin reads answered after 455 to 465 cycles and I/O reads after 1 to 11 | at most 30 to 31 grants to other functions and 297 to 575 cycles for the SQ rung alone, and at most 31 grants for every admin SQ of the case (seeds 1 to 5, outside the CI run) | `make test` (`unit_sq_arb`) |
| the same input at the top level, with the fetcher's admin reads first on the shared ID | at most 35 grants and 1,284 cycles (seed 1) and 30 grants and 1,210 cycles (seed 3), 0 of 16 waits over the bound of 62, in runs on the present RTL outside the CI run | `make test` (`sriov_sriov_admin_wait_s1`, `_s3`) |
| the same on all 32 functions, 31 of them with Get Features kept rung, reads of ID 55 answered after 455 to 465 cycles and every other access after 5 to 40, so the admin reads keep the 4 admin slots taken | at most 32 grants and 3,860 cycles (seed 1) and 34 grants and 4,106 cycles (seed 3), 0 of 16 waits over the bound of 62. At the RTL before the wait hold every wait passed the bound, with 82 to 199 grants. Run alone through the suite runner on one core, about 50 s a seed | `make test` (`sriov_sriov_admin_wait_flood_s1`, `_s3`) |
| I/O of eight functions of weight 0 while firmware takes no admin command for 20,000 cycles, with Get Features waiting on every admin SQ and the host answers of the flood case | 4,957 I/O completions in the hold (seed 1) and 4,974 (seed 2), every function at least 52 in every 2,000-cycle step against floors of 29 to 31, half its share of the step. All 152 admin commands waiting at the release completed 4,319 and 4,136 cycles after it. Run alone through the suite runner on one core, about 19 s a seed | `make test` (`sriov_sriov_admin_held_io_s1`, `_s2`) |
| function round robin in the SR-IOV build, weights 0, 1, 3 and 7 | grant shares 0.0667, 0.1333, 0.2667 and 0.5333 over 19,364 grants, command shares 0.0668, 0.1337, 0.2666 and 0.5329 over 21,688 commands, in a run on the present RTL outside the CI run | `make test` (`sriov_fn_shares_s1`) |
| the same with full claims, SQ reads delayed to 800 cycles | 711 of 711 claims of 8 entries, grant and command shares 0.0675, 0.1350, 0.2672 and 0.5302 | `make test` (`sriov_fn_shares_burst_s1`) |
| MSI-X messages counted against the interrupt model, one vector masked | six CQEs under a table entry mask and under INTMS give no message and a set PBA bit, then exactly one message inside the unmask window and a clear PBA bit | `make test` (`top_msix_merge_mask_s1`) |
| MSI-X messages counted against the interrupt model at the aggregation threshold and time | at THR 3 each round of four CQEs gives exactly one message, after the write response of the fourth, and at TIME 3 one and three CQEs give exactly one message inside the time window | `make test` (`top_msix_merge_threshold_s1`) |
| H2D stream busy at the read mover, 460-cycle host latency, beat-interleaved reads, 512-byte chunks | 99.17% of cycles, 80,340 beats in 81,016 cycles (seed 1) | `make test` (`unit_tb_mbo_rd_mover`) |
| D2H stream busy at the write mover, 4 KiB commands on up to 64 tags, packets up to 128 beats, 460-cycle write responses | 91.89% of cycles, 192,000 beats in 208,941 cycles, with 937 evictions (seed 1, present RTL) | `make test` (`unit_tb_mbo_wr_mover`) |
| host W busy at the write mover, 16 KiB commands on 32 tags, packets up to 4 beats, 460-cycle write responses | 99.93% of cycles, 5,895 of 6,234 writes full, as many as the bench's model predicts (seed 1, present RTL) | `make test` (`unit_tb_mbo_wr_mover`) |
| writes at the write mover, commands of 256 to 1,024 bytes with at most 32 tags part sent, packets up to 4 beats, write responses after 455 to 465 cycles | 610 writes, 84 of them full, exactly the writes of the bench's model, and no eviction, with 5,475 cycles in which 32 tags were part sent and a sent tag was not yet written (seed 1, present RTL) | `make test` (`unit_tb_mbo_wr_mover`) |
| the same with every drain offered 2,000 cycles after its tag's last beat | 293 writes, 28 of them full, exactly the writes of the bench's model, and no eviction, with 2,724 cycles in which 32 tags were part sent and a drain was waiting (seed 1, present RTL) | `make test` (`unit_tb_mbo_wr_mover`) |
| line and branch coverage of `rtl/`, instrumented tests that passed in both builds (227 data files) | lines 99.4% (5,541 of 5,575), branches 98.9% (2,409 of 2,435), every unit at least 97.1% of lines and 95.4% of branches (completion engine). 292 of 298 cover points hit, each of the 6 unhit with a written reason | `make coverage` |
| formal proofs: exactly-once fetch (2 I/O and 2 admin slots on 2 IDs, and 8 I/O and 2 admin slots on 4 IDs, 2 reads an ID, 2 queues, 2 functions, unbounded by induction), grant wait (PF-like, SR-IOV-like and two-group arbiters, depth 24), covers and harness simulations | 27 passed, 0 failed, 298 s on 2 jobs after the harness builds, in the 2-core CI run. The time of each job is in the verification plan | `make formal` |
| planted one-line faults in the unit benches (30, shared by unit size, 15 in control logic) | 28 killed, 2 waived, 0 proved, 0 survived, 0 errors, 15.8 minutes on 2 cores in the CI run | `make mutants` |
| one-line faults aimed at single assertions (25) | of the first 24, at commit f0582f8, 20 fail the assertion they aim at in the first failing cycle and 4 are caught by another check first, 0 survive, 0 errors, 30.7 minutes on one job after the bench builds. p23 and p25 at commit 4312277 fail their assertion alone in its cycle, and p06 and p07, whose lines were brought to the present host port text, fire their assertion at the present RTL (p07 alone, p06 with three other host port assertions in the same cycle). The other rows were not run at the present RTL | `make probes COVERAGE=0 JOBS=1`, `PROBE_ONLY="p23 p25"`, `PROBE_ONLY="p06 p07"` |
| protocol models: queue protocol, SQ pipeline with one and two queues, and the negative check without S5 | 4 passed, longest check 145 s with Rumur 2025.02.02. The models read no RTL | `make model` |
| timing of units synthesized alone at PF and SR-IOV size (after driver resizing, WC and BC, the present port budgets) | every unit meets setup and hold at both corners alone at both sizes. The least setup margin at WC is that of the error merge at PF size (+146.4 ps) and of the parser at SR-IOV size (+148.4 ps), and the least hold margin at BC that of the fetcher (+4.5 ps). The figures of each unit, with the commit of its run, are in the implementation guide, Results | `make synth-pf-units`, `make synth-sriov-units` |
| cells of units synthesized alone at PF size | the fetcher, the parser, the walker, both movers and the completion engine are past the 40,000 cells of one layout run, and the fetcher has 32,893 cells and 2 macros at its layout size of 16 I/O and 4 admin slots (`make pnr-synth-sq_fetch`). The count of each unit is in the implementation guide, Results | `make synth-units` |
| cells of the large units synthesized alone at reduced sizes | parser 92,072 at 256 I/O tags and 75,641 at 32 (commit 4867dc7). PRP walker 57,406 (6 macros) at 192 I/O tags and 16 list slots, and its list block 37,355 (3) at 13 slots, the size of its layout piece. Read mover 56,190 (24) at 256 tags, 41,468 (8) at 256 tags and 16 slots, and 39,594 (8) at 128 tags and 16 slots, its layout size (commit 74d947b). Write mover 62,202 (32) at 16 contexts, at earlier RTL whose commit is not recorded. Completion engine 79,519 (4) at 32 queues and 256 tags | `make pnr-synth-<unit>` |
| unit layouts at the size of the unit in its build, every net routed, 0 DRC violations, setup and hold slack at WC and BC | the units and pieces of the first table below meet every check at the present RTL and port budgets, and the second table gives the write mover's context piece at the present RTL and its request piece at the RTL before commit 3032028, which miss a check. The units and pieces with no layout at the present RTL are listed under Known issues, Layout | `make pnr-<unit>`, `make pnr-report PNR_UNITS=<unit>` |
| synthesized PF build at commit 0b9c719, the present RTL | 628,554 standard cells (86,905.7 µm²) and 386 macros (89,194.7 µm²), 34 minutes of synthesis on 3 cores at 4.7 GB beside layouts | `make synth-pf` |
| timing before placement, PF build | setup +338.9 ps at WC (TNS 0) and +855.9 ps at BC, hold +61.3 ps at WC and +4.5 ps at BC. The worst WC path runs inside the fetcher, from the read pointer of the admin class list to the count of the I/O class list, and the worst BC path from `d2h_tid` to the write mover's registered `evict_ready` | `make synth-pf` |
| synthesized SR-IOV build at commit 0b9c719, the present RTL | 907,698 standard cells (123,965.9 µm²) and 491 macros (101,587.6 µm²), 67 minutes of synthesis on 3 cores at 6.7 GB beside layouts. Setup +225.9 ps at WC (TNS 0) on a path inside the parser's held stage (`slot_stale` to `stale_s1`) and +817.9 ps at BC, hold +58.3 ps at WC and +2.3 ps at BC | `make synth-sriov` |
| PF netlist of commit 0b9c719, the present RTL (628,554 cells, 386 macros), from unknown values in Icarus Verilog, nonblocking flop copy of the cell models | every control output known in all 201 samples from the end of reset. Compile 188 s at 8.21 GB, simulation 172 s at 3.30 GB | `make gl-reset` |
| `first_release_rw` seed 1 on the whole PF netlist of commit 0b9c719, the present RTL (628,554 cells, 386 macros) in Verilator | 0 errors after 106,188 cycles, 320 commands and 32 admin commands, as in the RTL run of `top_first_release_rw_s1` in the CI run. Verilator 690 s at 13.39 GB, C++ compile on 3 jobs 507 s at 1.29 GB, run 49 s | `make gl-test` |
| error merge netlist against its RTL (commit 4cc8acc, 20,149 cells) | all 20,000 cycles equal in Verilator and in the Icarus Verilog replay, 14,986 records out | `make gl-unit` |
| `first_release_rw` seed 1 with unit netlists in the RTL top, commit b54f89d, netlists of `make synth-units` at commit 328317b | 0 errors after 103,809 cycles, 320 commands and 32 admin commands, controller ready at cycle 1,890, as in the RTL run, in each of five builds: queue contexts, arbiter, interrupts, register block, host port, controller and error merge (138,749 cells, 60 macros), fetcher and read mover (110,447 cells, 26 macros), completion engine and write mover (165,653 cells, 150 macros), parser (99,809 cells, 129 macros), PRP walker (107,030 cells, 20 macros). The step times and peaks are in the implementation guide. Not rerun since | `make gl-test-units GL_UNITS=...` |

Layouts at the present port budgets (`make pnr-<unit>`, read by `make pnr-report`), with cells after layout and slack in ps, all at the present RTL. Every run below routed every net with 0 DRC violations and meets setup and hold at both corners:

| unit or piece | cells | area µm² | macros | setup WC | hold WC | setup BC | hold BC | DRC | unrouted |
|---|---|---|---|---|---|---|---|---|---|
| controller (`ctrl`) | 10,532 | 1,476.9 | 0 | +606.2 | +31.2 | +928.0 | +24.6 | 0 | 0 |
| register block (`regs`) | 15,937 | 2,225.0 | 18 | +413.6 | +83.2 | +829.4 | +21.6 | 0 | 0 |
| queue contexts (`qctx`) | 41,760 | 5,478.4 | 30 | +33.1 | +84.2 | +395.7 | +9.7 | 0 | 0 |
| host port (`host_port`) | 28,788 | 3,727.0 | 0 | +108.7 | +40.9 | +426.4 | +37.4 | 0 | 0 |
| `cpl_head` | 4,780 | 647.1 | 0 | +366.7 | +19.6 | +553.7 | +44.8 | 0 | 0 |
| `cpl_close` | 2,390 | 343.7 | 0 | +437.7 | +19.9 | +617.8 | +46.8 | 0 | 0 |
| `cpl_pick` | 4,922 | 655.1 | 0 | +27.1 | +27.3 | +399.1 | +37.5 | 0 | 0 |
| `cpl_derr` | 17,143 | 2,337.6 | 0 | +430.2 | +31.6 | +825.4 | +42.8 | 0 | 0 |
| `cmd_parse_held` | 8,828 | 981.5 | 13 | +20.9 | +31.6 | +454.3 | +26.5 | 0 | 0 |
| `prp_walk_queue` | 6,748 | 969.0 | 0 | +381.0 | +30.6 | +553.6 | +46.0 | 0 | 0 |
| error merge (`err_merge`) | 23,438 | 3,146.6 | 0 | +35.1 | +47.9 | +394.8 | +39.3 | 0 | 0 |
| SR-IOV function arbiter (`fn_arb`) | 28,936 | 3,817.6 | 0 | +33.0 | +52.9 | +390.7 | +37.6 | 0 | 0 |
| arbiter (`sq_arb`) | 14,581 | 1,693.2 | 0 | +101.2 | +38.0 | +697.2 | +37.0 | 0 | 0 |
| interrupts (`intr`) | 25,978 | 3,750.0 | 12 | +242.6 | +82.1 | +711.8 | +5.8 | 0 | 0 |
| fetcher (`sq_fetch`) at 16 I/O and 4 admin slots | 39,002 | 5,164.8 | 2 | +22.0 | +82.1 | +319.8 | +17.0 | 0 | 0 |
| `wr_mover_drain` | 19,852 | 2,893.0 | 0 | +30.9 | +38.8 | +615.4 | +39.2 | 0 | 0 |
| `cmd_parse_queue` | 23,493 | 3,046.2 | 0 | +56.8 | +63.0 | +438.9 | +37.3 | 0 | 0 |
| `wr_mover_resp` | 9,320 | 1,179.4 | 0 | +210.0 | +29.2 | +497.7 | +37.2 | 0 | 0 |
| read mover (`rd_mover`) at 64 tags and 16 slots | 44,949 | 6,014.7 | 8 | +37.5 | +50.4 | +397.0 | +8.3 | 0 | 0 |

The read mover's run was made on the read mover RTL of the present tree at its present layout size (commit 6d9979c of `syn/units.mk`), and its run folder was not kept. The write mover's context piece was taken through the flow at the present RTL and misses a check, and the request piece was last taken through it at the RTL before commit 3032028 (`make pnr-wr_mover_ctx`, `make pnr-wr_mover_req`, figures from the flow's reports, because neither reached the check script):

| piece | RTL | placed instances | last step | setup WC after the repair at global routing | detailed router |
|---|---|---|---|---|---|
| `wr_mover_ctx` | present, core of 25%, placement density 0.45 | 45,674 | detailed routing, stopped | +4.4 ps, hold met | 15,890 violations after the first pass (25 minutes) and 5,792 at 90% of the second (28 minutes) on 2 threads, 15.9 GB, stopped to leave memory for the SR-IOV synthesis and the other layouts |
| `wr_mover_req` | before commit 3032028, core of 22% | 35,302 | detailed routing, stopped | −38.8 ps, from `walk_wr_rsp` through the beat count to `rsp_beats_m1`, a path the present RTL no longer has | 3,339 violations at 40% of its first pass on 2 threads, 10.9 GB, stopped to leave memory for `make gl-test` |

| requirement target | status | measured by |
|---|---|---|
| 128 KiB sequential reads on 8 queues at depth 32, D2H busy at least 90% | met (host W channel busy 100.0% in the window, every queue at 32 at every sampled cycle) | `make test` (`top_list_read_bw_s1`) |
| 4 KiB random reads over 128 queues at depth 64, 3.5 M completions a second | met (4.422 M, every queue at 64 at every sampled cycle) | `make test` (`top_perf_rand_read_s1`) |
| 2 MiB chained-list writes, H2D busy at least 88%, list stalls under 1% | met (99.9%, 0%) | `make test` (`top_list_write_bw_s1`) |
| weighted round robin 8:4:2 within 5% over 100,000 commands | met (0.5714, 0.2857 and 0.1429 over 100,900 saturated commands) | `make test` (`top_arb_wrr_shares_s1`) |

The design tolerates about 0.5 µs of spread in host read latency beyond 800 ns, because 48 reads of
512 bytes cover 1.33 µs at full rate. The 90% D2H target assumes a mean back-end service time per
128 KiB read below about 245 µs, because list commands hold their list slot while the back end
serves them. Both figures are worked out from the 48 × 512-byte read window, not measured.

## Known issues

The tests named in `dv/tests/known_issues.txt` run in `make test` but do not fail it.

| issue | reason |
|---|---|
| Held record holds later CQEs | The close of a tag waits until the error port has taken the tag's list report or `ERR_DATA_READ` record, and a write mover drain until it has taken the tag's `ERR_DATA_WRITE` and `ERR_D2H_EXCESS` records. The completion engine closes tags in order, so while firmware holds the error port every later CQE waits too. `unit_tb_mbo_wr_mover_hold_drain_starve` shows such drains answered at most 73 cycles after their own writes were answered and their own records taken (seed 1). |
| Queued write after a disable | The disable waits for accesses at the host port, so a write descriptor that is queued in the write mover but not yet offered to the host port when the disable checks could still be written after CSTS.RDY clears. `disable_queued_write` looks for such writes after the CSTS read that returns RDY 0, but no test times that window and it was not traced in the RTL. A part held when a disable closes its tag is dropped (`unit_tb_mbo_wr_mover_hold_close_held_part`). |
| Status after two list errors | The specification's precedence does not say whether a bad entry behind an earlier failed entry counts. The design then completes with PRP Offset Invalid (0x0013), and the reference model accepts 0x0004 or 0x0013. |
| More than 32 interleaved D2H tags | Interleaving across more tags than the 32 contexts gives partial writes, because a packet of a tag without a context makes the least recently written tag's open block go out early. With packets shorter than a chunk every write can then carry as little as one packet, and each such packet waits for an eviction of about one walker round trip. The interface specification (Data transfer) gives about 0.1 beats a cycle, and no less than 0.095, for one-beat packets over 96 tags with host writes answered after 800 ns (see Measured results). With more tags fewer packets find their tag's block open, so the rate is lower, and no context is flushed ahead of a new tag, so with 64 interleaved tags the D2H stream is idle on more cycles than with 32. |
| Held part of a closed tag | During an eviction, each context that holds a part and has had no open walker answer in the present 4,096-cycle check period sends a zero-byte request alongside the victim's, and the victim's part is written only after those requests have been answered, so a tag closed for data gives up its context before a live tag is evicted (`unit_tb_mbo_wr_mover_hold_closed_hold`). A tag closed less than 4,096 cycles after its last open answer is not checked again until the period ends, and an eviction in that time can still cut the writes of a live tag. No test covers that window. The interface specification, Data transfer, states this limit. |
| Excess beats after a completion request | The sender rules forbid D2H beats of a tag after its completion request. If they come anyway, the `ERR_D2H_EXCESS` record made in the cycle the tag's drain slot becomes ready, or in the cycle after, leaves no mark on the tag, so a later drain of the same tag does not wait for it, and the checker `a_drain_after_made` fails on such a drain. No test sends such beats. |
| Completion CQ binding | A completion is bound at parse, not at fetch, to its SQ's CQ and a 4-bit CQ generation. A completion held across 16 creates of its CQ's ID, which the interface specification does not allow firmware, can post to the last one, an SQ deleted and created again between fetch and parse binds to the new CQ, and the CQE of an SQ deleted and created again carries the new SQ's consumed head. `cpl_sq_deleted` and `cpl_cq_recreated` (both builds) check the binding across an SQ delete and across a CQ deleted and created again 0 to 8 cycles after the completions. |
| Completion bound to a deleted CQ | Such a completion is dropped only at its post, so behind a full CQ created again with the same ID it waits for that CQ's head doorbell before its tag is freed. |
| Admin fetch reads on a shared ID | Admin claims have 4 fetch slots of their own, but their reads use fetch ID 7 (ARID 55) together with four I/O slots, because the host port keeps at most four reads outstanding on one ID and the 32 I/O reads fill all eight fetch IDs. The fetcher offers a read of ID 7 only while fewer than four reads of ID 7 are out, and it offers admin reads ahead of the I/O reads of ID 7. Under an I/O load an admin read therefore still waits until a read of ID 7 is answered, at most one host read latency, but not behind the I/O reads of ID 7 claimed before it. An I/O read of ID 7 is passed by at most 4 admin reads and waits at most two host read latencies at the head of its queue (at most 903 cycles with reads answered after 455 to 465 cycles, in the fetcher testbench's admin load case, seeds 1 to 4). With four admin reads out the four I/O reads of ID 7 wait, so 28 I/O reads are out at once, and the I/O class, which drains in claim order, waits at slot 7 for them. In `fetch_io_outstanding` (seed 1) four Get Features rung with 32 I/O reads out took 995 cycles to reach the mailbox in the PF build, with reads answered after 460 cycles, because all four I/O slots of ID 7 were already out. The admin SQs of the 32 functions of the SR-IOV build share the 4 admin slots through the admin wait list, so an admin read that waits on ID 7 also keeps the admin SQs listed behind it waiting, and the arbiter's admin wait hold then stops the I/O grants of the other functions until the waiting SQ is granted (Interface specification, Arbitration). The list costs admin throughput when many admin SQs wait. In the arbiter testbench's function round case, with every SQ of the 32 functions busy, 490 of 4,812 grants in 12,644 cycles went to admin SQs (`unit_sq_arb`, seed 1), because the admin SQs wait in turn on the list for the 4 admin slots. |
| Admin wait hold | Once the other functions have had S − (weight_f + 1) − 2 grants during an admin SQ's wait, their I/O SQs are not granted until that SQ is granted, so with slow admin reads the other functions' I/O stops for most of a wait. In the arbiter testbench's admin slots cases, with admin reads answered after 455 to 465 cycles, the SQ rung alone waited up to 862 cycles with I/O reads as slow and up to 575 cycles with I/O reads answered after 1 to 11 cycles (`unit_sq_arb`, seeds 1 to 5). The bound does not hold for a wait that meets the admin class held downstream, where the hold ends after 64 cycles. `sriov_admin_wait` and `sriov_admin_wait_flood` count the other functions' fetch reads at their AR handshake in place of grants, so they count reads granted before the doorbell and miss grants whose read leaves after the watched one. With many admin SQs kept busy the hold costs most of the I/O: in `sriov_admin_wait_flood`, with 31 functions keeping Get Features rung, about 48 I/O fetch reads were made across the 32 functions in the measured stretch, against about 1,000 at the RTL before the hold, and 11 of the 32 functions (8 at seed 3) had no I/O read in the whole run. That follows from the bound, because each of the 31 waiting admin SQs waits for the admin grants of those listed ahead of it while the others' grants are limited to the bound. |
| SQ delete and its claims | The SQ delete waits on a per-SQ count of claimed entries not yet checked by the parser (`mbo_qctx_sq_flight`). The queue contexts have 37,071 cells at PF size and 67,115 at SR-IOV size (`make synth-units`). A tracker per fetch slot would be far smaller but needs the entries to carry their slot. An `FWC_DELETE_SQ` of a live function also waits for the back end when its entries sit behind held commands in the parser, and `delete_sq_claims_in_flight` (both builds) checks that every claimed entry is handed over or reported by 64 cycles after the delete answers. A flop per SQ notes whether it has claimed since its create, so the delete of an SQ created again after a disable does not wait for entries of its last life, and it adds 231 cells at PF size and 225 at SR-IOV size. That rests on the entries of one SQ reaching the parser in claim order, which the exactly-once fetch proof asserts. Were that order broken, a delete would wait longer but never answer early. |
| Tail commit after an SQ delete | When `FWC_DELETE_SQ` lands in the cycle a pending tail entry's drain is picked, the register block still sends a commit of the unchanged tail for the deleted SQ, where the interface specification (Queue deletion with commands outstanding) discards the doorbell with the queue. The commit changes nothing and no test fails on it. The drain assertion `a_drain_pending` accepts an entry that a delete wiped in the cycle before its drain, so `delete_sq_doorbell_race` (both builds) passes on that case. |
| Outstanding limit lowered | In the first cycle after `FWC_SET_FN_ARB` lowers a function's outstanding limit, a grant picked a cycle earlier against the old limit can still be made. The assertion `a_outstanding` accepts such a grant, and `sriov_fn_limit_lowered_s1` lowers the limit with no entries rung, so no top-level test meets that cycle. |
| Walker slots at a disable | At a disable the walker frees the list slots of commands already handed over once their reads return, so their later closes find no slot. No test shows harm. |
| Scoreboard at a bus master clear | The scoreboard treats the data of a read that was on offer when bus mastering cleared as valid, so a design that also failed that read would be reported wrong. For a D2H command under way at the clear, the expected status follows from the bytes the design wrote, and which of its writes were blocked is not checked. `ERR_BME_BLOCKED` is expected 1 to 512 times over a test, not per phase. The writes issued after a clear are judged by what the ports show. A write other than the one on offer passes when its first W beat was on the bus by the cycle after the clear or before its AW was first offered, so a write that the block took and began after the clear also passes when its beats lead its AW, within the bound of nine, and a write begun inside the block before the clear whose AW is offered ahead of its first bus beat would be reported wrong. That such a write had its first beat taken from its client before the clear is checked only at the host port, by `a_offer_committed` and `a_cancel_unbegun` and by the held address and committed write phases of `tb_mbo_host_port`. |
| Data write records of one command | The specification does not say how many `ERR_DATA_WRITE` records one command with several failed writes sends, and the design sends 30 to 32 for one 16 KiB command. |
| Early completion tests | `early_cpl_held_release` counts in its first round how many writes are handed over before the read side takes no more, and fails the last ones in later rounds, so its input follows the design's stop point, though its expected values do not. The check that a CQE follows its command's cut `tlast` skips commands closed by a disable, and it is made at the CQE write rather than at its write response, which frees the tag. A cut stream may carry every byte read for its command, also bytes read after the completion was taken, and an early-completed write whose reads were all issued may deliver its whole data without a cut. `early_cpl_stop_ar_long` rings its eight writes together, and at seeds 2 to 5 of the PF build and 2, 3 and 5 of the SR-IOV build one write is read in full before its completion, which the test's own floor reports, so only seed 1 is in the suite. `early_cpl_stop_ar_serial` rings them one at a time and reaches the case at seeds 1 to 40 in both builds, but no later write's reads then wait in the read mover when a write stops. In both tests the read already on offer holds ARVALID through the hold, so the 6-cycle bound itself is checked by `early_cpl_stop_bound` and `early_cpl_stop_ar_held`. A write whose first chunk is shorter than a beat waits for its second read before its first H2D beat, and the documents do not say whether it should. |
| W ahead of held AWs | A burst's W beats do not wait for the AW handshake of their own or an earlier burst while they are at most eight bursts ahead of the AW offers, and a write whose beats have begun is issued even after its function's bus master enable clears (interface specification, Host AXI4 manager). A subordinate that accepts an AW only while WVALID is high still stalls the port once the offered AW and the eight held behind it have sent all their beats, as it would any manager with finite buffering. The AW with W phase of `tb_mbo_host_port` runs such a subordinate at 10% for 480 bursts in each build and stops on a stall. At seeds 1 to 100 it passed, with at most 7 bursts taken ahead of their AW handshakes, so longer or denser runs of short bursts could still reach the limit. The host models of the top-level testbench and of `tb_mbo_intr` fail a W burst that starts more than eight bursts ahead of the AW offers. W ran up to 7 messages ahead in `tb_mbo_intr` at seeds 1 to 4, up to 5 bursts (PF) and 4 (SR-IOV) in `bme_clear_queued` by its clear, and up to 2 in `aw_wait_for_w`, so no test of either model has reached the limit. |
| Write port tests against a strict subordinate | `aw_wait_for_w` switches its host to a looser AWREADY rule once every data beat has been taken, so the CQE and MSI-X writes at the end of each phase go out under that looser host, and a design whose CQE or MSI-X beats waited for an earlier AW would pass. Under the strict rule the AW of the last one-beat write never sees WVALID again, whatever the manager does. `aw_only_with_w` raises AWREADY in the cycle after WVALID or while beats are held ahead, so it catches W waiting for its own AW but not for an earlier one. The host port grants no write whose ID already waits in its held AW entries. That write's W would wait for AWREADY, but the present write clients hold an ID until its response, so no input reaches it. |
| Reads of a cut command | After a disable closes a tag, up to four reads of the command that already wait in the host port or at the head of the read mover's AR queue can still be issued, which the interface specification allows. No test checks that bound at a disable. |
| Record window of the SQ delete test | `delete_sq_claims_in_flight` lets the records and hand-overs of the claimed entries arrive up to 64 cycles after the delete's answer. It accepts a hand-over in place of an `ERR_CMD_SQ_DELETING` record for any entry, although with fetch reads answered after at least 300 cycles every entry reaches the parser while the delete runs, and it only requires that some entry is reported. |
| Disable start under load | The specification gives the start of a disable only for an idle controller. The controller takes one job at a time in order, so under load earlier CC events, an enable or disable in progress, a firmware queue operation (an SQ delete waits for host latency) and an event record waiting for firmware all delay it, with no bound in cycles. |
| Disable before CSTS.RDY clears | The scoreboard checks host accesses only after CSTS.RDY clears. Nothing checks that no command, CQE or MSI-X write starts between the CC.EN write and the start of the disable, and `top_disable_inflight_s1` counts such starts (0) without judging them. |
| Disable and reset marks of the scoreboard | After a disable has begun, at most one command on each output may still be handed over, and it must have been offered by the mark. The mark of a CC.EN clear is the BAR write response, which is loose by any backpressure on that response. For a function-level reset the mark is the first CC read that returns the reset value, which assumes that the disable has reached the parser by then and is looser than the 3 cycles after the pulse that the interface specification gives (Function-level reset). |
| Reset of the CQ list's drop flag | `drop_last` in the CQ list has no reset. It is read only while its CQ is dropping, so no output depends on it, but a gate-level run can carry an unknown value in it. |
| Parser registration offers | The walker ties `walk_parse_reg_ready` to 1, so the parser's offered-registration paths (`reg_offered`, `slot_offered`) never act in the top, though they count in the parser's cells and timing. |
| Entries checked while a delete starts | An entry of an SQ that passes the parser check in the cycles between the queue contexts' accept of `FWC_DELETE_SQ` and their write of the deleting flag is handed over as a normal command. The delete waits for it, so nothing is lost, but the interface specification (Queue deletion with commands outstanding) can be read as asking for `ERR_CMD_SQ_DELETING` from the firmware request on. |
| Checker of the drain | `a_drain_pending` accepts an entry wiped by any queue-info pulse, a create as well as a delete. |
| Data error bypass | No test reports a data error for a tag in the cycle before its flags are queried, so the data error piece's bypass of its registered reports is never exercised. With the bypass removed, `data_errors` and `list_read_errors_h2d` still pass in the PF build (seed 1). The checker `a_derr_answer` compares every answer with its own model of the reports and frees, so it would catch a fault there once a test reaches that timing. |
| Held list release against the head's error record | The held stage reads one entry a cycle and keeps the heads off only the output it picked, so a head's error record can pass a waiting held list-error release by up to about three cycles, where the ordering table puts a list command whose first group has arrived ahead of both. The tag close step is never held off for it. No test times such a cycle. |
| Held H2D release and a full read mover | The held stage's room check leaves out the read mover, so a held I/O H2D list release that the read mover cannot take is retried every other cycle, and each retry keeps the I/O heads off the command stream. The specification sets no rule for it. |
| Tagged records queued at a disable | An error record with its tag that already waits in the parser's error skid or in the error merge is delivered after a disable, while the held stage closes one a step earlier. The Disable and Errors sections of the interface specification do not say which rule wins. |
| Parser stale answer | Nothing checks the parser's stale answer on tag frees directly, because the parser's bench ignores that output and the arbiter's bench models it. |
| Parser output rate | The command stream and the mailbox each take one entry every two cycles, so the parser's peak rate is one command every two cycles. Back-to-back tag allocation is exercised only while the dispatch queue fills (at least four pairs per phase in `unit_tb_mbo_cmd_parse`). |
| Release after a chain pointer in the first group | When a list command's first group holds the chain pointer, the walker releases the command only once the next group is resident too, about one host latency later. Short groups after a chain pointer with a qword offset are exercised only in `unit_tb_mbo_prp_walk_list`, because the top-level list tests use aligned chain pointers. |
| Read mover stops during a drain | The specification sets no limit on the beats that may still leave after a stop, and the design sends up to about four. When every read of a command has returned before its stop, a design that ignored the stop would pass every check at the ports, and the walker cut check and the stop check count already-read data differently, so the interface specification should say which it means. |
| MSI-X merging of an unmasked vector | A CQE that makes an unmasked vector due before its message starts shares that message, and a CQE after the start gets a message of its own. The specification leaves that merge free, so the top-level checks also pass one message per CQE, and `msix_merge_mask` and `msix_merge_threshold` run in the PF build only. The test plan places that merge rule in the interrupt block's own testbench (`tb_mbo_intr`), with AW held back. |
| Reference model windows | The model accepts the code of any list error whose read began within 16 cycles after the first revealing read ended. The bytes of beats after a list error are not checked, because the interface specification (Errors) does not define them. The MSI-X time window ends at the due cycle plus one tick, 16 cycles and the vector count, and the unmask window opens 10 cycles before the register write returns, so an early message after an unmask is caught only by the message count. |
| Checkers and tests not run against a planted fault | The W lead check of the top-level host model did not fail with the held AW depth raised to 9 or 16, in 14 runs of 9 tests. The two tests that report the lead run W at most five bursts ahead of the AW offers, and `a_w_lead` takes its bound from that depth, so it moves with the fault. The W lead check of the `tb_mbo_intr` host model has been seen to fail only with its bound lowered. With a held write left uncancelled at a bus master clear, `bme_clear_queued` fails at one of six seeds, where the scoreboard's bus master check fails 17 cycles after the host port assertions, and passes unchanged at the other five. The offer-cycle tracker's check failed alone only after an assertion of the parser checker, and the MSI-X merge tests fail on a planted mask and threshold fault (verification plan, Testbench checks against planted faults). `a_w_issued` of the host port write checker has not been seen to fail, because every fault tried in the host port bench reaches the bench's W beat check first, which stops the run, and it was not probed in the top-level testbench. `a_admin_passes` of the fetcher checker has not been seen to fail either, because the fetcher bench's own check of the same rule stops the run a cycle earlier (`make probes`, p21). `a_cancel_unbegun` and `a_offer_committed` fail only in the same cycle as assertions of the address checker (p19, p20). No fault has been planted against the admin wait list assertions of the SR-IOV arbiter proof or against the write mover benches' check that a new tag takes an open context only once the old tag's beats are all queued. `a_aw_match` fails only in the same cycle as `a_offer_order`, which checks the same AW offer, `a_ready_copy` fails only together with another assertion of the grant checker, and `a_beat_owed` was seen to fail only after a drain assertion of the read mover (`make probes`). The write-side checker takes the cancels from the block's own settle signals, and `a_fate_room` reads the settle queue's own signals. The completion engine's data-error checks take the moment of the CQE status read from inside the CQ stage, and a report that comes after the free cannot be told at the engine's ports from one for the tag's next command. The host memory model keeps an AW tracker of its own. `d2h_evict_stress` has not been run against a planted fault, and its probe line reads names inside the write mover. |
| Equivalence checks outside the tree | The CQ pick's register move and the write request block's arbitration were checked by a Yosys equivalence induction and a SymbiYosys k-induction in build folders, and their scripts are not in the tree. |
| Two planted faults are waived | The CQ operation default (`m06`) and the list slot pick default (`m09`) change only registered state that never reaches a valid output. The reasons are in `dv/mutants/mutants.tsv`, and no eqy proof was written for them. |
| Planted faults leave out the top | `rtl/top` and `rtl/common/asap7` have no share of the 30 faults. A fault in the top would need a top testbench build of 10 to 20 minutes, and the asap7 folder holds macro simulation models. |
| Coalesced load rate | `coal_load` gives 1.591 million completions a second at seed 1 in the CI run, and 1.773, 1.792 and 1.850 at seeds 2 to 4 in runs of the uninstrumented build outside it (`Vtb_top +TEST=coal_load +SEED=<seed>` of `make tb-pf-fast`). With the walker's registration flop taken out on a copy of the tree, seed 1 gives 1.687, and before the arbiter's wait hold and that flop seeds 1 to 4 gave 1.572 to 1.802, so the rate moves with the timing of the run by more than the change of one seed shows. The write mover's D2H input sets that rate (see Measured results and the verification plan, Tests). Its packets interleave across far more than 32 tags, so most packets start a tag that finds every context open, and the input waits for an eviction. The eviction holds the input until an answer to the victim's check finds the other open contexts settled with no other walker request in flight, so in `coal_load` each wait spans several walker requests rather than the single round trip of an idle walker. The requirements set no target for this load, and `coal_load` checks no rate. |
| Suite time | The CI aim of half an hour is missed. On 2 cores `.ci/run` took 107 minutes with its planted faults while layouts and syntheses ran on the other cores (see Measured results), inside the 120 minutes a CI run may take by a small margin. An earlier run beside lighter load took 94 minutes with 6 fewer suite entries. The longest test, `top_arb_wrr_shares_s1` at the 800 ns host latency of the targets, ran 1,457 s on one core of the 2-core run, and `dv/run_tests.sh` stops a test after 3,600 s (`TEST_TIMEOUT`). |
| Unhit cover points | 6 of the 298 cover points are not hit, each with its reason in `dv/coverage/exclusions.txt`. Three cannot occur, and three need a change of state in a window of one to a few cycles that no test times. The eight tests that run on the uninstrumented build are not in the coverage figure. |
| Coverage-directed search | `make cdg` gained no branch over the 1,980 of 2,015 PF branches of its baseline, so no winning knob set is committed. The search has run in the PF build only. |
| Search runs that failed on data | In the last `make cdg` search, four runs failed with up to 28 H2D bytes differing from the model after a host read error on a write whose PRP1 carries a dword offset, and two with the H2D stream ending after 32 bytes after a list read error on an H2D list command. The cases `read_error_offset` and `list_read_error_h2d` made from them pass, and the cause of the six failures was not traced. |
| Reach of the formal proofs | The grant-wait proofs are bounded at 24 cycles, with the PF group ring at two groups of two SQs and the SR-IOV function ring at two functions of two SQs, so the admin wait list of the SR-IOV proof never holds more than two SQs. In the exactly-once fetch proof the reads of the shared ID wait in two queues, admin and I/O, beside the queue of the other IDs. No cover shows an admin read passing an older I/O read of the shared ID, and at 2 I/O slots and 2 read IDs (`fetch_once`, `fetch_reach`) the harness simulations gave only 0 to 4 such passes (`make formal`, `sim_fetch_small`, seeds 1 to 3), because the one I/O slot of that ID can be passed only behind an offer held at the host port. Among the proofs, an I/O ring of more than one round and a fetch buffer in two RAMs are reached only by `fetch_once_ids`, at 8 I/O and 2 admin slots on 4 IDs, whose harness simulations gave 97 to 139 passes (`sim_fetch_ids`). That job reads the fetch buffer from a copy of the RAM model with its flop limit raised to 8,192 bits, because the model would otherwise map the buffer to the macro model, which the proof does not read. No cover job runs at that size, and no cover shows every slot of the fetch proof reused twice. |
| Margins of units alone | At SR-IOV size the parser has the least setup margin alone, +148.4 ps, and the arbiter +179.4 ps (78,106 cells, from `parse_arb_entry_done` into the admin claim size register `admin_limit_s1`) (`make synth-sriov-units`). The error merge has no size parameter. |
| Hold margin of the whole builds | The PF build has +4.5 ps and the SR-IOV build +2.3 ps hold at BC before clock tree synthesis, so a layout of a whole build must keep the hold repair of the unit layouts. |
| Port budgets | Every input has a hold delay of 100 ps and every output 0, and a synthesis alone times hold with an ideal clock, so its hold figures say little about the ports. The setup budgets of 30% on each side leave paths between units to the whole-build synthesis before placement, so the unit runs do not cover paths between units. |
| Layout | The units and pieces in the first layout table under Measured results are laid out at the present RTL with every check met, both arbiters among them. The queue contexts meet setup at WC with +33.1 ps, less than the +134.6 ps of their layout at an earlier RTL, after two attempts (a core of 30% missed by 25.4 ps, and a core of 40% met). The queue contexts, the error merge, `cmd_parse_held`, the host port and the fetcher meet hold only with layout settings of their own, the function arbiter meets setup in a smaller core, and the write request and context pieces take larger cores for their ports (implementation guide, Settings of single runs). Both arbiters and the fetcher, which the admin wait hold changed, were laid out again at the present RTL and meet every check, with +101.2 ps (arbiter), +33.0 ps (function arbiter) and +22.0 ps (fetcher) setup at WC. The write context piece `wr_mover_ctx` misses after four attempts. At the RTL before commit 3032028 the global route of the first stopped on an overflow of 149, the incremental route after the repair in the second stopped on the same overflow, and in the third, with more layer capacity, the route had no overflow but left −63.4 ps setup at WC on its `evict_ready` output, and the detailed router was stopped after 11 passes with 520 violations (15.8 GB on 2 threads). At the present RTL, whose 5,611 ports no longer fit the edge of a core of 26%, the fourth run in a core of 25% met setup (+4.4 ps at WC) and hold after the repair at global routing, and its detailed router left 15,890 violations after its first pass and 5,792 at 90% of its second at 15.9 GB, more than the third run at that point, so it was stopped to leave the memory to the SR-IOV synthesis and the other layouts. The best figure of the piece is therefore that of the third run. The write request piece `wr_mover_req` missed after two attempts at the RTL before commit 3032028: in a core of 25% pin placement stopped, and in its core of 22% the repair at global routing left −38.8 ps at WC on the path from `walk_wr_rsp` to `rsp_beats_m1`, which the present RTL no longer has, and its detailed router was stopped at 40% of its first pass with 3,339 violations (10.9 GB on 2 threads). Earlier runs at this core held over 3,000 violations after three passes at 15.3 GB. It has not been laid out at the present RTL, because the machine's memory held only one of the two write pieces' routers beside the other runs. The tag piece `cmd_parse_tags` routed globally without overflow and with +0.9 ps setup at WC, and its detailed router passed 20 GB in its first pass on 3 threads and 21.8 GB at 60% of that pass on 2 threads, so it was stopped both times to keep the machine's memory. The realigner piece `wr_mover_align` misses after three attempts in a core of 20%: the incremental route after the repair at global routing did not end within 90 minutes in the second, and in the third, with the global route arguments of the context piece, the repair brought setup at WC from −109 ps after clock tree synthesis, where the tree reaches the registers after about 777 ps, to +10.1 ps, and the incremental route after it again had not ended after 37 minutes, when it was stopped. The walker's list piece `prp_walk_list` was stopped in its first detailed-routing pass at 19.4 GB (12,894 violations) in a run on the walker RTL before its registration flop, whose list piece is unchanged, and the completion engine's list piece `cpl_list` passed 15 GB in its first pass in an earlier run, and neither was run again. `make pnr` as a whole has not run, and `make pnr-report` over every unit fails on the units that have no check log. |
| Boundary paths of the write context piece | After synthesis the worst WC path of `wr_mover_ctx` runs from `drain_tag` to `ctx_drain_match`, from an input to an output of the piece, with +153.3 ps (`make pnr-time-wr_mover_ctx`), and in its fourth layout the path from `grant_push` to `ctx_close` ended with +4.4 ps after the repair at global routing. Registering the drain match would move a cycle into the drain piece, which is laid out at the present RTL. |
| Registration and a mover request in one cycle | The walker takes the parser's registration into a flop, so a mover request taken in the cycle of that take is answered from the tag's earlier state. The parser never hands a command over before its registration, so no mover asks that early in the top, but no assertion checks that rule, and the walker's list bench keeps its stimulus out of that cycle. |
| Pieces and reduced sizes | The logic outside the pieces (30,002 cells in the parser at 32 tags, 3,214 in the write mover, 26,965 in the completion engine, 7,363 in the walker at 192 I/O tags) is not placed in any piece run, and no timing across piece boundaries is checked. The walker's list piece `prp_walk_list` runs at 13 of the 32 list slots of the build, while the walker's layout benches run at 16. Its worst path after synthesis runs from `lookup_entry` to `lookup_go` with +143.7 ps at WC (`make pnr-time-prp_walk_list`), a path from an input to an output of the piece. Such paths lose up to about 240 ps in layout. |
| Whole-netlist gate-level test | `make gl-test` runs `first_release_rw` at one seed only, without the bound checkers and cover points, which name RTL signals, and its Verilator step needs 13.4 GB. The SR-IOV netlist has not been run. |
| Gate-level runs with unit netlists | No build holds every unit at gate level at once, and a replaced unit loses its own bound checkers and cover points. `make gl-test-units` warns that a netlist is stale when any RTL file is newer, and it does not spread the cells over module copies. The error merge netlist is made by the rule of `make gl-unit`, which depends on its RTL files, so a netlist copied in from another tree is synthesized again unless make is given `-o` with its path. `make gl-race` relies on the event order of Icarus Verilog 13.0, and the latch primitive of the cell models is left as it is because no unit netlist holds a latch. |
| Repeated-code count | The repeated-code tool reads `.sv` files but not `.svh`, so its pair counts leave out the testbench classes. |
| Repeated logic left in units that are laid out | A read of the RTL found code that could be shared, and it was left as it is because the units holding it are laid out or synthesized at this RTL. The controller decides enable, disable and shutdown in both `mbo_ctrl_engine` and `mbo_ctrl_fn`, and writes `queue_index` in `mbo_ctrl_engine` and `mbo_ctrl_fwc` beside the package function `global_queue`, which the register block also repeats inline. The flop limit of the RAM wrappers is defined in three files, the 4 KiB page shift in four, and the field layout of the configuration broadcast and the admin free count width are bare numbers at both ends. The doorbell block's priority functions repeat those of `mbo_rr_arb`, `fn_select` and `tag_in_range` are written twice, the CQ pick and the interrupt scan each hold a copy of one group-hold picker, the CQ and SQ context pipelines repeat one shell, and the ASQ and ACQ update blocks are alike. The register block keeps a constant function check in two flops (`wr_fn_ok_s1`, `rd_fn_ok_s1`), and the parser's `cfg_fn_in_build` is constant only because the controller forces the function to 0 in the PF build. The queue contexts keep a drop counter (`err_drop_count`) that only the checkers read. Several readies depend on valids of other units in the same cycle (for example `qctx_arb_claim_ready` and `walk_rd_req_ready`), which the whole-build synthesis times but the architecture does not list. |

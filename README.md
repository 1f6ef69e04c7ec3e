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
  functions with a per-function limit on outstanding commands.
- Submission fetch of up to eight entries a read, with 32 claims in flight, returned in ring order.
  Each claim carries its function's epoch, so entries fetched before a reset are discarded.
- Command parser with opcode and namespace tables, 1,024 I/O tags, 64 admin tags (PF) or eight per
  function (SR-IOV), the admin mailbox, the error stream and a stale mark per tag.
- PRP walker with PRP1 at any dword offset, PRP2 as a page or a list pointer at any qword offset,
  page sizes from 4 KiB to 64 KiB, a 32-command list cache of two 64-entry banks each, early chain
  reads, bank refill and generation drop of late list reads.
- Host read mover with 48 reads of 512 bytes in flight, a conflict-free reassembly buffer and a
  cut-short end for closed commands.
- Host write mover with open chunks per tag across interleaved D2H packets, writes on host 512-byte
  boundaries and per-command write tracking.
- Completion engine with drain before close, CQ-full parking per CQ, data-error status, and
  discard of completions of deleted CQs and disabled functions.
- Interrupt coalescer with aggregation threshold and time per function, coalescing disable per
  vector, a programmable tick, and MSI-X masking with pending bits.
- Host port arbiter with the fixed ID map and bus master gating.
- Controller state with enable, disable under traffic, shutdown acknowledged by firmware, and
  function-level reset through `cfg_flr_req` and `cfg_flr_done`.

The specification is `doc/interface.rst`. The microarchitecture is described in
`doc/architecture.rst`, the design review in `doc/design_review.rst`, the protocol models in
`doc/protocol_models.rst` and the test plan in `doc/verification.rst`. Software sees the block
through `sw/mbo_nvme_regs.h`.

## Running the checks

You need Verilator 5.052, slang and Yosys with `read_slang` on the PATH. The continuous integration
script `.ci/run` installs the Debian packages it needs and runs the same command as you do:

```
make lint elab test
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and bad drivers |
| `make test` | unit testbenches and the top-level tests, with a closing `N passed, N failed` line |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`, not run in CI) |

## Measured results

Each figure names the make target that measured it. The performance targets of the requirements
are measured by the top-level tests once PRP lists and full arbitration are built, and are listed
below as not yet measured.

| result | figure | measured by |
|---|---|---|
| unit testbenches and top-level tests (first release proof, directed tests, one run from random initial state) | 47 passed, 0 failed, in 588 s on 8 cores with lint and elab | `make lint elab test` (`.ci/run`) |
| H2D stream busy with 460-cycle host latency, beat-interleaved reads, 512 B chunks | 99.6% of cycles (seed 1) | `make test` (`unit_tb_mbo_rd_mover`) |
| round-robin grant bound over ready I/O SQs | 127 grants (PF), 255 (SR-IOV) | `make test` (`unit_sq_arb`) |
| class shares with weights 8:4:2 in the arbiter alone | 0.571, 0.286, 0.143 | `make test` (`unit_sq_arb`) |
| protocol models: queue protocol, SQ pipeline with one and two queues, and the negative check without S5 | 4 passed, longest check 145 s | `make model` |
| synthesized standard cells, PF build | 348,721 cells and 323 macros | `make synth` |
| worst setup slack before placement, PF build, second run | −348 ps at WC (TNS −37.7 ns), +788 ps at BC | `make synth` |
| worst setup slack before placement, PF build, first run | −2,000 ps at WC, +251 ps at BC | `make synth` |

| requirement target | status |
|---|---|
| 128 KiB sequential reads, D2H busy at least 90% | not yet measured (needs PRP lists) |
| 4 KiB random reads over 128 queues, 3.5 M completions a second | not yet measured |
| 2 MiB chained-list writes, H2D busy at least 88%, list stalls under 1% | not yet measured (needs PRP lists) |
| weighted round robin 8:4:2 within 5% over 100,000 commands | not yet measured at the top level |

The design tolerates about 0.5 µs of spread in host read latency beyond 800 ns, because 48 reads of
512 bytes cover 1.33 µs at full rate. The 90% D2H target assumes a mean back-end service time per
128 KiB read below about 245 µs, because list commands hold their list slot while the back end
serves them.

## Known issues

| issue | reason |
|---|---|
| PRP lists are not supported | A transfer of more than two memory pages is reported with `ERR_CMD_LIST`. The walker's list cache and chain prefetch are not built, and the parser's list path is built but switched off until they are. |
| Setup timing is not met at the slow corner after two attempts | The first synthesis gave −2,000 ps worst slack before placement. After the parser's tag state, the completion engine's error flags and CQ lists, the read mover's head slot, the SQ context bypass and the doorbell drain were restructured, the second gave −348 ps, with the worst path from the completion engine's append register into the write address of the CQ link RAM, which fans out to 34 macro banks. Placement buffering may close part of it, but layout has not been run. |
| Weighted round robin is not tested at the top level | The arbiter implements CC.AMS = 1 with the urgent class and its own testbench measures the shares, but no top-level test runs it. |
| SR-IOV function arbitration is not built | The firmware-weighted round robin across functions and the per-function outstanding limits are missing, and no top-level test runs the SR-IOV build. |
| Interrupt coalescing is not built | Every acknowledged CQE fires its vector. |
| Disable under traffic is not built | CC.EN must be cleared only on an idle function. Parked completions of a deleted CQ are not discarded. |
| Stale completions are found by the epoch alone | The 4-bit epoch wraps after 16 disables, which the queue protocol model shows can let a held tag look current. The stale mark per tag comes with disable under traffic. |
| Writes split under interleaved D2H packets | The write mover cannot merge a chunk across another tag's packet, so interleaved packets give shorter writes than 512 bytes. |
| Local record drops are not counted in the overflow count | The register block and the queue context store drop tagless records when their own four-entry FIFOs are full, and count them only internally. |
| Coverage, formal proofs and mutants are not in CI | These targets come once every feature is built. |

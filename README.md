# Harstad-LLC system-level cache

Harstad-LLC is a 4 MiB, 16-way, memory-side system-level cache for a phone SoC.
It sits between the SoC interconnect and a two-channel LPDDR5X controller, with
four 256-bit AXI4 slave ports, two 512-bit AXI4 master ports and an APB4
register port, all on one clock. Four address-hashed banks of 1,024 sets by
16 ways hold 64 B lines under 256 B superblock tags, with 32 miss status
holding registers per bank.

```
  s_axi[0..3]  (256-bit AXI4)                    s_apb
      |  |  |  |                                   |
  +---v--v--v--v----------------------------+  +---v----+
  | hl_port x4: burst split, per-bank queues|  | hl_csr |--> irq
  |   read reorder buffer, write assembly   |  +--------+
  +---+----------+----------+----------+----+
      | request crossbar (AxQOS per bank)   |
  +---v---+  +---v---+  +---v---+  +---v---+
  |hl_bank|  |hl_bank|  |hl_bank|  |hl_bank|   admission, hl_tag, hl_repl,
  |   0   |  |   1   |  |   2   |  |   3   |   hl_data, hl_mshr
  +---+---+  +---+---+  +---+---+  +---+---+
      +----+-----+          +----+-----+
      | hl_wb 0  |          | hl_wb 1  |        victim buffer, hazards
      +----+-----+          +----+-----+
           v                     v
      m_axi[0] (512-bit)    m_axi[1] (512-bit)
```

Responses return from each bank's response queue through the response
crossbar (`hl_xbar_rsp`) to the ports.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, `hl_top.f` file list, `hl_defs.vh` shared definitions |
| `rtl/macros/` | behavioral models of the ASAP7 SRAM macros, simulation only |
| `include/hl_regs.h` | register header for software |
| `dv/` | testbench, bound checkers, unit tests, reference model, protocol models |
| `doc/` | specification (`interface.rst`), `microarchitecture.rst`, `verification.rst`, `design_review.rst` |
| `syn/` | constraints |
| `tools/` | tool-specific make include and scripts, see `tools/README.rst` |

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

`.ci/run` installs what is missing, checks that every tool is on the path and
runs that command. `make help` lists the other targets. The simulator, the
synthesis tool and their options are set in `tools/tools.mk`, and
`tools/README.rst` lists the tool versions and which tool runs each step.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/hl_top.f` at the full size and at 2 sets, 4 ways, 2 MSHRs, waivers in `rtl/lint/hl_top.vlt` |
| `make test` | every unit and top-level test in parallel, ending with an `N passed, N failed` line |
| `make elab` | synthesis read of the whole design, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | planted faults of `dv/mutants/table.tsv`, each applied to a copy of `rtl/` and run against its test |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`), outside CI |
| `make synth` | full-size synthesis against the ASAP7 slow corner at 1,875 ps, outside CI |

## Features that work

- Four AXI4 slave ports with INCR, WRAP and FIXED bursts of every size from
  1 to 32 B, narrow and unaligned transfers, byte strobes, same-ID ordering of
  R and B, AxQOS arbitration with a wait limit, and the signature from AxUSER
  or from port and region.
- Four banks of `NUM_SETS` by `NUM_WAYS` with SECDED tags and data macros,
  SRRIP replacement with the summed-RRPV placement scorer, 32 MSHRs per bank
  with secondary misses and merged writes, an 8-entry fill buffer, and
  per-port way-partition masks.
- Two AXI4 master ports with a victim buffer, a write-back hazard table and
  the poison flag on `m_axi_wuser`.
- Error handling as specified: corrected and uncorrectable tag and data errors,
  poison and scrub operations, memory read and write errors, the error log,
  error injection and the interrupt.
- The APB register map of `doc/interface.rst` and the C header
  `include/hl_regs.h`.

Every line is stored uncompressed. Compression, zero lines, the signature
predictor, set dueling, way power-down and maintenance commands are not built.

## Measured results

Figures are printed on `MEASURE` lines by the named make targets, at
16 sets, 4 ways and 32 MSHRs per bank for the bandwidth runs.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unloaded uncompressed read hit, AR to first R beat | at most 14 cycles | 14 cycles | `make test-top_hit_latency` |
| Four ports reading bank-spread hits, R cycles busy | at least 90% | 100% | `make test-top_hit_bw` |
| Miss bandwidth, 64-cycle memory | 128 B per cycle | 89.8 B per cycle | `make test-top_miss_bw` |
| Sequential read misses on four ports, fills per cycle per bank | reported | 0.384 | `make test-top_fill_rate` |
| Reset to `STATUS.INIT_DONE`, 16 sets | at most `NUM_SETS` + 16 cycles | 19 cycles | `make test-top_reset` |

Full-size synthesis (`make synth`) against the ASAP7 slow corner at 1,875 ps
gives 1.75 million cells with 1,480 SRAM macros. Its netlist timing report,
taken before any buffering, shows a worst slack of -2,037 ps, on high-fanout
nets such as the write data into the data macros of a bank. The synthesis
tool's placement-aware estimate, which sizes and buffers those nets, meets the
clock with a worst slack of +18.6 ps. Layout has not been run.

Planted faults (`make mutants`): of 30 rows, 23 were killed by their tests in
the last run, 2 are proven equivalent and 2 are waived with a written reason.
Three rows name lines that no longer exist and are marked `line-gone`. The run
takes about two minutes on 8 cores.

## Known issues

| Issue | Reason or state |
| --- | --- |
| Miss bandwidth is 89.8 B per cycle against the target of 128 (`make test-top_miss_bw`) | An MSHR lives about 77 cycles with a 64-cycle memory, so 128 MSHRs carry at most about 106 B per cycle, and the banks' request queues run empty about 18% of the time in that test. |
| Compression, zero lines, the signature predictor, set dueling, way power-down and maintenance commands are not built | The register fields that control them exist and are ignored. Their rules are in `doc/microarchitecture.rst`, Not built, and their tests in `doc/testplan.rst`, Planned tests. |
| No formal proofs, no coverage target | The SymbiYosys proofs and the line and branch coverage target are not written. |
| Timing is met only by the synthesis tool's estimate | The netlist report before buffering misses by 2,037 ps. Layout, the equivalence check and the gate-level test (`make pnr`) are not built. |
| The tag unit test does not exercise the tag write queues | `tag_unit` keeps an empty admission slot after every tag write, as the bank did before the queues. The queues are exercised by the top-level tests only. |
| Two reads of one way with one failing are not tested at the top level | Every responding data operation carries the index of its own error record, and the data unit test checks that each error event returns the index of its operation, also for two reads of one way with only one failing. No top-level test yet keeps two reads of one way in flight with only the younger, or only the older, failing. |
| Hits under misses are not measured by a test | A bank that streams hits holds at most three MSHR reservations (`doc/microarchitecture.rst`, Admission), so with four MSHRs free it can still admit one hit per cycle. No test of the suite yet holds most MSHRs with slow memory and counts hits per cycle. A hit that follows an operation on its own set keeps its reservation until its decision. |
| Three planted-fault rows lost their lines | Rows M005, M025 and M026 of `dv/mutants/table.tsv` named lines of the error-record search in `hl_bank_iq`, which the record indices replaced, and are marked `line-gone`. M025 was the only survivor. Two further rows are proven equivalent and two are waived with a reason in `dv/mutants/waivers.tsv`. |
| Reference model limits | The model does not check read data, response codes, counters or latency. The scoreboard checks read data and responses. |
| Protocol models | The Murphi models leave out errors, reset, maintenance, compression and the empty-mask path (`doc/verification.rst`, Protocol models). |
| SRAM macro behaviour | The simulation models hold read data until the next read and return old data on a register-file read of the address being written. The Liberty files do not state either. |

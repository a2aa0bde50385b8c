# Harstad-LLC system-level cache

Harstad-LLC is a 4 MiB, 16-way, memory-side system-level cache for a phone SoC.
It sits between the SoC interconnect and a two-channel LPDDR5X controller, with
four 256-bit AXI4 slave ports, two 512-bit AXI4 master ports and an APB4
register port, all on one clock. Four address-hashed banks of 1,024 sets by
16 ways hold 64 B lines under 256 B superblock tags, with 32 miss status
holding registers per bank. A way stores one line, or two or four lines of one
superblock compressed to 32 B or 16 B, and an all-zero line is kept in its tag
alone.

```
  s_axi[0..3]  (256-bit AXI4)                    s_apb
      |  |  |  |                                   |
  +---v--v--v--v----------------------------+  +---v----+
  | hl_port x4: burst split, per-bank queues|  | hl_csr |--> irq
  |   read reorder buffer, write assembly   |  +---+----+  registers, maintenance,
  +---+----------+----------+----------+----+      |       error log, counters
      | request crossbar (AxQOS per bank)   |  +---v----+
  +---v---+  +---v---+  +---v---+  +---v---+  | hl_pwr |  set dueling, way power
  |hl_bank|  |hl_bank|  |hl_bank|  |hl_bank|  +--------+
  |   0   |  |   1   |  |   2   |  |   3   |   admission, hl_tag, hl_repl,
  +---+---+  +---+---+  +---+---+  +---+---+   hl_pred, hl_data, hl_dcmp,
      |          |          |          |        hl_mshr, hl_cmp
      +----+-----+          +----+-----+
      | hl_wb 0  |          | hl_wb 1  |        victim buffer, hazards,
      +----+-----+          +----+-----+        hl_dcmp for dirty victims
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
| `dv/` | testbench, bound checkers, unit tests, reference model, protocol models, proofs (`dv/formal`), netlist checks (`dv/gate`) |
| `doc/` | specification (`interface.rst`), `microarchitecture.rst`, `verification.rst`, `design_review.rst` |
| `syn/` | constraints, and the layout settings, constraints and report check in `syn/pnr` |
| `tools/` | tool-specific make include and scripts, see `tools/README.rst` |

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab coverage formal mutants
```

`.ci/run` installs what is missing (SciPy among it), checks that every tool is
on the path and runs that command. Its time on two cores is given under Known
issues (CI time).
`make help` lists the other targets. The simulator, the synthesis tool, the
router, the equivalence checker and their options are set in `tools/tools.mk`,
and `tools/README.rst` lists the tool versions and which tool runs each step.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/hl_top.f` at the full size and at 2 sets, 4 ways, 2 MSHRs, and on `rtl/hl_pf.f`, the prefetcher unit that the top level does not instantiate yet, waivers in `rtl/lint/hl_top.vlt` |
| `make test` | every unit and top-level test in the simulator except `LONG_TESTS` (Makefile), every unit test also in Verilator (`NAME_verilator`), and the 22 top-level tests of `TOP_VERILATOR_CI` (`dv/top.mk`) in Verilator at any number of jobs, which together hit every cover bin of the test plan; in parallel with the longest first, ending with an `N passed, N failed` line and the wall and CPU seconds of the runs (`build/tests/NAME.time`) |
| `make test-long` | the `LONG_TESTS` alone: further seeds of the random runs, the long error, invalidate and power-down runs, the reported fill-rate and miss-bandwidth runs and two workload short forms, outside CI (`TEST_SET=all` runs every test) |
| `make test VERILATOR_SCOPE=all` | the same with the Verilator form of every top-level test outside `LONG_TESTS` at any number of jobs, from one Verilator build per size holding that size's tests |
| `make elab` | synthesis read of the whole design and of `rtl/hl_pf.f` alone, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | the five SymbiYosys proofs of `dv/formal` at 2 sets, 4 ways and 2 MSHRs, one line per property, failing on a failed or undecided proof not listed as a known issue |
| `make formal-deep` | the tag proof of properties 1 and 2 at depth 18 and its covers, one of them four lines in one way, outside CI (about 22 minutes on a loaded machine) |
| `make formal-induct` | the one-set induction of properties 1 and 2 and its invariants bounded from reset, outside CI, failing while the induction step does not finish |
| `make mutants` | planted faults of `dv/mutants/table.tsv`, each applied to a copy of `rtl/` and run against its test, with the equivalence proof of a listed survivor |
| `make mutant-proofs` | the equivalence proofs of the proven planted faults alone |
| `make coverage` | line and branch coverage of the RTL merged from the Verilator runs of `make test`, per file and in total, and the cover bins hit out of the total; fails under 90% of lines or branches, when a run left no data, and when a cover bin is never hit unless `dv/coverage/hl_cov_unreachable.tsv` lists it with its reason (the list is empty) |
| `make coverage-all` | the same over every unit test and every top-level test in Verilator, the long ones included, outside CI |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`), outside CI |
| `make synth` | full-size synthesis against the ASAP7 slow corner at 1,875 ps, outside CI |
| `make synth-UNIT`, `make elab-UNIT` | synthesis or synthesis read of one unit alone from `rtl/UNIT.f` (`hl_bank`, `hl_port`, `hl_pred`, `hl_pwr`, `hl_csr`, `hl_data`), outside CI |
| `make pnr`, `make pnr-UNIT` | synthesis, layout of each unit through the router with the flow settings of `syn/pnr`, the report check and the equivalence check of the routed netlist, outside CI |
| `make gate-synth`, `make gate` | synthesis of the whole block at 2 sets, 4 ways, 2 MSHRs, then `top_smoke` on that netlist and a reset from unknown state, outside CI |
| `make workloads` | the sixteen synthetic workloads of `dv/tests/cases/workloads/` on the RTL with compression on, off and with plain SRRIP, failing when the mean gain of on over off is under 4 points or a run's log disagrees with the reference model, outside CI (over an hour and a half with `JOBS=2` on a loaded machine) |
| `make dueling-incompressible` | all-incompressible traffic (a loop over half the cache with a scan) at the full size, failing when a bank still compresses after 65,536 accesses or mode 0 then makes fewer hits than plain SRRIP, outside CI (about an hour and a half on a loaded machine) |
| `make buffers-2mib` | successive buffers of half the cache on the 30/40/20/10 mix, failing when compression turns off or read hits enable more than 2.5 macros, outside CI (10 to 25 minutes on a loaded machine) |
| `make workloads-estimate` | model estimate of the hit rate of the sixteen workloads, outside CI |
| `make milp` | the sixteen workloads and the buffers case at 16 sets, with the hardware hits of four sets per run checked against the superblock-homogeneous optimal from SciPy's `milp`, outside CI (about 45 minutes on a loaded machine) |

## Features that work

- Four AXI4 slave ports with INCR, WRAP and FIXED bursts of every size from
  1 to 32 B, narrow and unaligned transfers, byte strobes, same-ID ordering of
  R and B, AxQOS arbitration with a wait limit at each bank and between reads
  and writes at each port, and the signature from AxUSER
  or from port and region.
- A wait limit for every admission source of a bank: poison and scrub
  operations, fills of both ways, maintenance operations and port requests
  are each admitted within a stated number of cycles under any traffic, so
  the bank's answer time `L`, and with it the response bound of every port,
  is a number once the master ports drain (`doc/interface.rst`, Latency and
  bandwidth).
- Four banks of `NUM_SETS` by `NUM_WAYS` with SECDED tags and data macros,
  32 MSHRs per bank with secondary misses and merged writes, an 8-entry fill
  buffer, and per-port way-partition masks. The tag pipeline of a bank admits
  a fill through its own way beside an operation on a set of the other
  parity, and an MSHR is freed when its line moves into the fill buffer, two
  cycles after the memory's R, and the line's read targets are served from
  there.
- Compressed storage: the dictionary-and-pattern line code of
  `doc/interface.rst` (Line compression), one compressor per bank taking one
  line every two cycles, decompressors for read hits, extractions and dirty
  victims, 64, 32 and 16 B classes with slot-wise macro enables, zero lines in
  the tag, placement over every way and slot with the summed keep-value scorer
  and SRRIP aging, eviction of up to four lines from one way, and extraction
  and refill of a compressed or zero line on a write. `CTRL.COMP_MODE` 1 turns
  compression off and `CTRL.ZERO_EN` turns zero detection off.
- Two AXI4 master ports with a victim buffer, a write-back hazard table,
  compressed victims decompressed in the order of their data, and the poison
  flag on `m_axi_wuser`.
- Error handling as specified: corrected and uncorrectable tag and data errors,
  poison and scrub operations that find their line through the failing
  operation's own error record (extraction reads included), internal
  operation queues with a place held for every operation before admission,
  memory read and write errors, the error log, error injection and the
  interrupt. A poisoned line stays poisoned through partial writes until a
  full-line write, a fill or its eviction.
- A signature predictor per bank (`hl_pred`) that replays a greedy
  compressed Belady over sampled sets and gives the insertion and promotion
  RRPV of every fill and hit, and set dueling per bank (`hl_pwr`) that turns
  compression off for the followers when it does not win. `CTRL.COMP_MODE`
  forces compression on or off and `CTRL.PRED_EN` turns the predictor off.
- Maintenance commands: clean, invalidate and clean-and-invalidate by address
  range or by set and way, under traffic, completing only when memory holds
  every cleaned line, with the `MNT_DONE` interrupt.
- Way power-down and power-up (`PWR_CTRL`): the ways leave the allocation
  masks, every set is cleaned and invalidated, and their tag and data RAMs
  are put to sleep once the operations decided before the sweep ended have
  reached them, within 64 cycles of the sweep under any load. Power-up waits
  the RAMs' wake-up time and clears their tags before they return. The RAM models lose every word in sleep.
  Partition masks can change under traffic.
- Clock-gate enables for idle compressors, decompressors and predictors,
  through the clock-gate wrapper.
- The APB register map of `doc/interface.rst` and the C header
  `include/hl_regs.h`, except the prefetcher's registers (`PF_CTRL`,
  `PF_LIMIT` and the prefetch counters), which the register block does not
  have yet (Known issues).

## Release 1.0

Release 1.0 contains the features listed under Features that work, at the
size of the customer's requirements: four banks of 1,024 sets by 16 ways with
32 MSHRs each, four 256-bit slave ports and two 512-bit master ports on one
clock, synthesized against a period of 1,875 ps. No data corruption is known.
Compressed victims take the write-back unit's decompressor in the order of
their data, and ports promoted at a bank share its round robin whatever their
AxQOS. Since release 1.0 every admission source of a bank has a wait limit,
so a stream that makes a bank admit a hit to one set in every cycle no longer
holds that set's fills, and the time a bank takes to answer is stated in
cycles. One wait is bounded only by the memory: the head of the decompressor
order holds the compressed victims behind it for the write round trip of an
older write of its line. The MSHR unit's memory-read outputs now come from
registers, and the placement and decision stages of the tag pipeline's two
ways are one module (`hl_tag_place`). The superblock prefetcher, the first
item of the later work, is specified, and its unit `hl_pf` is built and
tested alone but not yet part of the banks. All of these are under Known
issues.

The table gives every target of the requirements with its figure from
Measured results, where the size and commit of each run are stated, and the
make target that measured it.

| Figure | Target | Measured | Make target | Result |
| --- | --- | --- | --- | --- |
| Unloaded uncompressed read hit, AR to first R beat | at most 14 cycles | 14 cycles | `make test-top_hit_latency` | met |
| Unloaded compressed read hit, cycles beyond the uncompressed hit | at most 9 | 8 (22 cycles from AR) | `make test-top_cmp_hit_latency` | met |
| Decompressor latency | at most 9 cycles | 8 cycles | `make test-cmp_unit` | met |
| Compressor rate per bank | one line every two cycles | 0.500 lines per cycle | `make test-cmp_unit` | met |
| Data macros enabled per read hit on the 30/40/20/10 mix | at most 2.5 | 2.277, and 2.237 on successive half-cache buffers (918e5d9) | `make test-top_hit_macros`, `make buffers-2mib` | met |
| Accesses until dueling turns compression off, all-incompressible traffic | at most 65,536 | 32,780 (918e5d9) | `make dueling-incompressible` | met |
| Hits on that traffic against plain SRRIP | at or above | 40.00% against 40.00% (918e5d9) | `make dueling-incompressible` | met, a tie |
| Four ports reading bank-spread hits, R cycles busy | at least 90% at the default parameters | 100% at 16 sets, 4 ways and 4 MSHRs, not run at the default parameters | `make test-top_hit_bw` | met at 16 sets |
| Mean hit-rate gain of compression over the sixteen workloads | at least 4 points | 27.40 points, no workload below 0 (2f75077) | `make workloads` | met |
| Hardware hits per set against the superblock-homogeneous optimal | at most the optimal | at most the optimal in all 68 sets, mode 0 only, on a design before 918e5d9 | `make milp` | met on the earlier design, not run again |
| Miss bandwidth of the master ports, 64-cycle memory | 128 B per cycle | 91.9 B per cycle, 114.6 with a 32-cycle memory | `make test-top_miss_bw`, `make test-top_miss_bw_32` | missed |
| Full-size synthesis at the slow corner | no negative slack at 1,875 ps | whole-block estimate 118 ps short (6.3%), worst path of each module's estimate +1.3 ps or more, netlist report before buffering -411.0 ps (a6615b6) | `make synth` | missed in the estimate |
| Layout with every net routed, no DRC violation and no negative setup or hold slack at WC and BC | every unit, whole or at a reduced size | 21 units pass at full or reduced size, `hl_mshr` among them at 61,860 cells from synthesis, and the prefetcher unit `hl_pf` alone. `hl_top` and the bank's own logic between its units are not laid out | `make pnr-UNIT` | met for every unit, the block not laid out whole |
| Routed netlist equal to its RTL | every unit laid out | proven for the 21 units, for eleven with the unknown constants of their RTL left free | `make pnr-UNIT` | met |
| Synthesized netlist from unknown state, and one top-level test | control outputs known after reset, test passes | both at 2 sets, 4 ways, 2 MSHRs, with every valid, ready, `s_apb_pready` and `irq` low in every cycle of reset (a6615b6) | `make gate` | met at the reduced size |
| Line and branch coverage with the test plan's cover points | 90% each, every bin | 99.5% and 98.4%, 133 of 133 bins, the same at any number of cores (4eb4c09, two cores) | `make coverage` | met |
| Planted faults | every survivor killed by a new test or proven, at most two waived | 107 rows: 72 killed, 16 proven, 1 waived (M102), 13 whose line is gone, 5 that do not build | `make mutants` | met |
| Properties 1 to 5 at 2 sets, 4 ways and 2 MSHRs | proved, or bounded at a stated depth | 3 and 4 proved by induction, 1 and 2 bounded at depth 16 (18 in `make formal-deep`), 5 bounded at depth 8 with the steps of its response bound at depth 19 and the bound itself not reached, the bound now a number once the master ports drain and checked in every top-level test | `make formal` | 3 and 4 proved, 1, 2 and 5 bounded |
| CI time on eight cores | an aim of half an hour | 14 min 52 s for `make lint test elab coverage formal mutants` (5c07984, other jobs running), and `.ci/run` on two cores 30 min 43 s (d9374a3) | `make lint test elab coverage formal mutants` | met |

The missed targets, the targets not measured on this design and the open
verification items are listed under Known issues, each with its reason.

## Measured results

Figures are printed on `MEASURE` lines by the named make targets, at 16 sets,
4 ways and 4 MSHRs per bank unless the target says otherwise (the bandwidth
runs use 32 MSHRs).

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unloaded uncompressed read hit, AR to first R beat | at most 14 cycles | 14 cycles | `make test-top_hit_latency` |
| Unloaded compressed read hit, AR to first R beat | at most 23 cycles | 22 cycles (32 B and 16 B), zero line 14 | `make test-top_cmp_hit_latency` |
| Data macros enabled per read hit on the 30/40/20/10 mix | at most 2.5 | 2.277 (2.195 from the classes of the lines hit) | `make test-top_hit_macros` |
| Compressor rate, lines back to back | one line every two cycles | 0.500 lines per cycle | `make test-cmp_unit` |
| Decompressor latency | at most 9 cycles | 8 cycles | `make test-cmp_unit` |
| Four ports reading bank-spread hits, R cycles busy | at least 90% | 100% | `make test-top_hit_bw` |
| Hits per cycle per bank with 28 of 32 MSHRs held by misses | 1.0 | 1.000 | `make test-top_hit_under_miss` |
| Miss bandwidth, 64-cycle memory | 128 B per cycle | 91.9 B per cycle | `make test-top_miss_bw` |
| Miss bandwidth, 32-cycle memory | 128 B per cycle | 114.6 B per cycle | `make test-top_miss_bw_32` |
| Miss bandwidth, 64-cycle memory, a quarter of the evicted lines dirty | 128 B per cycle | 74.5 B per cycle of reads and 18.8 of write-backs | `make test-top_miss_bw_dirty` |
| Mixed AxQOS on four ports, QoS 0 port under QoS 8 to 15 traffic to one bank, largest share of `T_RM` or `T_WM` taken by a burst | at most 1 | 0.004 (a read of 384 cycles against 99,387 with `L` = 166 and `P` = 4), longest QoS 0 read 427 and write 641 cycles | `make test-top_qos_mix` |
| Fills admitted beside a request of the other set parity, four-port read misses | reported | 73 of 128 fills | `make test-top_fill_pair` |
| Unloaded read miss, slave AR to master AR, and R that frees an MSHR to the next miss's AR | at most 9 cycles each (test limits) | 9 and 9 cycles | `make test-top_mshr_life` |
| Sequential read misses on four ports, fills per cycle per bank | reported | 0.400 | `make test-top_fill_rate` |
| Fills through a loaded compressor, per cycle of bank 0 | reported | 0.486, backlog up to 29 lines | `make test-top_cmp_rate` |
| Reset to `STATUS.INIT_DONE`, 16 sets | at most `NUM_SETS` + 32 cycles | 34 cycles | `make test-top_reset` |
| Mean hit-rate gain of compression over the sixteen workloads, 64 sets, 16 ways, 32 MSHRs | at least 4 points | 27.40 points (mode 0 with the predictor against `COMP_MODE` 1), no workload below 0, on 2f75077, every run's log replayed through the reference model | `make workloads` |
| Accesses until dueling turns compression off in every bank, all-incompressible traffic (a loop over half the cache with a scan), full size | at most 65,536 | 32,780 accesses of all banks, at the second decision of each bank (918e5d9) | `make dueling-incompressible` |
| Hits on that traffic once compression is off, mode 0 with the predictor against plain SRRIP (`PRED_EN` 0, `COMP_MODE` 1) | at or above | 40.00% against 40.00% (918e5d9) | `make dueling-incompressible` |
| The same at 16 sets, 24,576 accesses | at or above | 49.90% against 49.90%, every bank off after 16,395 accesses | `make test-work_incompressible_short` |
| Successive 2 MiB buffers (scaled to half the cache at 64 sets) on the 30/40/20/10 mix | compression stays on, at most 2.5 macros per read hit | every decision on, 2.237 (918e5d9) | `make buffers-2mib` |
| Hardware hits per set against the superblock-homogeneous optimal, 68 sets of the sixteen workloads and the buffers case, 16 sets, 16 ways, 32 MSHRs | at most the optimal | at most the optimal in all 68, equal in 48 | `make milp` |
| Power-down under four-port load, sweep completion to `PWR_DONE`, 8 power-downs | at most 64 cycles | at most 11 cycles | `make test-top_pwr_traffic` |
| Sweep completion to `PWR_DONE` with four macro errors found by a read of the way going down | at most 64 cycles plus one per macro error | at most 23 cycles | `make test-top_pwr_drain_errors` |
| Power-downs with a bank 0 read in the data path at sweep completion, 32 MSHRs | reported | 33 of 40, at most 5 reads | `make test-top_pwr_drain_backlog` |
| Range commands, cycles per superblock per bank, two lines per superblock, 32 MSHRs | reported | clean and clean-and-invalidate 8.56 with the lines clean or absent and 19.4 to 19.6 with them dirty, invalidate 3.88 to 4.50, the same under 0.55 to 0.77 read hits per cycle per bank | `make test-top_mnt_rate` |
| Maintenance operations admitted under full read-hit load while one waits | at least one in eight cycles per bank | one in eight for range operations, 2.3 in eight for set-and-way | `make test-top_mnt_load` |

Full-size synthesis (`make synth`) against the ASAP7 slow corner at 1,875 ps
was run on commit a6615b6, whose RTL gates `s_apb_pready`, `irq` and the
master-port valids with `rst_n` and does not yet instantiate the prefetcher
unit in the banks. It gives 2,556,219 cells, 507,023 of them flip-flops and
14 latches, and 1,580 SRAM macros, in 3.50 mm2, in 4 min 25 s of wall time
with two threads and a peak of 8.2 GiB. The synthesis tool's placement-aware
estimate of the whole block misses the clock by 118 ps (6.3%), on the path
from the tag pipeline's set register (`hl_tag`, `set_reg`) into the aging row
of the operation way's scorer (`hl_repl`, `aged_row_reg`). Its report of the
estimate path by path (`estimate.rpt`), which the README quoted before, lists
only the worst path of each kept module, and its worst is +1.3 ps on the
enable latch of a response unit's decompressor clock gate, with +0.6 ps on a
register path of the slave port's read unit (`hl_port_rd`). The netlist
timing report, taken before any buffering, shows a worst slack of -411.0 ps,
from the pick register of the MSHR unit's move stage (`pick_valid_reg`)
through an unbuffered inverter with a fanout of 38 into a read register of
its write lanes. The same target on 5c07984, run again beside it, gives
2,553,015 cells, a whole-block estimate 56 ps (3.0%) short on the path from
`rst_n` into the tag write queue's `adm_hold_reg`, +4.6 ps in the path report
and -348.8 ps in the netlist report, as in its first run, so the five added
gates moved the mapping of the whole block. The run on ba76c37, before the
wait limits and the shared placement module, gave +1.7 ps in the path report
and -381.9 ps in the netlist report. The estimate figures of the earlier runs
below are not checked against the whole-block summary.

The run before, on commit ae31522, had the move stage's pick register of the MSHR
unit and the registered head of the bank's data-operation queue but not the
wait limit of the port's splitter. It gave 2,541,917 cells, 506,384 of them
flip-flops, and 1,580 SRAM macros, in 3.50 mm2, in about 29 minutes of wall
time with three threads on a shared machine. The synthesis tool's
placement-aware estimate missed the clock by 10.8 ps, from the MSHR unit's
memory-read choice (`read_id_reg`) to its `mem_rd_mshr` output, whose register
then also selected the 32 MSHRs' state for the read's valid. Next come +0.4 ps from
a victim-buffer valid register of the write-back unit to its `wb_busy` output
and +0.5 ps from the fill buffer's line register into its class register. The
data-operation queue's head, at -5.0 ps on 918e5d9, is no longer among them.
The netlist timing report, taken before any buffering, shows a worst slack of
-381.2 ps on the write-back unit's victim-entry search into `tail_reg`, and
-354.4 ps on the aging of the operation way's scorer (`hl_repl`,
`aged_row_reg`). On 918e5d9 the same run gave 2,545,025 cells, an estimate
5.0 ps short on the data-operation queue's head and -347.6 ps in the netlist
report on the fill way's forwarded RRPV row into its scorer. Synthesized
alone, the write-back unit shows -101.6 ps in its netlist report on the
victim-entry search into `line_reg`, and +4 ps in the estimate on its hazard
search into `mem_rd_ready` (`make synth TOP=hl_wb`), against -111.4 ps and
+60 ps before the decompressor queue. The compressor meets the clock
with +373.7 ps (`make synth TOP=hl_cmp`), the decompressor with +503.0 ps
(`make synth TOP=hl_dcmp`), the predictor with +160.7 ps
(`make synth-hl_pred`), the power unit with +267.7 ps (`make synth-hl_pwr`)
and the register block with +101.6 ps (`make synth-hl_csr`), figures taken
before the latest changes to them. The predictor's new charge path was
synthesized alone only for its layout (below).

After that run, the MSHR unit synthesized alone at 32 MSHRs (`make synth TOP=hl_mshr`) showed
-308.4 ps in its netlist report before the change, from `wmask_reg` through
the move stage's choice into `draining_reg`. The move stage now takes a
waiting MSHR from a pick register loaded one cycle ahead, and selects the
byte mask and the next read's line address with AND-OR trees (Harstad-LLC
microarchitecture, Moves). The unit then shows -250.4 ps, from its
`mq_line_addr` input through the MSHR stage's compares into the fill buffer's
`class_reg` and the written-byte RAMs, whose logic the change did not touch,
and no move-stage path is among the 20 worst of the report. The input
carries 375 ps of the constraints' input budget, where in the block it comes
from a register of the tag pipeline. The estimate meets the clock by 0.2 ps,
against 2.7 ps before, on the read-target path of `hl_mshr_tgt` into
`sv_rsp_data`, which did not change.

The MSHR unit's read register now holds its MSHR one-hot beside its number and
forms its valid bit when it is loaded, and whole lines are kept in
`full_reg`, so every `mem_rd_*` output comes straight from a flip-flop
(Harstad-LLC microarchitecture, Memory reads). Synthesized alone at 32 MSHRs
(`make synth TOP=hl_mshr`) the unit then shows -345.0 ps in its netlist
report before buffering and misses the estimate by 55.4 ps, against -250.4 ps
and +0.2 ps before. The paths are the same two, from `mq_line_addr` into the
fill buffer's `class_reg` and from `hl_mshr_tgt` into `sv_rsp_data`, whose RTL
the change did not touch. The same RTL with two operands of one AND swapped
gave -191.2 ps and -23.9 ps, so these unit figures do not measure the change.
In the full-size run of 5c07984 the path report of the estimate has no negative path, while its whole-block estimate is 56 ps short.

Layout (`make pnr-UNIT`) was run unit by unit through the router at the slow
(WC) and fast (BC) corners at 1,875 ps, because the whole block is far past the
40,000 cells at which a layout is split. Units over that size were laid out at
reduced sizes. The register block (`hl_csr`) and the write-back unit
(`hl_wb`), whose `s_apb_pready`, `irq` and master-port valids are gated with
`rst_n`, were laid out from the RTL of 5b999f4, and the prefetcher unit
`hl_pf`, alone at full size from `rtl/hl_pf.f`, from 951f142, one at a time
at a load average of 2 to 6. The units changed by the wait limits of bank
admission (`hl_bank_adm`, `hl_bank_mnt`), the MSHR unit's read register
(`hl_mshr`) and the shared placement module of the tag pipeline (`hl_tag`)
were laid out from the RTL of b2666d0, two at once at a lowered priority at a
load average of 11 to 21. In the layouts of `hl_tag` and `hl_bank_adm` hold is met by under
0.002 ps. Before that, the units changed by the fill way of the tag pipeline, the
shorter MSHR life, the predictor's sampler charge and the set-dueling rule were
laid out from the RTL of 918e5d9. The slave port was laid out again from
509c3e8 after the wait limit of its splitter was added, with the second hold
repair, because the first layout of that RTL missed hold by 134.6 ps at WC.
Four units (`hl_xbar_rsp`, `hl_cmp`, `hl_dcmp`, `hl_data`) were laid out from a955182, and their RTL has not changed since but for four added defines in `hl_defs.vh`. After 918e5d9 the shared queue module
(`hl_bank_mpq`) gained a registered head, which only the bank's data-operation
queue uses, so the queues inside the laid-out units kept their logic. The
bank's data-operation queue (`hl_bank_mpq` at the bank's width of 677 bits, 8
entries and a registered head), the response unit and the whole MSHR unit were
laid out from 2f75077. The response unit keeps its decompressor and is laid
out with a response queue of 4, the fewest entries that take the four pushes
of one cycle, which gives 33,833 cells against 64,644 at full size. The MSHR
unit is laid out at 2 MSHRs, 2 fill entries and 4 targets, the fewest MSHRs
and fill entries that its parameters allow, at 62,045 cells. Each unit routed with no DRC violation and
no negative slack at either corner, and its routed netlist was proven equal to
its RTL. Cells are counted in the routed netlist, and area is that of the
standard cells and macros. Wall time is that of the whole target, from
synthesis to the equivalence proof, with three layouts at once at a lowered
priority on a shared eight-core machine at a load average of 50 to 90, so it
shows the load as much as the unit. It was not recorded for the layouts of
a955182. The data-operation queue and the response unit of 2f75077 ran at
once, the queue on two cores (`PNR_CORES=2`) and the response unit on one
(`PNR_CORES=1`), at a load average of 10 to 75. The MSHR unit gave the same
figures on two cores beside the response unit and again on three with no other layout running, whose time is
given. `doc/verification.rst` (Layout) gives the synthesis cell counts and
the settings.

| Unit | Size | Cells | Macros | Area (um2) | WC setup / hold (ps) | BC setup / hold (ps) | DRC | RTL | Wall time | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `hl_pwr` | full | 7,111 | 0 | 944 | 501.8 / 78.2 | 995.3 / 29.1 | 0 | 918e5d9 | 4 min 50 s | `make pnr-hl_pwr` |
| `hl_xbar_rsp` | full | 30,239 | 0 | 3,428 | 478.9 / 68.1 | 818.3 / 20.2 | 0 | a955182 | not recorded | `make pnr-hl_xbar_rsp` |
| `hl_cmp` | full | 32,237 | 0 | 3,923 | 407.0 / 74.1 | 495.9 / 31.1 | 0 | a955182 | not recorded | `make pnr-hl_cmp` |
| `hl_dcmp` | full | 26,091 | 0 | 3,534 | 296.5 / 73.6 | 445.7 / 29.9 | 0 | a955182 | not recorded | `make pnr-hl_dcmp` |
| `hl_pred` | full | 29,235 | 17 | 26,288 | 77.9 / 76.2 | 340.9 / 24.1 | 0 | 918e5d9 | 17 min 5 s | `make pnr-hl_pred` |
| `hl_repl` | full | 16,105 | 0 | 1,771 | 66.5 / 68.7 | 823.0 / 16.3 | 0 | 918e5d9 | 5 min 30 s | `make pnr-hl_repl` |
| `hl_port` | `ROB_LINES=16 WR_LINES=4` | 52,813 | 9 | 8,448 | 256.3 / 73.6 | 764.5 / 8.5 | 0 | 509c3e8 | 270 s | `make pnr-hl_port` |
| `hl_mshr_fb` | `FILL_ENTRIES=2` | 54,406 | 0 | 6,583 | 212.4 / 69.3 | 419.0 / 23.6 | 0 | 918e5d9 | 18 min 6 s | `make pnr-hl_mshr_fb` |
| `hl_mshr_tgt` | full | 6,722 | 0 | 844 | 156.9 / 76.9 | 835.9 / 32.6 | 0 | 918e5d9 | 7 min 15 s | `make pnr-hl_mshr_tgt` |
| `hl_csr` | full | 14,816 | 0 | 1,837 | 377.3 / 66.6 | 835.1 / 20.2 | 0 | 5b999f4 | 51 s | `make pnr-hl_csr` |
| `hl_tag` | `NUM_SETS=256 NUM_WAYS=4` | 75,701 | 10 | 13,478 | 196.7 / 0.0012 | 844.5 / 0.0012 | 0 | b2666d0 | 3 min 37 s | `make pnr-hl_tag` |
| `hl_data` | `NUM_SETS=256 NUM_WAYS=4` | 70,981 | 16 | 53,252 | 68.3 / 59.8 | 855.2 / 16.4 | 0 | a955182 | not recorded | `make pnr-hl_data` |
| `hl_wb` | `VB_ENTRIES=8 NUM_MSHRS=2` | 92,854 | 18 | 14,731 | 58.9 / 62.6 | 414.0 / 23.7 | 0 | 5b999f4 | 3 min 8 s | `make pnr-hl_wb` |
| `hl_bank_iq` | full | 10,109 | 0 | 1,328 | 354.0 / 70.3 | 755.2 / 19.0 | 0 | 918e5d9 | 6 min 59 s | `make pnr-hl_bank_iq` |
| `hl_bank_mnt` | full | 1,722 | 0 | 204 | 761.8 / 24.6 | 953.4 / 9.2 | 0 | b2666d0 | 39 s | `make pnr-hl_bank_mnt` |
| `hl_bank_adm` | full | 44,091 | 0 | 4,863 | 81.3 / 0.000 | 616.4 / 0.000 | 0 | b2666d0 | 1 min 32 s | `make pnr-hl_bank_adm` |
| `hl_bank_err` | full | 14,834 | 0 | 1,916 | 234.7 / 75.5 | 695.6 / 22.5 | 0 | 918e5d9 | 9 min 41 s | `make pnr-hl_bank_err` |
| `hl_bank_mpq` | `WIDTH=677 DEPTH=8 PUSHES=1 HEAD_REG=1` | 31,111 | 0 | 4,022 | 448.2 / 81.3 | 802.9 / 26.5 | 0 | 2f75077 | 2 min 46 s | `make pnr-hl_bank_mpq` |
| `hl_bank_rsp` | `RSPQ_DEPTH=4` | 52,644 | 0 | 6,695 | 160.2 / 46.3 | 389.9 / 15.0 | 0 | 2f75077 | 16 min 46 s | `make pnr-hl_bank_rsp` |
| `hl_mshr` | `NUM_MSHRS=2 FILL_ENTRIES=2 NUM_TARGETS=4` | 95,471 | 0 | 11,683 | 158.5 / 69.8 | 497.7 / 23.5 | 0 | b2666d0 | 3 min 40 s | `make pnr-hl_mshr` |
| `hl_pf` | full | 27,693 | 0 | 3,449 | 61.6 / 51.9 | 331.9 / 17.4 | 0 | 951f142 | 1 min 19 s | `make pnr-hl_pf` |

Planted faults (`make mutants`): the table holds 107 drawn rows. Of the 89
that still apply, 72 are killed by their tests, 16 survivors are proven
equivalent to the design by SymbiYosys miters (`make mutant-proofs`), M075
among them, and one (M102) is waived with its reason. Thirteen rows are
`line-gone` because their lines left the design (M073 and M074 with the move
of the fill stages into `hl_tag_place`), and five are `no-build` because
their faults did not build when drawn. The prefetcher unit `hl_pf`, which the
banks do not instantiate yet, has 24 rows that build, drawn with seed 43 when
its unit test first passed and run against `pf_unit`, and `hl_tag_place` has
two, drawn with seed 42 (`doc/verification.rst`, Planted faults).

Formal proofs (`make formal`, at 2 sets, 4 ways and 2 MSHRs per bank, scopes
and cuts in `doc/verification.rst`, Formal proofs):

| Property | Scope | Result |
| --- | --- | --- |
| Each line is resident at most once | `hl_tag` with `hl_repl` | bounded, depth 16, induction not closed |
| Every way's lines share one superblock and one class and fit in 64 B | `hl_tag` with `hl_repl` | bounded, depth 16, induction not closed |
| A dirty line leaves through exactly one write-back | `hl_wb` | proved (k-induction, nine helper invariants) |
| No two MSHRs own one line | `hl_mshr` | proved (k-induction) |
| Every request answered once and in order per ID | `hl_port` with a bank stub | bounded, depth 8 |
| Every request answered within the stated bound | `hl_port` with a bank stub | steps of the bound bounded at depth 19, the bound itself not reached |

Cover statements show that the bounded jobs reach what their properties are
about: a placed fill (step 13), a fill of the fill way beside an operation
of the other half (13), a fill that evicts a dirty line (16), three lines in
one 16 B way (17), write-backs with and without the decompressor (5, 14), two
MSHRs of one superblock (3), and two reads and two writes of one ID answered
in order (7, 8). `make formal` fails when a cover is not reached.

## Known issues

| Issue | Reason or state |
| --- | --- |
| Superblock prefetcher not in the banks | The prefetcher is specified (`doc/interface.rst`, Prefetcher and the registers `PF_CTRL`, `PF_LIMIT` and `PF_CNT`; `doc/microarchitecture.rst`, Superblock prefetcher; design review rows PF1 to PF17), and its unit `hl_pf` is built, linted, read by synthesis, laid out alone (`make pnr-hl_pf`) and tested alone in both simulators against a cycle model of the specification (`make test-pf_unit`, `make test-pf_unit_verilator`). In the first cycle with the enable clear that model does not compare the `pfc` records or the `pft` record of a trigger lost in the cycle before. The banks do not instantiate it yet: the register block has none of its registers (reads and writes of their addresses answer `PSLVERR` as before), and the tag pipeline, admission, the MSHR unit, placement, the reference model, the top-level tests and the proofs have no prefetch operation, so the block behaves exactly as before. The reference model holds the prefetcher of one bank (`dv/model/hl_ref_pf.py`), checked by `make test-refmodel_unit` with directed cases and replays of two traces of the unit test (`dv/tests/cases/pf/`), but the top-level replay does not use it yet. None of the prefetcher's goals is measured. The `top_pf_*` tests that the review rows name do not exist yet. |
| Miss bandwidth is 91.9 B per cycle against the target of 128 (`make test-top_miss_bw`) | With a 32-cycle memory it is 114.6 B per cycle (`make test-top_miss_bw_32`), and with a quarter of the evicted lines dirty 74.5 B per cycle of reads and 18.8 of write-backs (`make test-top_miss_bw_dirty`). This was the second attempt. A fill now has its own way into the tag pipeline beside an operation of the other set parity, which admitted 73 of 128 fills beside a request in `make test-top_fill_pair`, but the 32-cycle figure moved only from 113.7 to 113.9, and a bank now uses 0.87 of the two admissions it can take per cycle, so admission was not the limit there. An MSHR is now freed when its line moves into the fill buffer, two cycles after R, and a miss's read is issued from its MSHR stage, which moved the 64-cycle figure from 89.8 to 92.1. The pick register of the move stage changed the three figures from 92.1, 113.9 and 76.1 to 91.9, 114.6 and 74.5, each from one run of the design before and after it. The dirty run lost 2.1 B per cycle at a second seed too (76.8 to 74.7 with `SEED=2`). In that run about two thirds of the memory responses wait for the move stage, because the fill buffer is full, and a probe outside the project counted 15.8 cycles on average from such a response to its move against 14.0 before. The cause was not traced. Admission counts an MSHR from cycle 1 of its request to R + 1, so with a memory latency `L` the 128 MSHRs carry at most 128 x 64 / (L + 8) B per cycle, 113.8 at 64 cycles, and the target of 128 is out of reach at that latency by design (Harstad-LLC microarchitecture, Miss path). In both runs the slave ports hold AR in 78% to 82% of cycles with 24 to 27 bursts open per port and 119 to 134 cycles from AR to the last R, and what holds the port queues at 32 cycles, where the MSHRs average 17 of 32, was not traced. |
| Compression gains little on two scan workloads | In `make workloads` on 2f75077, run to its end, no workload loses hit rate with compression (the sampler charges a reused line the space it takes in a way, and set dueling no longer clears compression on the first epoch without a read hit), but `scan_loop_stride4` gains 0.88 points and `scan_loop_heavy` 2.08. When the leader groups' misses are within the margin and both groups hit, the decision compares only macros per read hit, so a group that hits several times as often can still lose it (`scan_loop_even` on 918e5d9, bank 0: 14 read hits against 2, compression cleared). The promoted-port tie and the decompressor order of the write-back unit came after that run. |
| Workload runs and Verilator | Every long workload run replays its operation log through the reference model, and the 48 replays of `make workloads` on 2f75077 passed. The Verilator forms of the workload short forms run only with `VERILATOR_SCOPE=all` and in `make coverage-all`. `make milp` was last run on a design before 918e5d9 and not again. |
| Compressed optimal checked in mode 0 only | `make milp` and `milp_short` compare the hardware with the superblock-homogeneous optimal on runs with `CTRL` 0x0C alone, at 16 and 4 sets, on the sets with the most accesses and hits of each run. `make milp` took 33 minutes with three jobs at the lowest priority beside a CI run, and `milp_short` 2.5 minutes at 46, above the aims of about 30 and 2 minutes. |
| Both dueling hit-rate comparisons are ties | On the half-cache loop with a scan, mode 0 with the predictor and plain SRRIP each hit every loop access once compression is off (40.00% at the full size, 49.90% at 16 sets), so the check can fail but does not show the predictor doing better. At the full size compression now turns off at the second decision of each bank, because the first pass of the loop gives two epochs without a read hit. |
| Full-size synthesis misses the clock in the estimate | `make synth` on a6615b6 misses the clock by 118 ps (6.3%) in the synthesis tool's placement-aware estimate of the whole block, on the path from the tag pipeline's `set_reg` into the operation way's `aged_row_reg` (`hl_repl`). On 5c07984 the same estimate was 56 ps (3.0%) short on the path from `rst_n` into the tag write queue's `adm_hold_reg`, and the README gave that run as met from the path report of the estimate, which lists one path per kept module and has no negative path in either run (+1.3 ps and +4.6 ps). The five gates that hold `s_apb_pready`, `irq` and the master-port valids low in reset lie on neither path, and the run of 5c07984 repeated beside it gave its own figures exactly, so the move comes from the mapping of the whole block. The path has not been shortened in the RTL. The netlist report before buffering shows -411.0 ps from the MSHR unit's `pick_valid_reg` through an inverter with a fanout of 38, where 5c07984 showed -348.8 ps from a read target's valid register into the bank's response queue. The prefetcher unit `hl_pf` is not part of that run, because the banks do not instantiate it yet. Synthesized alone at 32 MSHRs (`make synth TOP=hl_mshr`) the MSHR unit misses its own estimate by 55.4 ps on the read-target path into `sv_rsp_data`, whose input budget is the constraints' and not the block's, and its figures move by up to about 150 ps with changes that keep the logic. The read arbiter's mask chain (`hl_arb_rr`, a serial OR over 32 requests) is the unit estimate's latest register path, at -3.1 ps. The block has not been laid out whole, so neither figure is a sign-off figure. The reservation counts of admission are still formed in the admission cycle (Admission counts formed in their cycle). |
| Layout covers units, not the block | `hl_top` and the bank's own logic between its units are not laid out, so paths between units are timed only against each unit's port delays. Every other unit is laid out on its own. Eight units were laid out from 918e5d9, the slave port from 509c3e8, four units from a955182, three from 2f75077, five from b2666d0, `hl_csr` and `hl_wb` from 5b999f4 and `hl_pf` from 951f142. `hl_mshr` is laid out whole at its smallest size, which is still 62,045 cells. Its own logic was not moved into a unit of its own, because the unit test `miss_unit`, the formal proof `mshr`, the MSHR checker, the operation log and the planted fault M002 read its registers and wires by name, so such a split would change those tests. `hl_tag` is 52,047 cells, `hl_bank_rsp` 33,833 (with its decompressor), `hl_wb` 45,787 and `hl_data` 40,410 at their reduced sizes, and all but `hl_bank_rsp` are above the 40,000 at which a layout is split. `hl_tag` was not tried at a smaller size. Eleven units pass the equivalence check only with the unknown constants of their RTL left free. The minimum input delay of 0 in the constraints counts against the whole clock tree. `hl_xbar_rsp`, `hl_wb`, `hl_bank_adm`, `hl_repl`, `hl_port` and `hl_mshr` need a second hold repair, and `hl_tag` and `hl_bank_adm` meet hold by under 0.001 ps. The 128 by 64 register files of `hl_tag` and `hl_pred` route cleanly only when they are moved onto the M3 and M5 track grids, and without the move the router left 334 and 392 violations at their pin edges. |
| Netlist checks at the reduced size only | `make gate-synth` and `make gate` were last run on commit a6615b6. The netlist of the whole block at 2 sets, 4 ways and 2 MSHRs (1,888,246 cells, 415,968 of them flip-flops) holds every valid and ready output, `s_apb_pready` and `irq` at 0 in every cycle of reset from unknown state, the first included, leaves reset with every control output known (`make gate-reset`), and passes `top_smoke` with 18,799 bytes of read data checked (`make gate-smoke`). The smoke test leaves out the test groups, and the reference model does not run on the netlist. No other test runs on a netlist, and none at the full size. |
| Formal proofs bounded | Properties 3 and 4 are proved by induction. Properties 1 and 2 are bounded at depth 16 in `make formal`, which reaches the first three fills after reset, a fill of the fill way beside an operation of the other half and the decision of a fill that evicts a dirty line, but not a third line placed in one way (step 17). `make formal-deep`, outside CI, bounds them at depth 18, which reaches the third line, and its cover job reaches a fourth line in one way in step 19, beyond the bounded depth (22 minutes on a loaded machine). Three attempts at their induction did not close. The first two, with thirteen helper invariants over the whole pipeline, did not finish in the 15 to 60 minutes they were given. The third (`make formal-induct`, outside CI) states thirteen invariants about one set chosen by the solver. Its invariants held from reset to depth 16, but the induction step did not finish within 30 minutes, so the target fails (`doc/verification.rst`, Depths). The tag proof starts its reset sweep without the RAM wake-up wait, and its wrapper lists at most four outstanding lines where a bank at that size can hold ten (`doc/verification.rst`, Cuts and assumptions). Property 5 is bounded at depth 8, and the steps of the response bound at depth 19, which is below the bound itself. The wait bound of a compressed victim in the write-back unit is not proved, and `wb_bound` bounds only one of its steps, the decompressor's pass of one line, at depth 24. Two further MSHR rules do not prove by induction and are checked in simulation only. The jobs delete the registers that the proof front end builds for the static locals of two functions, and the cover traces were not replayed in simulation. On a heavily loaded machine a job can reach its time limit. |
| Response bound as specified | The interface states the bound a port gives in `ROB_LINES`, `WR_LINES`, the bank answer time `L` and the longest burst `P` (Latency and bandwidth): `T_R` and `T_W` when every burst has one AxQOS, worked out by reasoning from the port RTL, and `T_RM` and `T_WM` for any mix of AxQOS, which add `QOS_WAIT_LIMIT` and were worked out from the interface alone (`doc/verification.rst`, Formal proofs). Neither is proved. `a_response_bound` checks the one that applies wherever the other conditions hold in a top-level test, with the `L` and `P` seen since the port was last idle. In the simulator runs of every top-level test outside `LONG_TESTS` (`doc/verification.rst`, Simulation) no burst took more than 7.5% of its bound, and none more than 0.4% of the mixed bound, which takes every wait at its worst at once. The long tests and the Verilator forms were not run with the mixed bound. The formal job `port_bound` checks the steps of the one-AxQOS sum at small sizes to depth 19 only, which is below the bound itself, and no formal job checks the mixed bound. The bounds are large (with bursts of two beats `17L + 4195` cycles for a read at the default sizes, `273L + 4443` with mixed AxQOS), because each of the other reorder-buffer lines can stream once, through the round-robin line arbiter, ahead of every line of a burst, and with mixed AxQOS each line can lose its place to `QOS_WAIT_LIMIT` lines of the other direction. `L` is now stated in cycles from the wait limits, `L` = 165,307 + 21`M` + 1,916`V` at the default sizes, where `M` and `V` are the memory's read and write-back times and hold once the master ports drain, so `T_R` is 84,952,572 + 10,773`M` + 982,908`V` cycles (Latency and bandwidth). It leaves out poison and scrub operations after errors, maintenance operations taken during a wait and the drain of a way power-down (design review P11). `a_response_bound_stated` and `a_answer_bound` of `hl_port_order_chk` check the stated `L` in every top-level test, with `M` and `V` measured in the run (the measured `V` counts dirty victims only and the measured `M` leaves out extraction reads, so it can be smaller than the stated one), and leave out any burst or line that meets a poison, scrub or maintenance operation or a stalled R, B or W channel. In the simulator runs of the top-level tests outside `LONG_TESTS` on the first form of the bound the worst line answer was 6.6% of it. The bound is so large that these checks are weak. The one-AxQOS step needs a bank queue of at least two entries, which the microarchitecture gives (four), and both bounds take from the port RTL at most three bursts ahead of a burst in its acceptance queue, which neither the interface nor the microarchitecture states. |
| Coverage and cover bins | `make coverage` in CI merges the Verilator runs of `make test`, which are the same 22 top-level and 14 unit forms at any number of jobs, chosen so that together they hit every cover bin of the test plan. It fails when a bin is never hit unless `dv/coverage/hl_cov_unreachable.tsv` lists it with its reason (the list is empty). Two bins are hit only a few times (`cg_commands.cp_range_mask.within_64` once and `cg_fill.cp_victims.three` twice), so a timing change in their tests can leave them unhit, which `make coverage` then reports. With eight cores CI now runs 22 top-level Verilator forms instead of 112, so the Verilator assertions of the other forms run only in the simulator in CI, and eight-core coverage falls from 99.7% and 99.1% to the figures above. `make coverage-all`, which merges every Verilator form, was last run on the release 1.0 design (99.7%, 99.1%, 130 of 133 bins before the shared cover instances). |
| Verilator forms | `make test` runs the 22 top-level forms of `TOP_VERILATOR_CI` at any number of jobs, and every form with `VERILATOR_SCOPE=all`. In a run of every form of `make test VERILATOR_SCOPE=all TEST_SET=all` on 918e5d9, all 135 top-level and unit forms ran to their end. 134 passed, and `top_mshr_error_full_write_verilator` failed in the reference model, which the failed-read rule of this release has since brought to the RTL's outcome. That test, `top_mshr_error_empty_mask`, and the newer `top_mshr_error_empty_mask_write` and `top_pwr_mask_race` passed in Verilator on the merged design, and `top_qos_split` runs in Verilator only with `VERILATOR_SCOPE=all`. The simulator forms of that run were not run, so no form was compared with its simulator run. |
| Maintenance admission share | The rule of one operation in eight cycles counts only cycles in which the operation is admissible. Poison and scrub operations outrank it, an operation short of victim-buffer credits or queue room waits, and `top_mnt_load` measures the share under read-hit load only. A clear reserves four victim-buffer credits and a data operation it never uses. |
| Maintenance checks | Memory is compared with the shadow at completion for range commands, set-and-way commands on every way and power-down of every way. An invalidate with traffic to its scope (`top_err_inv_range`, `top_err_inv_set_way`) is checked by settling the scope from reads after completion and comparing with the reference model, and the reads made while it runs are checked only against every value their bytes have held. A record with `result=tag_error` does not say whether the operation was by range or by set and way, so the model accepts either outcome. A range operation loses the lines of its superblock held in a way with an uncorrectable tag error. |
| RAM wake-up time | The 16 cycles (`HL_RAM_WAKE_CYCLES`) are the model's figure, because the ASAP7 macros have no sleep pin and state no wake-up time. The wrappers and the power unit take the same define, and nothing checks that they agree. In Verilator the lost words are a seeded pattern, and reads of them are not checked. |
| Internal operation queues under tag errors | Reads, fills and maintenance operations wait once the tag scrub queue holds three entries, and tag scrubs go before poison operations. Neither the wait nor its cost in throughput is measured. |
| Power-down bound and data errors | `a_drain_bound` allows one cycle per data macro error that a bank reports from the first drain cycle (the most of any bank), and counts the errors of later operations too, so it is looser than the interface's `C + 64 + E` in that case. In `top_pwr_drain_errors` the error is found at least 9 cycles before the sweep completes, because a waiting sweep operation holds the reads of its set, so the allowance was never needed in a run. |
| Victims leave the write-back unit one compressed line at a time | `hl_wb` has one decompressor per bank pair, so a fill that evicts several compressed dirty lines sends them one after another, and each holds the decompressor for 10 cycles after its issue. The write-back rate with compressed victims is not measured. Compressed victims take the decompressor in the order of their data, and with the master port ready a victim's AW leaves at most `30 * VB_ENTRIES + 1` cycles (481 at the full size) after its data, plus the wait for any older write of a line in that order (`doc/microarchitecture.rst`, Victims). That bound is checked in simulation by `hl_wb_chk` in every top-level test, but not proved, because a bounded proof would have to run deeper than the bound. In `make test-top_cmp_victim_order` 24 compressed victims of six fills waited up to 239 cycles against the checker's limit of 469 for the issue. A head of that order that waits for the B of an older write of its line holds every compressed victim of the bank pair behind it for that round trip, and the checker does not time the wait then (design review W1 to W3, where the derivation of the bound is also questioned: counted from s + 11 it would be 512 cycles). |
| One double-bit error poisons every victim of a fill | A victim read that finds an uncorrectable error in any macro it enables marks all the lines it reads as poisoned in the write-back. |
| Narrow memory mix | Of the 256 combinations of line kinds in a superblock, the memory contents mix gives 52, with at most two 16 B lines and one zero line, so tests build full 16 B ways with full-line writes. |
| Aging follows evictions only | A set ages only when a fill evicts, and adds nothing while any of its lines is at RRPV 7, so a way of four recently hit lines stays resident while cheaper candidates exist. This follows from the placement rules, and the model agrees. |
| AxQOS under saturation | A port that has waited `QOS_WAIT_LIMIT` cycles at a bank is promoted, and promoted ports now share the bank's round robin whatever their AxQOS. Ranked by AxQOS, as before, they let three QoS 15 miss streams hold a QoS 0 miss for 5,092 cycles at 2 MSHRs, against 332 with the tie (`make test-top_qos_promoted`, test limit 1,116). In a bank whose MSHRs are full every port with a backlog is promoted, so AxQOS then has no effect there. A promoted port that is held now holds every port grant of its bank, and `make test-top_qos_promoted_held` saw at most 2 grants to other ports after promotion (limit 3) with a worst wait of 286 cycles against `W_P` = 14,634 at 2 MSHRs, where the design before the change let 4 grants pass (design review P3 and P5). |
| Admission wait limits derived, not proved | Every admission source of a bank has a wait limit (microarchitecture, Wait limits), and a fill is admitted within `W_F` = 372 + 5`V` cycles of its offer. `make test-top_set_stream_fill` makes bank 0 admit an operation on one set in every cycle (92 consecutive cycles while the miss waited), and its fill was admitted 94 cycles after the miss against the stated 770 at that size. `make test-top_set_stream_fill_write` does the same with write hits and reads every written line back (fill after 96 cycles). Both failed on the design before the limits (fill after 818 and 822 cycles). The limits are derived by reading and asserted in `hl_bank_chk` in every top-level test, not proved. The checker leaves out the cycles without victim-buffer credit, MSHR or read target instead of bounding them by `M` and `V`, and its port bound is the full-size figure at every size (design review P12, P14). No test serves 64 read targets of one bank, holds a promoted port on a four-pass range clean, or keeps the room away from a waiting maintenance operation (rows A1, A4, P9). An urgent maintenance operation that lacks only victim-buffer credit still holds the port requests of its bank, and a promoted port that is held stops every grant of its bank until its hold ends (rows P13, P15). |
| Hits under misses at the target exactly | `make test-top_hit_under_miss` measures 1.000 hits per cycle per bank against a target of 1.0, so one lost cycle fails it. A hit that follows an operation on its own set keeps its MSHR reservation until its decision. |
| Error injection under traffic | In `top_err_random_1` to `_3` each injection is armed while its bank takes no request, and its first read is made while its set and the sets of earlier uncorrectable data errors take none, so that the log entry can be checked. Other banks keep their four-port load. Reads of a superblock with an uncorrectable data error may answer SLVERR on any of its four lines, because the testbench does not know the ways. The model checks the poison of such a line only when the line is refilled. `top_err_load` arms sixteen injections under four-port load with no bank or set held, and the model finds the write that took each flip from the errors, scrubs and poison operations that follow. It allows SLVERR anywhere in a bank after an uncorrectable injection there, leaves reads of a bank unchecked for 1,500 cycles after an uncorrectable tag injection, checks the error log by type, set, way and macro but not its order, and does not see the banks' queues. Its `+seed` plusarg does not change the run in the simulator, where only the simulator seed (`SEED` of make) picks the sequence. Of simulator seeds 2 to 7, seed 3 failed in the model at a data scrub that no located fault owed, because two read hits of a line found its corrected injection before the scrubs of the first had rewritten it, and the model had removed the fault at the first read. The model now keeps a corrected macro in error until its scrub passes, and `top_err_load_2` runs seed 3 in `LONG_TESTS`. Both runs pass in the simulator (`make test-top_err_load`, `make test-top_err_load_2`), and the Verilator form of `top_err_load_2`, whose sequence differs, was not run (`doc/verification.rst`, Errors). In the run of `top_err_load` no poisoned line was refilled, and at seed 4, outside the suite, one was. An earlier failure of the same kind, with one more static process in the testbench, was not run again, so its cause is not confirmed. A maintenance write-back still removes a corrected fault in the model, although the macro keeps its error while the line stays resident. |
| Planted fault waived | M102 of the prefetcher unit shifts ones in place of zeros into the emptied slot of the candidate register. That slot is never processed, and it reaches only data outputs whose valid bits are low, so the row is equivalent by reading. Every engine of `dv/mutants/miter.py` compares every output of its module, so none can prove it, and a miter that compares those outputs only under their valid bits was not written. It is waived, the first of the two waivers the requirements allow (`dv/mutants/waivers.tsv`). M075 is now proven by a step engine that keeps the RAM words as registers shared by both copies, over the fill way and the RRPV arrays, under two admission rules (`make mutant-proof-M075`, 54 s). |
| Predictor limits | The 16-bit partial tag lets lines that differ only in higher tag bits share a history entry, `CTRL.PRED_EN` must change only while the banks are idle, and traffic concentrated on one sampled set is held at admission while the sample queue is full. The dueling tests run with `PRED_EN` clear, so the predictor and dueling together are covered by `top_pred_modes`, `top_pred_reset` and the random runs only. The sampler rate is checked at 16 sets only. |
| Reference model limits | The model does not check read data, response codes or latency, and checks the error counters only where a test logs an `errcnt` record (the `top_err_random_*` and `top_err_load*` tests). The scoreboard checks read data and responses. The testbench logs a register write when its APB task returns, a few cycles after the register changed, so tests change `CTRL` and `SIG_SRC` only while no request is in flight. A missing counter write is found 256 cycles after its sample, and writes still queued at the end of a log are counted, not failed, except in `top_pred_sample_queue`. Whether a miss after an MSHR that leaves without a fill joined it or took a new MSHR is read from the `join` field of the log, which the logger bound into the MSHR stage adds. A log without that field keeps both outcomes after the memory read, and the model then accepts a fill that matches either miss. A miss logged before the R handshake of its line's memory read must join. |
| Admission counts formed in their cycle | Port-request holds are registered one cycle ahead from each bank queue's head, second entry and entering line, but the reservation counts (response places, MSHRs, read targets, error records, data operations, internal-queue places) are still formed in the admission cycle. Registering them exactly needs next-cycle values from the response, MSHR, error and internal-queue units, and a cautious form could cost admission cycles while `top_hit_under_miss` is exactly at its target. The registered holds are cautious in two cases, a fill-buffer entry that leaves after its write-back and a non-read in cycle 4 that makes no tag write, each holding for one extra cycle, and that cost is not measured. The entering-line view runs from a port's burst splitter through `hl_top` into the bank's next-cycle compares and is timed only within each unit. |
| Error injection with a cancelled late write | `data_unit` never arms an injection while a late write is cancelled by an uncorrectable error in the same cycle, so the rule that the flip then goes to a later write is checked by reading only. |
| Poison in the reference model | A poison record poisons every line of its set and way that waits for it. A line placed by a fill between two failing reads of one way and extracted between their two poison records would wrongly be expected to refill poisoned. No test makes that case. |
| Backlog at power-down judged from the log and ports | `top_pwr_drain_backlog` counts a bank 0 read as in the data path at sweep completion from its log record and its first R beat, and cannot tell a wait in the data path from one in the response path. It runs with 32 MSHRs, because at 4 no power-down had such a read. In its run 33 of 40 power-downs had one, none of them a read of the way going down (`make test-top_pwr_drain_backlog`). |
| Fill way checks | The tag unit test does not drive the fill way, which is covered by the top-level tests, the reference model, the operation-log check of `hl_oplog_pairs.py` and the bounded tag proof. `top_fill_mnt_slot` checks that a range command completes with correct data under four-port misses but does not measure the one-in-eight maintenance share beside the fill way, and `top_mshr_wb_same_line` cannot make two write-backs of one line in flight, so it can only catch a second AW before the first B. |
| A full-line write to a line whose memory read failed | The interface (Misses to one line) now gives the rule of the RTL. A write that joins an MSHR whose memory read has failed, before the MSHR has left, makes the line a dirty poisoned fill, and for a miss that passes the tag pipeline after the R handshake, joining or taking a new MSHR is free. The reference model follows that rule, so `top_mshr_error_full_write` passes and is no longer in `KNOWN_FAIL` (design review T4). The model cannot see `m_axi_wuser`, so the poisoned write-back of a line whose miss had an empty mask is checked by the testbench alone, in `top_mshr_error_empty_mask` and `top_mshr_error_empty_mask_write` (design review M7). In the simulator run of the second, 5 of 13 full-line writes pushed around the R joined and were written back poisoned, and 8 of 13 partial writes took a new MSHR and read memory again, so both outcomes of the free case occurred. |
| Reset checks of the first cycle | `top_reset` checks every valid and ready output, `s_apb_pready` and `irq` in the first cycle of a reset entered in an APB access phase, in both simulators, and `hl_axi_chk` and `hl_apb_chk` assert them low from the first cycle of every reset after the first. The reset at time 0 is checked by those checkers from its second cycle only, because the state before it is unknown; `make gate-reset` checks its first cycle on the netlist. `hl_csr_chk`, bound inside the register block, still checks its PREADY and `irq` one edge after `rst_n` falls. The Verilator forms of `top_reset_traffic`, `top_reset_miss` and `top_mnt_reset` were not run with the tightened checkers, which their simulator forms pass. |
| Recorded sequences | A `+replay` of a recorded sequence repeats the cycles of the recording only with every channel always ready and without memory errors, as `top_mnt_load` runs. |
| CI time | `.ci/run` on a clean clone with an empty HOME and CI=true, limited to two cores (`taskset -c 0,1`), passed on commit d9374a3 in 30 min 43 s (167 passed, 0 failed, with the 22 top-level Verilator forms of `TOP_VERILATOR_CI`; coverage 99.5% of lines and 98.4% of branches with 133 of 133 cover bins; `make formal` with properties 3 and 4 proved and 1, 2 and 5 bounded as listed; planted faults 72 killed, 16 proven, 1 waived, none surviving), within the limit of an hour, while full-size synthesis ran on other cores for part of the time. On eight cores, `make lint test elab coverage formal mutants` passed on 5c07984, before the prefetcher unit joined, in 14 min 52 s (165 passed), because `make test` now runs the same Verilator forms at any number of jobs. The commits after d9374a3 change documents, a line hint of the planted-fault table and the netlist reset testbench of `make gate-reset` (outside CI) only. |
| Test run times | Several maintenance and error tests take 60 to 300 s of CPU each, above the aim of about a minute per test. The longest runs are in `make test-long` (`LONG_TESTS`), outside CI: `top_err_random_2` and `_3`, `top_err_load_2`, `top_err_inv_range`, `top_pwr_drain_backlog`, further seeds of the random runs, `top_fill_rate`, two miss-bandwidth runs and two workload short forms. CI keeps one fixed-seed random run of every feature. |
| Unit sizes and repeated connections | `hl_bank` is about 1,030 lines and `hl_tag` 828, almost all declarations and named connections of their sub-units. The placement and decision stages of both ways of the tag pipeline are one module, `hl_tag_place`, and the duplicate finder now lists 11 runs between `hl_tag.v` and `hl_tag_fill.v` (26 before): the two instances' connection lists, the wires of the decision record, the two connection lists of the operation log module `hl_tag_log` and a six-line valid shift register. Moving `hl_tag_log` into `hl_tag_place` would remove most of the rest, but the tag unit test and the log binding name it by its place in each way. |
| Protocol models | The Murphi models leave out tag and data errors, reset, maintenance, compression and the empty-mask path. Of the prefetcher they contain one queued prefetch, its operation, the mark and its fill, and `make model` runs each model at the prefetch size (3 requests, 1 prefetch) and at the demand size (4 requests), in 3 min 49 s on this design with no error. `hl_pipe.m` has no failed memory read and never evicts a line, so its victim path, aging and the hazard check before a memory read are checked only in `hl_miss.m`, and `hl_miss.m` with 4 requests and a prefetch did not finish in 300 s (`doc/verification.rst`, Protocol models). |
| SRAM macro behaviour | The simulation models hold read data until the next read and return old data on a register-file read of the address being written. The Liberty files do not state either. |

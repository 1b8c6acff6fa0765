# Toliman-BP

Toliman-BP is a real-time soft decoder for concatenated GKP and quantum LDPC
memories, written in SystemVerilog for one 384 MHz clock on ASAP7. An
eight-lane GKP log-likelihood stage feeds two belief-propagation engines, one
per Pauli type, that decode sliding spacetime windows of up to 12 syndrome
rounds and commit Pauli-frame corrections with a per-window latency bound.

```
 s_axis 128b                                                      m_axis 64b
 ─────► tol_ingest ─► tol_gkp_llr ─► tol_window ───────► tol_commit ───────►
        tags, FIFO,   8 LSE lanes,   ring, windows, ▲    frame, masks,
        erasures      noise tables   drain, carry   │    records
                                        │ load      │ readout
                               ┌────────▼───────────┴──┐
                               │ tol_bp_engine X       │  graph, msgmem,
                               │ tol_bp_engine Z       │  cnp, vnp, iterctl,
                               └───────────────────────┘  decimate, osd
 axil 32b ─► tol_csr: registers, counters, swap, interrupt ─────────► o_irq
 axi 64b  ─► tol_csr: table port and CRC, table bus to the noise tables,
             the code tables of both engines and the logical masks
```

The specification is `doc/interface.rst`. The architecture, the design review
table and the verification plan are in `doc/`. The register header for
software is `sw/tol_regs.h`.

The VERSION register reads 0x0001_0000 (1.0), but the release criteria of
1.0 are not yet all met. On the design as committed `make synth` times the
whole design over the unit models with no negative slack (+271.2 ps at SS,
+67.0 ps at FF) and `make gate` passes. Several units have not been laid out
on the current design, and the further random seeds have not been run on it
(known issues). Post-processing on small clusters,
the first item of the later work, is built and tested at the top level
against the model with its quality, proof, coverage, mutant, synthesis and
layout figures, and its release (1.1) waits on release 1.0.

## Features

- CSS codes of up to 1,152 qubits and 576 checks per type, windows of 2 to
  12 rounds and commit depth 1 to W-1, all set at run time with the code
  tables.
- Eight GKP LLR lanes per cycle from 16-bit samples, with per-sample noise
  tables, clamping, and clip and leak erasures. Ancilla samples give the
  soft priors of the measurement-error variables.
- Round-tag tracking that marks missing, late, repeated and out-of-order
  rounds as erased, follows a restarted tag counter and never stops the
  input.
- Two belief-propagation engines (X and Z) with 32 check processors and 64
  edges per cycle each, normalized min-sum or sum-product with the same
  log-sum-exp primitive as the LLR stage, layered or flooding, damping, an
  iteration cap, oscillation detection and decimation restarts.
- Banked message and posterior memory with bank-conflict stalls of bounded
  wait.
- A cycle budget tied to every window's deadline and to the backlog, so a
  window commits its best decision on time and is flagged when it did not
  converge.
- Pauli-frame update, per-window logical-observable flips and one output
  record per window.
- Code, noise and mask tables staged in shadow memory with a CRC check and
  swapped only between windows, drain and flush, and a counter and interrupt
  bit for every fault class.
- AXI4-Stream input (128 bits) and output (64 bits), an AXI4 subordinate
  table port (64 bits), AXI4-Lite registers (32 bits) and one interrupt.
- RAM arrays above 4,096 bits tiled onto the platform's register-file and
  SRAM macros behind the `tol_ram_1r1w` and `tol_ram_1p` wrappers.
- Reads of the noise table in use over the AXI4 port served within
  ceil((N_MAX+M_MAX)/8) = 216 cycles while beats arrive at one per cycle.
- Post-processing on small clusters in each engine, enabled by CFG_ALGO.OSD:
  a check-only sweep, a cluster of up to 64 variables and 128 checks around
  the committed checks that BP left unsatisfied, ordered by reliability,
  Gauss-Jordan elimination over GF(2) and the corrections written as
  best-decision bits, all within the window's cycle budget (section 6.7 of
  the specification). With OSD clear every record is the same as without it.

Every feature of the requirements is built. Of their later-work items,
ordered-statistics post-processing on small clusters is built and tested at
the top level, and its own release criteria are not yet all measured (known
issues). Detector-error-model tables, correlated X and Z decoding,
time-multiplexed patches, window merging and on-chip sigma tracking are not
built.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | the design, one module per file, `tol_top.f` lists the sources; `fakeregfile_*.sv` and `fakeram7_*.sv` are simulation models of the platform macros (`tol_macros.f`) |
| `dv/model/tolmodel/` | bit-exact and float64 reference model, table compiler, stimulus |
| `dv/tb/`, `dv/tests/` | testbenches and the pytest tests that run them |
| `dv/protocol/` | Murphi models of the round-tag rules and the posterior pipeline |
| `dv/mutants/` | mutant table (deliberate test bugs) and its scripts |
| `dv/coverage/` | coverage switch, cover points, exclusions and report |
| `dv/quality/` | decoding-quality run against the engine RTL, the float64 model and the ldpc package's BP+LSD |
| `formal/` | SymbiYosys harnesses, their deliberate faults, known failures and results |
| `syn/` | elaboration, synthesis and timing scripts, SDC, layout flow config (`syn/pnr/`) |
| `doc/` | specification, architecture, design review, verification plan |
| `sw/` | register header |

## Use

The test command is `make lint elab formal test coverage mutants
TOL_COVERAGE=1`, which `.ci/run` runs after installing NumPy, SciPy, galois,
numba, pytest and pytest-xdist with pip. The suite runs once with coverage
builds, and `make coverage` reports the data of that run. The suite starts
first, `make formal`, `make lint` and `make elab` run beside it, and `make
mutants` runs last. Every target runs even after a failure, and the
wall-clock time, processor time and exit status of each are kept in
`build/ci_times.txt`. Verilator, slang, Yosys and SymbiYosys come with the
machine. `JOBS`, `TOL_BUILD_JOBS` and `TOL_HEAVY_BUILDS` set the parallel
tests, the compile jobs of one Verilator build and the large builds at once,
and `.ci/run` sets them from the cores and memory of the machine (section 8 of
`doc/verification.rst`). Each testbench is built once per source digest and
shared by the tests. Its C++ is compiled through ccache, with the cache in
`build/ccache`, and `.ci/run` installs ccache when it is missing
(`TOL_CCACHE=0` builds without it). A suite run prints the time of every test
file and of every testbench build at its end.

CI must finish within 120 minutes, also on a machine with only two cores and
24 GB. `.ci/run` on a clean clone of commit 2d0695e, limited to two cores of
the eight-core machine (`taskset -c 0,1`, which gives `JOBS=2`,
`TOL_BUILD_JOBS=2` and `FORMAL_JOBS=1`) with an empty compiler cache while
other work ran on the other six, passed in 67.0 minutes (4,019 s): `make
lint` 179 s (73 s of processor time), `make elab` 42 s (16 s), `make formal`
1,273 s (587 s) beside the suite, `make test` 2,424 s (4,164 s, 386 passed,
3 skipped), `make coverage` 4 s and `make mutants` 1,589 s (2,381 s, 48
rows). The four longest test files were `test_top_osd` (1,618 s),
`test_top` (774 s), `test_engine` (709 s) and `test_top_collide` (462 s),
and the coverage build of `tb_top` took 657 s. Since then two heavy mutant
rows run at once on two cores, and `make mutants` alone then passed in
1,208 s (2,402 s) under the same conditions (commit 1c6958f). Section 8 of
`doc/verification.rst` gives the build settings behind these figures.

The following targets run outside CI: `make model` (Murphi models, Debian
package `rumur`), `make quality` (Python package `ldpc`), `make soak` (the 2,000-round throughput
run), `make synth` (Yosys, OpenROAD and OpenSTA with the ASAP7 platform of the
OpenROAD flow in `$FLOW_HOME`), `make pnr` (the OpenROAD flow, unit by unit)
and `make gate` (the gate-level run of `tol_top` in Icarus).

## Measured results

The following table gives the figures measured in the runs described below
it and the make target that measured each.

| Figure | Target | Measured | `make` target |
|---|---|---|---|
| LLR error against SciPy float64, 65,536 codes x 32 sigmas | 0.25 | 0.134 worst | `test` (`test_gkp_llr`) |
| Window latency, default table, W 12, C 6, cap 24, layered | 4,608 cycles | up to 3,781 (3,819 with 70 % output backpressure, 4,038 after a corrupt tag) | `test` (`test_top`) |
| Window latency, flooding, sum-product | 4,608 cycles | up to 4,218 | `test` (`test_top`, `test_top_modes`) |
| Window latency, restarts 3 with nothing converging (CFG_ITER.OSC 2) | 4,608 cycles | up to 4,539 | `test` (`test_top_modes::test_restarts`) |
| Window latency, governor with a queued window (DR-09) | 4,608 cycles | up to 4,539 | `test` (`test_top_modes::test_governor_queued`) |
| Worst-case run: restarts 15, nothing converging, corrupt tags, a burst and a drain, output ready | 4,608 cycles | 4,572 at the ports, LATENCY_MAX 4,572 | `test` (`test_top_modes::test_worst_case[0]`) |
| Governor at one round per 384 cycles, sigma 0.36 | no overflow | BACKLOG up to 7, iterations 24 down to 14, no overflow, latency up to 3,756 | `test` (`test_top_modes::test_governor_rate`) |
| Drain split at the edges of section 5.3 (Q - C = 1, 34, 2, 33) | final at C + 1, ordinary at C + 34 | final at C + 1, ordinary at C + 34, no failure | `test` (`test_top::test_drain_split_edges`) |
| Noise table read wait, beats at one per cycle, both types and one type only | 216 cycles (section 9.3) | 216 at most, items at most 2 cycles late | `test` (`test_noise_read`) |
| Soak: 2,000 rounds at one round per 768 cycles, sigma 0.30, default table | no input overflow, every window within 4,608 cycles | 333 records, all equal to the model, no overflow, latency 1,237 to 3,781 cycles over 1,542,681 cycles (10,498 s of simulation) | `soak` |
| Post-processing unit against the model and galois: consistent, inconsistent, rank-deficient, empty, limit, seed-count, weight-8 and random systems, flushes from two cycles before `o_done` to two after it, and a second build at VARS 32 and CHECKS 64 with its own limit, seed-count, consistent, inconsistent, rank-deficient and random systems | every result equal, run within C_osd = 5 VARS + CHECKS + 46 cycles (494 at the package sizes) | 28 of 28 cases equal, longest run 422 cycles from the sweep's end at the package sizes and 227 (of 270) at VARS 32, CHECKS 64 | `test` (`test_osd`) |
| Post-processing decided at the budget edge (now + L_osd = D - TAIL, one cycle before and after), engine level, a corrected run and an inconsistent run of 64 variables | refused before the edge, run at it, last best-bit write and window done by D - TAIL, every result equal to the model | 2 of 2 pass. At the edge the inconsistent run took 535 cycles from the decision to the done of the window, I + P + S + 333 with I + P + S = 202, and ended 161 cycles before the limit | `test` (`test_budget::test_osd_at_budget_edge`) |
| Worst-case run with post-processing on, default configuration | 4,608 cycles | up to 4,014, iterations per window 21, 14, 5, 21, 24 and 24 in both types | `test` (`test_top_osd::test_worst_case`) |
| Top-level post-processing against the model, both schedules, restarts, limits, erased rounds, drain, flush and swap, column weight 9 | every record equal, every corrected window's committed detectors satisfied (galois) | 14 of 14 pass, and the 2 cases of `test_top_osd_edges` (runs of two iterations, column words read back) pass | `test` (`test_top_osd`) |
| Window starts behind load beats that meet on one bank: a weight-8 column block beside the default code in both schedules and with backpressure, one check per group, the largest code with 18 checks of a beat on one bank, OSD set with rounds back to back | every record equal, latency within 4,608 cycles at the default configuration | 5 of 5 pass | `test` (`test_top_loads`) |
| Host reads of the active row, check map and layer tables of both types after a window, with no window in decode, then a drain | every read answered with the image's word (section 9.3) | 6 of 6 answered OKAY with the image's words, 2 records | `test` (`test_top::test_tables_after_window`) |
| Iteration admitted exactly at D - T - I - P, layered, flooding and a drain's final window of 9 rounds, with the window's tail T = TAIL + 2 ceil(N/64) (R - C) | last write by D - T, the same iteration refused one cycle earlier, next iteration refused | pass in all three, with T 160, 160 and 178 and P 45 | `test` (`test_budget::test_iteration_at_budget_edge`) |
| Window stopped by the budget, with the output ready: an ordinary window, a drain's final window of 9 rounds and one of 12 rounds | 4,608 cycles | 4,482, 4,573 and 4,517 | `test` (`test_top_budget::test_tail_at_budget_stop`) |
| A swap to W 4, C 2 pending while window 0 at W 12, C 6 is stopped by the budget, output ready | 4,608 cycles for every window | 3,993, 4,228 and 4,365 | `test` (`test_top_budget::test_swap_to_smaller_window`) |
| Rounds 12 to 35 at 60-cycle spacing after a drain's final window of rounds 0 to 11 | only round 35 overflows, ring head at round 11 before round 12 | round 35 only, OVERFLOW 1 | `test` (`test_top_random::test_overflow_after_final`) |
| Code with eight columns in no check beside the default code, with OSD and with restarts | every record equal, every committed decision of those columns the sign of its prior | 2 of 2 pass, 480 decisions of those columns, 179 of them from negative priors | `test` (`test_top_osd::test_empty_columns`) |
| Requests that meet: a swap beside a window start at one-cycle steps in four load states, DRAIN with FLUSH and the DRAIN bit, a flush from 3 cycles before to 3 after a record's first beat (also with the output stalled), a table beat beside SWAP and CRC_CLEAR, the read delay of a count, the tables written again right after a refused swap | the one outcome of sections 5.3, 8.1, 9.5, 11.2 and 11.3 | 19 of 19 pass | `test` (`test_top_collide`) |
| Random runs, each seed drawing a code, W, C, schedule, check update, cap, restarts (0 to 15), OSD, governor, ingest settings, noise level, stream faults, gaps, bursts, backpressure up to 90 % and host events at random times (drain, flush, swap, a change of code, noise table, W and C in one swap under FLUSH, refused swaps, swaps of the check update, schedule and OSD, a drain and a flush under backpressure, register, counter and table reads, clears, CRC_CLEAR) | every record and compared read equal, every planned swap with its planned outcome, windows of the bounded configuration with the output ready within 4,608 cycles, LATENCY_MAX within the measured range | CI seeds 4, 5, 7 and 31 pass. With `TOL_LONG=1`, on commit 65d2cd1, long seeds 1016 to 1022, 1024 to 1029, 1031, 1033, 1034 and 1037 to 1047 and bounded seeds 2008 to 2015 and 2028 to 2040 passed except long seed 1046, a draw collision that passes on the guarded draw. On commit 53966ab, with the SWAP guard and the width functions of `tol_pkg`, bounded seeds 2041 to 2064 passed except 2043, whose final window left 4,628 cycles as seed 2017 did and which passes after the budget change. On commit a89bf64, with the budget change, bounded seeds 2065 to 2077 and long seeds 1064 to 1086 passed except long seed 1067, whose model held a window that the design rightly abandoned (row C-32 of the design review). On the port-decided swap and flush model, long seeds 1000 to 1015 and bounded seeds 2000 to 2007 passed, bounded seed 2000 after the guard for windows whose last round closes without a beat. Seeds 1000 and 2017, formerly known issues, pass. The seeds were not run again on the design as committed, and long seeds 1087 to 1163 were not run | `test` (`test_top_random`), long seeds with `TOL_LONG=1` |
| Engine cycles for 24 layered iterations, start to done | | 3,520 (144-cycle iterations, 0 dependency stalls) | `test` (`test_engine`) |
| Proofs and deliberate proof faults | all as expected | 62 proof and cover tasks pass (the cycle budget with L_osd, the write phase and the final window's tail among them), 36 of 36 faults caught. In the CI run below `iterctl.settle_osd` passed the former time-out of 900 s, and it passed in 485 s in a run of `tol_iterctl`'s tasks | `formal` |
| Line and branch coverage of `rtl/` over the whole suite, cover points of the plan | 90 % each, every point hit | 98.7 % of lines, 96.9 % of branches, 70 of 70 points | `coverage` (data of `test` with `TOL_COVERAGE=1`) |
| Line and branch coverage of `tol_osd*.sv`, OSD cover points | 90 % each, every point hit | 100.0 % of lines (533 of 533), 100.0 % of branches (159 of 159), 17 of 17 OSD points | `coverage` (data of `test` with `TOL_COVERAGE=1`) |
| Mutants (deliberate test bugs) | every row killed, at most 2 waived | 52 rows. M01 to M33: 31 killed in the CI run below, M05 proved equivalent by eqy. M34 to M49 on the post-processing lines: 14 killed (M44 and M47 by `test_top_osd_edges`), M49 proved equivalent by eqy, M38 waived. M50 to M53 on the cycle budget's new terms: 4 killed. In the CI run below 49 killed, 2 proved equivalent and 1 waived | `mutants` |
| Protocol models | all as expected | 16 of 16 runs as expected, longest 91 s | `model` |
| Noise point with OSD enabled, float64 model failing 1 % of windows, 4,000 windows at each of sigma 0.284, 0.290 and 0.296 | | sigma 0.2937 (0.10, 0.55 and 1.45 %), 0.294 taken | `quality` (`--search`) |
| Engine RTL with OSD enabled against the bit-exact model, the 1,000 engine windows of the first 500 sweep windows at sigma 0.294 | every record equal | 1,000 of 1,000 equal with their OSD fields on an earlier design (commit 423d119), in three runs over sweep windows 0 to 149, 150 to 349 and 350 to 499, 688 to 4,080 cycles, no stall, OSD run in 813 windows and correcting 128 | `quality` (`--part rtl`, `--rtl-from`) |
| Bit-exact vs float64 model failure rate with OSD enabled, 20,000 windows at sigma 0.294 | 1.25 | 1.081 (268 and 248 failures, float64 1.24 %), model against model only | `quality` (`--part sweep`) |
| Failure rates with OSD clear on the same 20,000 windows, bit-exact and float64 | | 1.79 % and 1.63 % (357 and 325 failures) | `quality` (`--part beside`) |
| Failure rate of the ldpc package's BpLsdDecoder (2.4.1) on the same 20,000 windows | | 0.21 % (42 failures) | `quality` (`--part ldpc`) |
| Engine RTL with OSD clear against the bit-exact model, the 1,000 engine windows of the first 500 sweep windows at sigma 0.29, design before post-processing | every record equal | 1,000 of 1,000 equal, 688 to 3,520 cycles, no stall, 7,447 s | `quality` (`--osd 0 --part rtl`) |
| Bit-exact vs float64 model failure rate with OSD clear, 20,000 windows at sigma 0.29, design before post-processing | 1.25 | 1.192 (236 and 198 failures), model against model only | `quality` (`--osd 0 --part sweep`) |
| Layout of `tol_crc32` at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 1,821 nets unrouted, 0 DRC, setup +1,343.3 ps WC and +1,601.0 ps BC, hold +115.0 ps WC and +55.1 ps BC, 1,649 cells, 248 um2 at 42 % | `pnr` |
| Layout of `tol_iterctl` at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 8,614 nets unrouted, 0 DRC, setup +251.8 ps WC and +694.4 ps BC, hold +30.8 ps WC and +27.2 ps BC, 8,094 cells, 1,149 um2 at 43 % | `pnr` |
| Layout of `tol_decimate` at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 14,455 nets unrouted, 0 DRC, setup +205.5 ps WC and +1,112.7 ps BC, hold +31.0 ps WC and +31.8 ps BC, 12,276 cells, 1,464 um2 at 43 % | `pnr` |
| Layout of `tol_csr` at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 17,133 nets unrouted, 0 DRC, setup +474.4 ps WC and +848.0 ps BC, hold +62.2 ps WC and +42.8 ps BC, 16,270 cells, 2,281 um2 at 42 % | `pnr` |
| Layout of `tol_ingest` at 2,604 ps, hold repaired to a 20 ps margin | every net routed, 0 DRC, no negative slack | 0 of 13,097 nets unrouted, 0 DRC, setup +689.3 ps WC and +990.7 ps BC, hold +31.4 ps WC and +14.5 ps BC, 11,848 cells, 2,647 um2 at 42 %, 8 macros | `pnr` |
| Layout of `tol_cnp_row` at 2,604 ps, a block routed on M2 to M5 | every net routed, 0 DRC, no negative slack | 0 of 25,282 nets unrouted, 0 DRC, setup +1,019.0 ps WC and +1,439.9 ps BC, hold +56.4 ps WC and +27.3 ps BC, 25,197 cells, 3,925 um2 at 42 % | `pnr` |
| Layout of `tol_gkp_llr_lane` at 2,604 ps, a block routed on M2 to M5 | every net routed, 0 DRC, no negative slack | 0 of 9,524 nets unrouted, 0 DRC, setup +836.8 ps WC and +1,374.8 ps BC, hold +30.5 ps WC and +29.0 ps BC, 9,607 cells, 1,240 um2 at 41 % | `pnr` |
| Layout of `tol_window_fifo` at 2,604 ps, a block routed on M2 to M5, on the RTL before the width functions of `tol_pkg` (proved equivalent to the committed module) | every net routed, 0 DRC, no negative slack | 0 of 21,115 nets unrouted, 0 DRC, setup +794.4 ps WC and +1,342.5 ps BC, hold +80.4 ps WC and +51.5 ps BC, 19,686 cells, 3,065 um2 at 42 % | `pnr` |
| Layout of `tol_osd` at VARS 16, CHECKS 16 (reduced size of `syn/pnr/config.mk`), at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 33,215 nets unrouted, 0 DRC, setup +913.0 ps WC and +1,449.9 ps BC, hold +24.8 ps WC and +27.0 ps BC, 34,715 cells, 4,398 um2 at 40 %, no macro | `pnr` |
| Gate-level `tol_top` at the lint size, from X in Icarus | every control output known, no mismatch | 753,250 cells, no mismatch over 81 register reads, 11 register writes, 9 table writes and 2 table reads, no control output unknown in the 321 cycles after reset | `gate` |

`.ci/run` on a clean clone of commit c407dab, with an empty `HOME`, passed
in 29 minutes on the eight-core machine while a layout, a gate-level
synthesis and `make synth` ran beside it: `make lint` in 66 s, `make elab`
in 21 s, `make formal` in 1,052 s beside the suite (104 of 104 as
expected), `make test` in 1,148 s on coverage builds (465 passed, 115
skipped), `make coverage` in 4 s (98.7 % of lines, 97.0 % of branches, 70
of 70 points) and `make mutants` in 597 s (49 killed, 2 proved equivalent,
M38 waived, of 52). The processor seconds of that run sum to about 10,970
s. The skipped tests are the soak, the long top-level variants and the long
random seeds, which need `TOL_LONG=1`. The commits after c407dab change
the documents only. On the idle eight-core machine `.ci/run` of an
earlier commit passed in 19.0 minutes. The latency figures of release 1.0
above come from earlier runs of the same tests, and every run checks every
window against the same bound.

`make quality` ran with OSD enabled in parts (`--search`, `--part rtl` in
three ranges of sweep windows, `--part sweep`, `--part beside` and `--part
ldpc`), so no single run of the whole target was made. The RTL part ran on
an earlier design, before C_osd became the step bound and before the load
set the best-decision bit from the prior. Its windows decode without a cycle
budget and its codes have no empty column, so neither change reaches them,
but the part was not run again. The model parts, which do not read the RTL,
ran on an earlier commit. `make gate` ran on the design as committed and
`make synth` on it and an earlier commit (Synthesis, below), and `make soak`
and `make model` on designs before post-processing. The layouts of `make pnr` are those of the table,
each on the design it names.

## Synthesis

`make synth` builds the full-size design bottom-up (section 10 of
`doc/verification.rst`). Each unit is synthesized once for each parameter set
of its instances, with the units below it as black boxes, repaired in
OpenROAD before placement (port buffers, `repair_design -pre_placement`,
`repair_timing -hold`, no wires) and timed with OpenSTA at SS for setup and
FF for hold. The macros are timed with their typical-corner Liberty views at
both corners. The following table gives each unit timed alone, after repair,
with the figure before repair in brackets, and each unit with units below it
timed again over their models. The last column gives the commit of `rtl/`
that the row was measured on.

| Unit | Instances | Cells | Flops | Macros | Macro bits | Setup slack, slow | Hold slack, fast | RTL |
|---|---|---|---|---|---|---|---|---|
| `tol_cnp_row` | 64 | 28,423 | 5,194 | 0 | 0 | +1,115.8 ps (+1,169.4) | +36.7 ps (+26.9) | fedbdb6 |
| `tol_cnp`, own logic | 2 | 19,156 | 2,810 | 56 | 82,432 | +1,383.1 ps (-499.3) | +29.2 ps (+26.9) | fedbdb6 |
| `tol_cnp`, over its units | 2 | | | | | +1,010.3 ps | +29.2 ps | fedbdb6 |
| `tol_vnp` | 2 | 137,524 | 17,807 | 41 | 167,936 | +318.4 ps (+8.2) | +25.5 ps (+19.4) | fedbdb6 |
| `tol_msgmem_arb` | 2 | 128,041 | 7,242 | 0 | 0 | +796.0 ps (+920.5) | +40.6 ps (+26.9) | fedbdb6 |
| `tol_msgmem_read_mux` | 128 | 2,045 | 9 | 0 | 0 | +1,496.9 ps (+1,542.9) | +40.6 ps (+26.9) | fedbdb6 |
| `tol_msgmem_write_mux` | 128 | 5,934 | 44 | 0 | 0 | +1,592.9 ps (+1,608.7) | +40.6 ps (+26.9) | fedbdb6 |
| `tol_msgmem_return_mux` | 128 | 6,900 | 34 | 0 | 0 | +1,463.1 ps (+1,522.2) | +40.6 ps (+26.9) | fedbdb6 |
| `tol_msgmem_bank`, own logic | 2 | 69,349 | 6,400 | 256 | 2,097,152 | +1,490.4 ps (+1,421.6) | +25.2 ps (+7.3) | fedbdb6 |
| `tol_msgmem_bank`, over its units | 2 | | | | | +1,409.0 ps | +25.2 ps | fedbdb6 |
| `tol_msgmem`, own logic | 2 | 139,430 | 26,739 | 35 | 880,640 | +554.2 ps (+598.1) | +28.1 ps (+26.9) | c407dab |
| `tol_msgmem`, over its units | 2 | | | | | +406.9 ps | +28.1 ps | c407dab |
| `tol_graph` | 2 | 115,493 | 13,271 | 118 | 859,136 | +619.5 ps (-1,094.8) | +27.6 ps (+23.2) | fedbdb6 |
| `tol_iterctl` | 2 | 8,936 | 1,110 | 0 | 0 | +375.2 ps (+394.1) | +36.7 ps (+26.9) | c407dab |
| `tol_decimate` | 2 | 13,810 | 497 | 0 | 0 | +607.0 ps (+716.8) | +36.7 ps (+26.9) | fedbdb6 |
| `tol_osd` | 2 | 235,235 | 19,383 | 0 | 0 | +843.8 ps (+1,106.7) | +36.7 ps (+26.9) | fedbdb6 |
| `tol_bp_engine`, own logic | 2 | 1,468 | 9 | 0 | 0 | +1,670.4 ps (+1,685.5) | +41.2 ps (+27.2) | c407dab |
| `tol_bp_engine`, over its units | 2 | | | | | +280.9 ps | +41.2 ps | c407dab |
| `tol_csr` | 1 | 18,594 | 1,967 | 0 | 0 | +663.5 ps (+745.2) | +40.6 ps (+26.9) | c407dab |
| `tol_ingest` | 1 | 14,186 | 2,191 | 8 | 11,776 | +940.7 ps (+993.0) | +11.4 ps (-2.3) | fedbdb6 |
| `tol_gkp_llr_lane` | 8 | 10,238 | 830 | 0 | 0 | +812.7 ps (+929.7) | +36.7 ps (+26.9) | fedbdb6 |
| `tol_gkp_llr`, own logic | 1 | 10,947 | 2,085 | 16 | 131,072 | +539.3 ps (+585.4) | +36.7 ps (+26.9) | fedbdb6 |
| `tol_gkp_llr`, over its units | 1 | | | | | +539.3 ps | +36.7 ps | fedbdb6 |
| `tol_window_store` | 2 | 16,432 | 1,257 | 101 | 793,792 | +705.0 ps (+730.7) | +10.8 ps (+10.2) | fedbdb6 |
| `tol_window_load` | 2 | 38,137 | 3,247 | 0 | 0 | +1,243.0 ps (+1,348.2) | +41.2 ps (+27.2) | fedbdb6 |
| `tol_window_fifo` | 2 | 21,980 | 3,932 | 0 | 0 | +1,355.9 ps (+1,466.5) | +42.2 ps (+28.0) | fedbdb6 |
| `tol_window`, own logic | 1 | 27,610 | 2,509 | 0 | 0 | +581.4 ps (+593.2) | +37.1 ps (+26.9) | fedbdb6 |
| `tol_window`, over its units | 1 | | | | | +581.4 ps | +37.1 ps | fedbdb6 |
| `tol_commit` | 1 | 58,082 | 7,248 | 36 | 294,912 | +709.4 ps (+773.9) | +28.9 ps (+18.9) | fedbdb6 |
| `tol_top`, own logic | 1 | 917 | 32 | 0 | 0 | +1,608.3 ps (+1,601.1) | +69.4 ps (+52.1) | c407dab |
| `tol_top`, all units over unit models | 1 | 5,825,806 | 573,632 | 1,274 | 10,199,936 | +271.2 ps | +67.0 ps | c407dab |

The rows on fedbdb6 come from a full run of `make synth` on that commit.
The units of those rows have the same RTL in the design as committed
(`tol_gkp_llr_lane` differs in its assertions only, which synthesis does not
read). The rows on c407dab come from a second run that synthesized
`tol_msgmem`, `tol_iterctl`, `tol_csr`, both `tol_bp_engine` copies and
`tol_top` again on the design as committed (`syn/synth.sh build/synth
tol_msgmem tol_iterctl tol_csr tol_bp_engine`), took the netlists and models
of every other unit from the full run, and modelled the units above them.
The `tol_graph`, `tol_msgmem` and `tol_bp_engine` rows stand for both
engines, whose copies (`TYPE` 0 and 1) gave the same figures. Cells include
the buffers of the repair step. In the full run the slowest steps were the
timing model of `tol_msgmem_arb` (44 minutes) and the synthesis of
`tol_graph` (18 minutes) and `tol_msgmem_arb` (16 minutes), the whole run
took two hours, and no step took more than 3.5 GB. The second run took 10
minutes. Both ran beside layouts and simulations.

`tol_top` over the models of all its units is the timing of the whole design
at full size: 5,825,806 cells with 573,632 flops and 1,274 macros, +271.2 ps
of setup slack at SS and +67.0 ps of hold slack at FF. Its worst setup path
between units runs from the backlog register of `tol_window` into both
engines (`backlog[3]`), and its worst hold path from the cycle counter of
`tol_top` into `tol_ingest`. In each engine the worst path between units is
`i_backlog` through `tol_iterctl` into `tol_graph` (+280.9 ps), and in
`tol_msgmem` the path from `i_slot_valid` through its own logic into the
lane operands of `tol_msgmem_arb` (`op_lane`, +406.9 ps). Over the models 33
endpoints of `tol_top` are unconstrained. Every unit timed alone and every
unit over its units has no negative slack.

The summary (`build/synth/summary.txt`) lists the combinational
port-to-port paths of each unit. `tol_decimate`, `tol_osd`, `tol_cnp`,
`tol_cnp_row`, `tol_msgmem_arb`, `tol_msgmem_bank` and the crossbar muxes
have none. The others pass handshakes and reset to ready outputs and
`tol_iterctl` passes its budget inputs to its grant outputs, as before.
Through one unit each, `i_tab` and `i_rst_n` reach `o_tab_ready` of each
engine through `tol_graph` and `i_rd_valid` reaches `o_ld_ready` through
`tol_msgmem`, and in `tol_top` `i_rst_n` reaches the ready and valid outputs
of the register and table ports and `o_irq` through `tol_csr`, `o_m_tvalid`
through `tol_commit` and `o_s_tready` through `tol_ingest`. No combinational
path from an input to an output passes two units or more at any level.

The summary also gives the bits of every array beside the bits of its macros.
One array uses less than half of its macro bits: the 64 banks of each
`tol_msgmem_bank`, 432 words of 34 bits on four `fakeregfile_128x64` each
(45 %, known issues). The column map of `tol_graph` is at 54 %, and every
other array is at 53 % or more.

## Known issues

The following table lists every failing test, missed target, unfinished
feature and known weakness. A failing test stays in the suite as a strict
expected failure (`dv/tests/conftest.py`), and a failing
proof as a known failure (`formal/known_failures.tsv`, empty at present), so
CI runs both and reports them.

| Item | Reason |
|---|---|
| Bank array use | The 64 banks of each `tol_msgmem_bank` hold 432 words of 34 bits on four `fakeregfile_128x64` each, 45 % of their bits. No platform macro fits a 34-bit word better, and a narrower word or a shared macro would change the bank design. |
| Loads and slots in one cycle | `tol_msgmem` holds slots back while any load beat taken at its load port has not been written to its bank, so the first slots of a window wait for the last priors (`test_msgmem::test_msgmem[loads_then_slots]`). A slot taken in the very cycle a load beat is taken would still go ahead of that beat. `tol_window` starts the engines only after its last load beat, so this does not occur in the design, and the assertion `a_slot_after_loads` of `tol_msgmem` checks it in every simulation. |
| Post-processing budget | With OSD set, every iteration and restart keeps L_osd (696 cycles at the default table: I 144, P 45, S 13 and C_osd 494) in reserve, so default windows run fewer iterations and are flagged budget-limited. In the worst-case run with OSD (`test_top_osd::test_worst_case`) the windows ran 21, 14, 5, 21, 24 and 24 iterations in both types, and the largest latency was 4,014 cycles. |
| Post-processing length | L_osd keeps S = 13 cycles (`OSD_SETTLE`) for the sweep's start, the sequencer's idle margin and the hand-overs, as measured on `tb_engine` in both schedules, and `tol_iterctl` asserts the sweep's part (`a_sweep_length`) and the whole (`a_osd_length`) in every test. C_osd is the step bound of `tol_osd`, 5 OSD_VARS + OSD_CHECKS + 46 = 494 cycles after the sweep (section 6.7 of `doc/interface.rst`), with no wait at the bank arbiter because no other port of the message memory has work during OSD. `a_cost_bound` of `tol_osd` and `a_osd_no_wait` of `tol_bp_engine` check both in every simulation. The budget proof reads C_osd from `tol_pkg` but does not prove that `tol_osd` ends within it, because the unit at 64 x 128 is beyond the solvers; only the elimination's 2 VARS + 2 cycles is proved. |
| Check of the window's tail | The simulation assertion `a_iter_fits` of `tol_iterctl` compares an admitted iteration against the design's own tail register, so a wrong tail formula passes it. The formula T = TAIL + 2 ceil(N/64) (R - C) is proved in `iterctl.tail` with the commit count held for the whole trace, and checked in simulation only through the latency bound and `test_budget::test_iteration_at_budget_edge[final]`. |
| Size of `tol_osd` | 235,235 cells per instance after repair (214,516 before), mostly the content-addressed variable and check lists and the 128 x 65 elimination array (`make synth`, taken before the list sizes became parameters). The lists and the array are sized by the parameters `VARS` and `CHECKS` of `tol_osd`, which default to `OSD_VARS` and `OSD_CHECKS`. The layout set builds the whole unit, with its own logic, `tol_osd_seeds` and `tol_osd_write`, at 16 variables and 16 checks, where the flow's synthesis step gives 34,715 cells (section 9.1.2 of `doc/verification.rst`), and that layout passes (figures above). The worst path of `tol_osd` before layout (+843.8 ps at SS) ends at the record array of `tol_osd_seeds`, which that layout contains. The unit testbench checks the reduced sizes at VARS 32 and CHECKS 64 (`test_osd`), and the layout size of VARS 16 and CHECKS 16 only through the layout. |
| Decoding quality with OSD | The windows of the quality run decode without a cycle budget, so they run up to 24 iterations and OSD always fits. The figures do not include the iterations lost to the L_osd reserve at the top level (post-processing budget, above). At sigma 0.294, BP left 95 % of the sweep's windows unconverged, and the logical judge could not resolve the residual in 25 % (float64) and 28 % (bit-exact) of them, so the rates rest on the deferred judging of `floatmodel`. In the 1,000 RTL windows OSD ran in 813 of them and corrected 128, found no seed in a committed round in 572, found the cluster inconsistent in 100 and too large in 13. The ldpc package's BP+LSD, whose clusters have no size limit, failed 0.21 % of the same windows against 1.24 % for the float64 model with OSD. |
| Release 1.1 | Post-processing is built, specified and tested at the top level against the model. `make quality` with OSD enabled, the proof that an applied correction satisfies every loaded row, the OSD cover points with the coverage of `tol_osd` and the mutant rows on `tol_osd` and the changed units are in (figures above). `make synth` on an earlier design gives `tol_osd` +843.8 ps of setup slack at SS and +36.7 ps of hold slack at FF after repair, and the engines and `tol_top` with `tol_osd` in them meet timing over the unit models (Synthesis, above). `make pnr` lays out `tol_osd` at its reduced size (VARS 16, CHECKS 16) with every criterion met (figures above). Release 1.0 is not met, so 1.1 is not declared, and VERSION still reads 0x0001_0000. |
| Timing before layout | `make synth` models no wires and ideal clocks. Its repair buffers nets by pin capacitance only, so the layout flow must still repair the placed design. The unit models are taken with a 10 ps edge at every input, so the timing of `tol_top` over them (+271.2 ps at SS, +67.0 ps at FF) holds for a layout with a balanced clock tree only. |
| Mask macros | `tol_commit` stores its masks as 64-bit words on 36 register-file macros. Partial-strobe mask writes take three cycles each and wait while the commit fold reads the masks. |
| Layout | `tol_top` is 753,250 cells even at the lint size, so the block is laid out unit by unit (`make pnr`), at the full size below about 40,000 cells, at the reduced sizes of `syn/pnr/config.mk` above it, and over blocks (sections 9.1.2 and 9.1.3 of `doc/verification.rst`). On the design as committed `tol_crc32`, `tol_iterctl`, `tol_csr`, `tol_ingest`, `tol_gkp_llr_lane`, `tol_decimate` and `tol_cnp_row` (a block on M2 to M5) pass, and `tol_window_fifo` passes on the RTL before the width functions of `tol_pkg`, which were proved equivalent. `tol_osd` passed at its reduced size (VARS 16, CHECKS 16) on a design whose `tol_osd` has changed since in its assertions only. Hold is now repaired to a 20 ps margin, because `tol_ingest` left -1.1 ps of hold at BC at a register file's data pin with repair to zero (first run on the current design), and the second run passed. A block routes on M2 to M5 only, because `tol_cnp` stopped at its power grid (`PDN-0006`) over the abstract of a `tol_cnp_row` routed on M2 to M7. `tol_cnp_row` now passes on M2 to M5, but `tol_cnp` over its abstract has not been run, so `tol_cnp` has no layout. `tol_window_store` has no layout after two attempts on M2 to M5. At 40 % core use and a 2 um macro halo it left 34 % of its placement tiles overflowed after 11 extra iterations of global routing. At 25 % core use and a 4 um halo (115,259 um2 of core) its global routing overflow rose from 47,945 at the fifth extra iteration to 51,393 at the tenth, and the run was stopped. The macro placer spreads the 96 `fakeregfile_128x64` over the core with 8 um channels, the macros block M1 to M4 and leave only M5, which runs vertically, so every horizontal route must use the channels. A third attempt would need a macro placement that keeps the macros in columns beside a standard cell region, or a grid that lets the block route on M6 and M7. Without the store's abstract the own logic of `tol_window` cannot be laid out. A run of `tol_gkp_llr`'s own logic over its eight lane blocks got through placement, clock tree and global routing, and its detailed routing, with 3,317 violations after the first pass, had not finished when it was stopped (one attempt). A first run of `tol_window_load` (35,248 cells, a block on M2 to M5) was in detailed routing with 6,171 violations after the first pass and 3,883 after the second when it was stopped. `tol_window_load` therefore has no layout, and neither the own logic of `tol_gkp_llr` nor the reduced units `tol_vnp`, `tol_graph`, `tol_msgmem` and `tol_commit` have a layout on the current design. `tol_msgmem`, whose write buffer and post-processing reliability changed (rows C-34 and C-37 of `doc/design_review.rst`), is therefore not laid out with those changes. |
| Hold buffers on registered ports | The SDC now takes every port delay from the clock pin of a flop of the design (section 9.1.1 of `doc/verification.rst`), so after clock tree synthesis the ports follow the insertion delay instead of padding every registered port with delay buffers (973 in `tol_iterctl`, 1,010 in `tol_decimate` with the former SDC). The layouts of `tol_crc32`, `tol_iterctl`, `tol_ingest`, `tol_decimate`, `tol_csr`, `tol_gkp_llr_lane`, `tol_cnp_row` and `tol_window_fifo` in the table ran with this SDC. |
| CI time | The requirements aim at half an hour for CI once every unit runs at the top level. `.ci/run` passed in 19.0 minutes on the idle eight-core machine and in 67.0 minutes on two cores on earlier commits (Use, above). The last run (commit c407dab) took 29 minutes on eight cores beside a layout and two syntheses, and its processor seconds sum to about 10,970 s, or about 91 minutes on two cores if the cores stay busy. That is within the 120 minutes that CI is given, but above the aim and above the 60 minutes on two cores that section 8.5 of `doc/verification.rst` sets for new tests. CI has not been run on two cores since. Most of the time is the top-level simulation of `test_top_osd`, `test_top`, `test_engine` and `test_top_collide` and the mutant rows that run top-level tests. |
| Coverage | Lines and branches are above 90 % over the whole suite (figures above). `c_llr_sat_high`, `c_llr_sat_low` (Cq is clamped, `test_llr_largest_magnitude`), `c_tag_every_beat` (rule 6 of section 4.3) and `c_flooding_writes_dropped` (a flooding iteration is granted only with nothing outstanding) cannot be reached and were taken out of the plan with their reasons (`doc/verification.rst`, section 3). Verilator 5.052 counts no point on an arm whose only statement is `return`, so 45 such arms are not measured, and they alone keep the branch figures of `tol_csr`, `tol_csr_table` and `tol_decimate` below 90 % each. |
| Numbering after refused advances | Advances refused by the round-token bucket until the tags drift past GAP are followed by a resynchronization that fills only the candidate rounds, so the rounds between are missing from the numbering (section 4.3). |
| Latency under output backpressure | With 50 % output backpressure the worst-case run reached 4,594 cycles at the ports and LATENCY_MAX 4,594 (`test_top_modes::test_worst_case[50]`, reported, not checked). The specification bounds the latency with the output ready only. |
| Latency at W 2, C 1 | Up to 4,341 cycles in `test_top` (reported, not checked). The bound is specified for the default configuration. |
| Latency with other tables | In a former draw of the random test (the weight-8 pairs, W 6, C 3, cap 4, 2 restarts, BETA 7) a drain's final window left 4,640 cycles after its deadline start with CFG_LATENCY.BOUND at 4,608 and the output ready (reported, not checked). The bound is specified for the default configuration only. The budget has since taken the write phase and a final window's readout of its rounds beyond C into its tail (row C-29 of `doc/design_review.rst`), the cause traced in a like case of the bounded configuration, but that former draw cannot be run again. |
| Timing in `test_top_random` | The model of the random runs decides each SWAP and FLUSH outcome from the cycles seen at the ports: a window is held until 3 cycles before its record's first offer (section 11.2), and a pending swap goes before window k when its write meets C_k + 20 or O_(k-1) - F (section 9.5). The cases that section 9.5 leaves open fail the seed as a draw collision, a fault of the test: a write at C_k + 21 or C_k + 22, a last round closed other than by a beat (IDLE timeout, drain, erased round) until the record is offered, and a drain's final window within margins that are a reading of section 5.3, not figures of it. Bounded seed 2000 is such a case (known issue below). Mid-run reads of ROUNDS, LATENCY_MAX, ITER_LEN, OVERFLOW, TABLE_WRITE and the timing-dependent bits of STATUS and IRQ_STATUS are logged and compared at the end only. Ring overflow is decided by the rule of section 4.6 at the ring-head cycles that `tb_top` logs, and a round decided within four cycles of a head change fails as an open outcome. That margin, and three cycles per waiting round, were read from `tol_ingest_ring`, not measured. |
| Ring under a burst while a window decodes | With the default configuration, one round per 384 cycles and a burst of 8 rounds right after window 0 starts (sigma 0.30, output ready), rounds 24 and 25 overflowed: the budget cut window 0 after 17 iterations, but its slots were freed only at cycle 9,175, after those rounds had started at 8,694 and 9,078 (a probe outside the suite, not a test, run before the budget took the write phase into its need). The requirement that the iteration budget shrinks instead of the input overflowing is therefore not met for bursts of that size. The budget takes the backlog as STEP cycles per waiting round (section 6.6), which does not follow the free slots of the ring. A loaded final window now keeps only its last round (row C-31 of `doc/design_review.rst`), so the overflow after a drain's final window is fixed. |
| Runs of one plan in several workers | Without `--dist loadfile` every pytest worker simulates every seed or plan of a top-level file that it sees in the session. A lock on the run folder keeps such runs apart, so the log is intact, but each run is made twice. The Makefile and `.ci/run` use `--dist loadfile`. |
| Length of `tol_window.sv` | The file is 805 lines, 589 of them logic outside the assertions, after its start rule, drain point and window in decode moved to `tol_window_start`. The store, load stages and FIFO of both types stay instantiated in it directly, so that the layout has one level of blocks. `tol_window_queue` keeps its own copy of `slot_add`, and `tol_graph`, `tol_graph_tables` and `tol_bp_engine` compute the check-map blocks again instead of calling `tol_pkg::load_beats`. |
| Flooding issue rate | A flooding iteration waits for the previous count, so it takes 165 cycles on the default table instead of 144. |
| Random seeds not run | The aim of at least 100 further long seeds and 50 further bounded seeds on the design as committed is not met. Of the further seeds, long seeds 1064 to 1086 and bounded seeds 2028 to 2077 ran, on the three commits of the random-run row above, and none of them ran on the design as committed, which changed after them in the ring rule of a final window, the queue limit output and the draw. Long seeds 1087 to 1163 were not run. |
| Draw collisions in the random runs | `test_top_random::test_random_long[1067]` (with `TOL_RANDOM_SEEDS` of 68 or more) draws a SWAP write at cycle 167,580 while window 2 of stream 2 (rounds 5 to 11) decodes, whose last round closed without a beat at cycle 157,367, so section 9.5 leaves the side of the window open and the seed fails in the test as a draw collision. The draw keeps SWAP writes clear of every beat and IDLE timeout, and off a window whose last round closes without a beat until its record can be offered, but that guard estimates the offer as within CFG_LATENCY + 1,000 cycles of the close, tracks the window alignment after a drain or flush to within one round, does not see rounds erased by ring overflow, and covers SWAP writes only, not the FLUSH and disable writes placed at the end of a readout. A case it lets through fails as a draw collision, never as a pass. |
| Record match of the held-window models | The random runs' model matches a window to the record offers of its own stream only, since a window of a later stream that starts with a tag of an earlier one was once matched to the earlier record and not abandoned by a disable (seed 1067 on an earlier draw, `test_top_random::test_abandoned_window_with_an_earlier_tag`). A tag that repeats within one stream can still be matched to an earlier record of the same stream, and the shared `topenv.ObservedModel` of `test_top_osd` and the other top-level tests keeps the former rule. |
| Message words at the top level | The loss of the last slot words of an iteration (row C-34 of `doc/design_review.rst`) was shown in `test_msgmem` (`follow_even`, `follow_odd`, `follow_restart`), which fail on the former write buffer. The top-level runs of `test_top_runs::test_message_words`, with codes of two data slots per row at full rate, pass on the former design as well, so at the top level they guard the case without showing it. |
| Forwarding of buffered message words | The forwarding of words that wait in the write buffer of `tol_msgmem_msg` into a read-ahead fetch is caught when removed only by the proof `msgmem_msg.latest_w4` and the assertion `a_read_latest`, which no unit or top-level case fires with it removed. `tb_msgmem` also holds `i_flush` low, so a flush in mid-iteration is checked by that proof alone. |
| Post-processing reliability after a restart | The reliability source of a state credited before a restart whose copy is still intact, and of a new run that has begun no iteration (row C-37), is reached by no test, because the budget would have to fall while a restart drains. The assertions `a_post_kept` and `a_post_newest` of `tol_iterctl` check it in every simulation that reaches it. |
| Candidate search across a restart | The flush of the candidate search of `tol_decimate` at a new run (row C-36) has no test, because no input makes a run's first candidate depend on an aborted iteration. |
| Stream counts read soon after a beat | The top-level model returns the stream counts of every beat accepted before a read, but section 8.1 gives them only to a read accepted four cycles after the beat or later. A read of FLUSHED five cycles after a reset, with beats still arriving, returned 2 where the model gave 5, so a test that reads those counts sooner can fail on a correct design, and `test_top::test_short_reset` does not read them there. |
| Outcomes where requests meet | Every outcome where requests meet is specified in section 11.3 of `doc/interface.rst` and checked exactly in `test_top_collide` and `test_osd`. Two rules leave a choice: a SWAP write accepted in cycle C_k + 21 or C_k + 22 while a read of the noise copy in use delays the window start by up to two cycles, and a SWAP write after the close of a window's last round that a beat did not close (IDLE timeout, the next round opening, an erased round) and that does not meet O_(k-1) - F, can each be performed before window k or after it (section 9.5). The C_k + 20 limit was measured only for rounds closed by their last beat, and the two-cycle allowance of the noise read was taken from section 9.3, not measured. |

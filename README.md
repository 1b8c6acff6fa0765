# Toliman-BP

Toliman-BP is a real-time soft decoder for concatenated GKP and quantum LDPC
memories, written in SystemVerilog for one 384 MHz clock on ASAP7. An
eight-lane GKP log-likelihood stage feeds two belief-propagation engines, one
per Pauli type, that decode sliding spacetime windows of up to 12 syndrome
rounds and commit Pauli-frame corrections with a per-window latency bound.

```
 s_axis 128b                                                       m_axis 64b
 ─────────► tol_ingest ─► tol_gkp_llr ─► tol_window ─────► tol_commit ─────────►
            tags, FIFO     8 LSE lanes    ring, loader  ▲   frame, masks
                                              │ load    │ readout
                                       ┌──────▼─────────┴──┐
                                       │ tol_bp_engine X   │  graph, msgmem,
                                       │ tol_bp_engine Z   │  cnp, vnp,
                                       └───────────────────┘  iterctl, decimate
 axil 32b ─► tol_csr: registers, counters, interrupt, swap ──► o_irq
 axi 64b  ─► tol_csr: table port, CRC, shadow and active tables
```

The specification is `doc/interface.rst`. The architecture, the design review
table and the verification plan are in `doc/`. The register header for
software is `sw/tol_regs.h`.


## Features

- Eight GKP LLR lanes per cycle from 16-bit samples, with per-sample noise
  tables, clamping, and clip and leak erasures.
- Round-tag tracking that marks missing, late, repeated and out-of-order
  rounds, follows a restarted tag counter and never stops the input.
- Two belief-propagation engines (X and Z) over sliding windows of 2 to 12
  rounds with commit depth 1 to W-1, 32 check processors each, normalized
  min-sum or sum-product, layered or flooding, damping, an iteration cap,
  oscillation detection and decimation restarts.
- A cycle budget tied to every window's deadline and to the backlog, so a
  window commits its best decision on time and is flagged when it did not
  converge.
- Code and noise tables staged in shadow memory with a CRC check and swapped
  only between windows, drain and flush, and a counter and interrupt bit for
  every fault class.
- RAM arrays above 4,096 bits tiled onto the platform's register-file and
  SRAM macros behind the `tol_ram_1r1w` and `tol_ram_1p` wrappers.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | the design, one module per file, `tol_top.f` lists the sources; `fakeregfile_*.sv` and `fakeram7_*.sv` are simulation models of the platform macros (`tol_macros.f`) |
| `dv/model/tolmodel/` | bit-exact and float64 reference model, table compiler, stimulus |
| `dv/tb/`, `dv/tests/` | testbenches and the pytest tests that run them |
| `dv/protocol/` | Murphi models of the round-tag rules and the posterior pipeline |
| `dv/mutants/` | mutant table (deliberate test bugs) and its scripts |
| `dv/coverage/` | coverage switch, cover points, exclusions and report |
| `dv/quality/` | decoding-quality run against the engine RTL and the float64 model |
| `formal/` | SymbiYosys harnesses, their deliberate faults, known failures and results |
| `syn/` | elaboration, synthesis and timing scripts, SDC, layout flow config (`syn/pnr/`) |
| `doc/` | specification, architecture, design review, verification plan |
| `sw/` | register header |

## Use

The test command is `make lint elab formal test mutants`, which `.ci/run`
calls one target at a time (times in `build/ci_times.txt`) after installing
NumPy, SciPy, galois, numba, pytest and pytest-xdist with pip. Verilator,
slang, Yosys and SymbiYosys come with the machine. `JOBS`, `TOL_BUILD_JOBS`
and `TOL_HEAVY_BUILDS` set the parallel tests, the compile jobs of one
Verilator build and the large builds at once. Each testbench is built once
per source digest and shared by the tests.

The following targets run outside CI: `make model` (Murphi models, Debian
package `rumur`), `make coverage` (`TOL_COVERAGE=1` for `make test` collects
the data), `make quality`, `make soak` (the 2,000-round throughput run),
`make synth` (Yosys and OpenSTA with the ASAP7 platform of the OpenROAD flow
in `$FLOW_HOME`), `make pnr` and `make gate` (the OpenROAD flow at a reduced
size and the gate-level run in Icarus).

## Measured results

The following table gives the figures measured in the runs described below
it and the make target that measured each.

| Figure | Target | Measured | `make` target |
|---|---|---|---|
| LLR error against SciPy float64, 65,536 codes x 32 sigmas | 0.25 | 0.134 worst | `test` (`test_gkp_llr`) |
| Window latency, default table, W 12, C 6, cap 24, layered | 4,608 cycles | 3,627 to 3,780 (3,819 with 70 % output backpressure, 4,037 after a corrupt tag) | `test` (`test_top`) |
| Window latency, flooding, sum-product | 4,608 cycles | up to 4,217 | `test` (`test_top`, `test_top_modes`) |
| Window latency, restarts 3 with nothing converging | 4,608 cycles | up to 4,591 | `test` (`test_top_modes::test_restarts`) |
| Window latency, governor with a queued window (DR-09) | 4,608 cycles | up to 4,591 | `test` (`test_top_modes::test_governor_queued`) |
| Worst-case run: restarts 15, nothing converging, corrupt tags, a burst and a drain, output ready | 4,608 cycles | 4,571 at the ports, LATENCY_MAX 4,593 | `test` (`test_top_modes::test_worst_case[0]`) |
| Governor at one round per 384 cycles, sigma 0.36 | no overflow | BACKLOG up to 7, iterations 24 down to 14, no overflow, latency up to 3,741 | `test` (`test_top_modes::test_governor_rate`) |
| Engine cycles for 24 layered iterations, start to done | | 3,520 (144-cycle iterations, 0 dependency stalls) | `test` (`test_engine`) |
| Proofs and deliberate proof faults | all as expected | 46 proof and cover tasks pass, 23 of 23 faults caught | `formal` |
| Mutants (deliberate test bugs) | every row killed, at most 2 waived | 28 killed, 2 waived, of 30 | `mutants` |
| Bit-exact vs float64 model failure rate, 20,000 windows at sigma 0.29 | 1.25 | 1.192 (236 and 198 failures), model against model only | `quality` (`--part sweep`) |

`.ci/run` on a clean clone of the design as committed ran `make lint` (94 s),
`make elab` (8 s), `make formal` (333 s) and `make test` (293 passed,
3 skipped: the soak and the two long top-level variants, `TOL_LONG=1`, and 1
listed expected failure, 1,033 s). Its `make mutants` had not finished when
the figures were taken; the mutant figure above is from a run of the same
rows on the design before the last change to rule 3 of section 4.3, after
which the three `tol_ingest` rows were run again and killed. The 500-window
RTL match of `make quality`, the soak and the coverage figure were not run.

`make synth` maps the RAM arrays above 4,096 bits to the platform macros and
times them with the macros' Liberty views, which the platform gives at the
typical corner only, so they stand for both corners. The following table
gives the units synthesized alone at the full size. The `tol_ingest` figure
is from the RTL before the last change to rule 3 of section 4.3, which adds
one gate to the pairing rule.

| Unit | Cells | Flops | Macros | Macro bits | Setup slack, slow | Hold slack, fast |
|---|---|---|---|---|---|---|
| `tol_ingest` | 12,364 | 2,191 | 6 | 24,576 | +684 ps | -2.3 ps |
| `tol_iterctl` | 6,658 | 1,000 | 0 | 0 | +467 ps | +27 ps |
| `tol_decimate` | 8,194 | 497 | 0 | 0 | +443 ps | +27 ps |
| `tol_csr` | 15,061 | 1,885 | 0 | 0 | +724 ps | +27 ps |
| `tol_graph_hazard` | 6,999 | 1,088 | 0 | 0 | +373 ps | +27 ps |
| `tol_graph_seq` | 40,973 | 7,068 | 0 | 0 | +363 ps | +27 ps |
| `tol_gkp_llr` | 69,747 | 8,357 | 16 | 131,072 | +514 ps | +27 ps |
| `tol_commit` | 57,192 | 6,974 | 288 | 2,359,296 | -14,651 ps | +27 ps |
| `tol_window` | 157,591 | 20,478 | 200 | 1,605,632 | -5,218 ps | +7.5 ps |

Three engine units were synthesized alone with the earlier form of the flow,
in which every RAM array was a zero-delay black box: `tol_vnp` (87,868 cells,
20,231 flops, +54 ps setup, +27 ps hold), `tol_msgmem_arb` (116,927 cells,
+208 ps, +27 ps) and `tol_crc32` (+1,402 ps, +42 ps). `tol_cnp`,
`tol_msgmem`, `tol_graph`, `tol_bp_engine` and `tol_top` have no figure.

## Known issues

The following table lists every failing test, missed target, unfinished
feature and known weakness. A failing test stays in the suite as a strict
expected failure (`dv/tests/conftest.py`), and a failing proof as a known
failure (`formal/known_failures.tsv`, empty at present), so CI runs both and
reports them.

| Item | Reason |
|---|---|
| Full-size synthesis | `tol_top` at the full size did not finish `make synth` (Yosys was still in its generic optimization after 76 minutes). `tol_cnp`, `tol_msgmem`, `tol_graph` and `tol_bp_engine` have not been synthesized at the full size. |
| Macro address fan-out | `tol_commit` (-14,651 ps) and `tol_window` (-5,213 ps) fail setup at macro address and data pins, because one gate drives up to 288 macro pins and synthesis builds no buffer tree. `tol_commit` keeps its logical masks as sixteen 8-bit byte lanes, which takes 288 register-file macros where 36 would hold 64-bit words. |
| Hold at macro pins | A flop that drives a macro data pin directly misses the macro's 50 ps hold time by 2.3 ps at the fast corner before hold repair (`tol_ingest`). |
| Flop arrays above 4,096 bits | `tol_msgmem`'s operation FIFO (3 x 1,732 bits) is still inferred as flops, which the layout flow refuses. |
| Timing margin of `tol_vnp` | Setup slack is 54 ps on the path from CFG_ALGO.BETA to the posterior word. |
| Layout and gate level | `make pnr` never got past synthesis: the reduced-size design (N 144, M 72, W 6, G 18, K 12, NCP 4) needed about 9.7 GB in ABC and was stopped, so there is no layout and no gate-level run. |
| Noise table read-back | A read of the noise copy in use waits at most ceil((N+M)/8) cycles while rounds carry beats of both types (section 9.3), but longer for rounds of one type only. `test_noise_read.py::test_one_type_stream_wait` is a listed expected failure. |
| Drain-split check | Section 5.3 gives the split in port cycles, but the top-level checker still decides it with its own 64 and 32 cycle tolerances, because the planted checker fault `ordinary_too_late` of `test_top` sits in an interval that section 5.3 leaves open. |
| Restart after a falling limit | If BACKLOG or a newly queued window lowers the budget limit during a restart's drain, the design refuses the new run's first iteration, which the model always runs. No test reaches it. |
| Numbering after refused advances | Advances refused by the round-token bucket until the tags drift past GAP are followed by a resynchronization that fills only the candidate rounds, so the rounds between are missing from the numbering (section 4.3). |
| Latency under output backpressure | With 50 % output backpressure LATENCY_MAX reached 4,610 in the worst-case run. The specification bounds the latency with the output ready only. |
| Latency at W 2, C 1 | Up to 4,340 cycles in `test_top` (reported, not checked). The bound is specified for the default configuration. |
| Flooding issue rate | A flooding iteration waits for the previous count, so it takes 165 cycles on the default table instead of 144. |
| Budget arithmetic proof | The comparisons of `tol_iterctl_budget` have no proof (the solvers did not decide them); they are checked by assertions in simulation. |
| Round-tag Murphi model | The rate-limited run leaves out the liveness checks, which take past five minutes (`make model`). |
| Coverage | `make coverage` has not completed a run over the whole suite, so there is no line, branch or cover-point figure and coverage is not part of CI. |
| Not run | the 2,000-round throughput soak (`make soak`), the 500-window RTL match of `make quality`, `make model`'s posterior-pipeline runs in this state of the design. |

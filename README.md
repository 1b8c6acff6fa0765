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
                               │ tol_bp_engine Z       │  cnp, vnp,
                               └───────────────────────┘  iterctl, decimate
 axil 32b ─► tol_csr: registers, counters, swap, interrupt ─────────► o_irq
 axi 64b  ─► tol_csr: table port and CRC, table bus to the noise tables,
             the code tables of both engines and the logical masks
```

The specification is `doc/interface.rst`. The architecture, the design review
table and the verification plan are in `doc/`. The register header for
software is `sw/tol_regs.h`.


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

Every feature of the requirements is built. Their later-work items
(ordered-statistics post-processing, detector-error-model tables, correlated
X and Z decoding, time-multiplexed patches, window merging and on-chip sigma
tracking) are not.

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

The test command is `make lint elab formal test coverage mutants
TOL_COVERAGE=1`, which `.ci/run` runs after installing NumPy, SciPy, galois,
numba, pytest and pytest-xdist with pip. The suite runs once with coverage
builds, and `make coverage` reports the data of that run. `make formal` runs
beside the other targets, every target runs even after a failure, and the
time and exit status of each are kept in `build/ci_times.txt`. Verilator,
slang, Yosys and SymbiYosys come with the machine. `JOBS`, `TOL_BUILD_JOBS`
and `TOL_HEAVY_BUILDS` set the parallel tests, the compile jobs of one
Verilator build and the large builds at once. Each testbench is built once per
source digest and shared by the tests.
Its C++ is compiled through ccache, with the cache in `build/ccache`, and
`.ci/run` installs ccache when it is missing (`TOL_CCACHE=0` builds
without it).

The following targets run outside CI: `make model` (Murphi models, Debian
package `rumur`), `make quality`, `make soak` (the 2,000-round throughput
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
| Window latency, restarts 3 with nothing converging | 4,608 cycles | up to 4,592 | `test` (`test_top_modes::test_restarts`) |
| Window latency, governor with a queued window (DR-09) | 4,608 cycles | up to 4,592 | `test` (`test_top_modes::test_governor_queued`) |
| Worst-case run: restarts 15, nothing converging, corrupt tags, a burst and a drain, output ready | 4,608 cycles | 4,572 at the ports, LATENCY_MAX 4,594 | `test` (`test_top_modes::test_worst_case[0]`) |
| Governor at one round per 384 cycles, sigma 0.36 | no overflow | BACKLOG up to 7, iterations 24 down to 14, no overflow, latency up to 3,756 | `test` (`test_top_modes::test_governor_rate`) |
| Drain split at the edges of section 5.3 (Q - C = 1, 34, 2, 33) | final at C + 1, ordinary at C + 34 | final at C + 1, ordinary at C + 34, no failure | `test` (`test_top::test_drain_split_edges`) |
| Noise table read wait, beats at one per cycle, both types and one type only | 216 cycles (section 9.3) | 216 at most, items at most 2 cycles late | `test` (`test_noise_read`) |
| Engine cycles for 24 layered iterations, start to done | | 3,520 (144-cycle iterations, 0 dependency stalls) | `test` (`test_engine`) |
| Proofs and deliberate proof faults | all as expected | 52 proof and cover tasks pass, 25 of 25 faults caught | `formal` |
| Mutants (deliberate test bugs) | every row killed, at most 2 waived | 30 killed, 2 waived, of 32 | `mutants` |
| Protocol models | all as expected | 16 of 16 runs as expected, longest 91 s | `model` |
| Engine RTL against the bit-exact model, windows of the sweep at sigma 0.29 | every record equal | 550 of 1,000 engine windows run, all equal (run stopped) | `quality` (`--part rtl`) |
| Bit-exact vs float64 model failure rate, 20,000 windows at sigma 0.29 | 1.25 | 1.192 (236 and 198 failures), model against model only | `quality` (`--part sweep`) |
| Layout of `tol_crc32` at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 1,821 nets unrouted, 0 DRC, setup +1,411 ps WC and +1,637 ps BC, hold +50.1 ps WC and +41.4 ps BC, 248 um2 at 42 % | `pnr` |
| Layout of `tol_iterctl` at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 8,041 nets unrouted, 0 DRC, setup +257 ps WC and +691 ps BC, hold +22.1 ps WC and +20.9 ps BC, 1,037 um2 at 46 % | `pnr` |
| Layout of `tol_decimate` at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 15,335 nets unrouted, 0 DRC, setup +291 ps WC and +1,150 ps BC, hold +16.6 ps WC and +16.3 ps BC, 1,526 um2 at 45 % | `pnr` |
| Layout of `tol_csr` at 2,604 ps | every net routed, 0 DRC, no negative slack | 0 of 18,071 nets unrouted, 0 DRC, setup +479 ps WC and +766 ps BC, hold +21.7 ps WC and +13.7 ps BC, 2,303 um2 at 46 % | `pnr` |
| Gate-level `tol_top` at the lint size, from X in Icarus | every control output known, no mismatch | 325,977 cells, no mismatch over 81 register reads, 11 register writes, 9 table writes and 2 table reads, no control output unknown in the 321 cycles after reset | `gate` |

`.ci/run` on a clean clone of the design as committed passed in 42 minutes:
`make lint` 95 s, `make elab` 8 s, `make formal` 553 s beside the others,
`make test` 1,381 s (304 passed, 3 skipped: the soak and the two long
top-level variants, which need `TOL_LONG=1`) and `make mutants` 1,058 s. A
synthesis and the gate-level run shared the machine during that run. The
latency figures above are from that run. `make gate` ran on the design as
committed, `make pnr` on the units of `PNR_UNITS` as committed and `make model` on the
models as committed. The RTL match of `make quality` ran on the engine before
its last three changes (the two-entry operation FIFO, the registered damping
weights and the tree slot sum), which `test_engine` checks against the same
model.

## Synthesis

`make synth` builds the full-size design bottom-up (section 10 of
`doc/verification.rst`). Each unit is synthesized once for each parameter set
of its instances, with the units below it as black boxes, repaired in
OpenROAD before placement (port buffers, `repair_design -pre_placement`,
`repair_timing -hold`, no wires) and timed with OpenSTA at SS for setup and
FF for hold. The macros are timed with their typical-corner Liberty views at
both corners. The following table gives each unit timed alone, after repair,
with the figure before repair in brackets.

| Unit | Instances | Cells | Flops | Macros | Macro bits | Setup slack, slow | Hold slack, fast |
|---|---|---|---|---|---|---|---|
| `tol_cnp_row` | 64 | 28,423 | 5,194 | 0 | 0 | +1,116 ps (+1,169) | +36.7 ps (+26.9) |
| `tol_cnp`, own logic | 2 | 16,466 | 2,805 | 40 | 163,840 | +1,383 ps (+87) | +29.2 ps (+26.9) |
| `tol_vnp` | 2 | 134,646 | 17,614 | 41 | 167,936 | +307 ps (+48) | +25.5 ps (+19.4) |
| `tol_msgmem_arb` | 2 | 126,620 | 7,238 | 0 | 0 | +88 ps (+186) | +40.6 ps (+26.9) |
| `tol_msgmem`, own logic | 2 | no result | | | | | |
| `tol_graph` | 2 | 87,198 | 10,757 | 77 | 585,728 | +250 ps (-1,045) | +26.4 ps (+21.5) |
| `tol_iterctl` | 2 | 7,339 | 1,000 | 0 | 0 | +395 ps (+501) | +36.7 ps (+26.9) |
| `tol_decimate` | 2 | 13,754 | 497 | 0 | 0 | +593 ps (+730) | +36.7 ps (+26.9) |
| `tol_bp_engine`, own logic | 2 | no result | | | | | |
| `tol_csr` | 1 | 17,381 | 1,885 | 0 | 0 | +651 ps (+737) | +40.6 ps (+26.9) |
| `tol_ingest` | 1 | 14,165 | 2,191 | 6 | 24,576 | +907 ps (+987) | +11.4 ps (-2.3) |
| `tol_gkp_llr` | 1 | 79,847 | 8,725 | 16 | 131,072 | +481 ps (+537) | +36.7 ps (+26.9) |
| `tol_window` | 1 | 165,514 | 18,929 | 200 | 1,605,632 | +512 ps (+546) | +22.5 ps (+7.5) |
| `tol_commit` | 1 | 59,786 | 7,236 | 36 | 294,912 | +697 ps (+775) | +28.9 ps (+19.1) |
| `tol_top`, own logic | 1 | 917 | 32 | 0 | 0 | +1,608 ps (+1,601) | +69.4 ps (+52.1) |
| `tol_top`, stitched | 1 | no result | | | | | |

The rows were measured by the flow of `make synth`, run on a few units at a
time (`syn/synth.py OUT UNIT...`) on the RTL as committed, except
`tol_cnp_row`, `tol_cnp`, `tol_msgmem_arb`, `tol_iterctl`, `tol_decimate`,
`tol_ingest` and the glue of `tol_top`, which were measured in an earlier run
on RTL that has not changed since, apart from one added port connection in
`tol_top`. Cells include the buffers of the repair step.
`tol_msgmem` has no result, because ABC ran out of memory on it, so
`tol_bp_engine` and the stitched `tol_top` have none either (known issues).

## Known issues

The following table lists every failing test, missed target, unfinished
feature and known weakness. A failing test stays in the suite as a strict
expected failure (`dv/tests/conftest.py`, empty at present), and a failing
proof as a known failure (`formal/known_failures.tsv`, empty at present), so
CI runs both and reports them.

| Item | Reason |
|---|---|
| Full-size timing of `tol_top` | `make synth` does not finish. ABC ran out of memory on `tol_msgmem` (12.3 GB, both copies), whose bank crossbars are one flat block, and `tol_msgmem_bank` alone did not finish ABC in 25 minutes. So `tol_msgmem`, `tol_bp_engine` and the stitched `tol_top` have no timing.  |
| Timing before layout | `make synth` models no wires and ideal clocks. Its repair buffers nets by pin capacitance only, so the layout flow must still repair the placed design. |
| Mask macros | `tol_commit` stores its masks as 64-bit words on 36 register-file macros. Partial-strobe mask writes take three cycles each and wait while the commit fold reads the masks. |
| Layout | `tol_top` is 320,977 cells even at the lint size, so the block is laid out unit by unit at full size (`make pnr`). `tol_crc32`, `tol_iterctl`, `tol_decimate` and `tol_csr` pass. `tol_ingest` stops after clock tree synthesis, because its hold repair reaches the flow's buffer limit (section 9.1 of `doc/verification.rst`). The other units were not run. |
| Hold buffers on registered ports | The SDC takes port delays from the ideal clock edge, so every port that meets a flop directly misses hold by the insertion delay of the unit's clock tree after clock tree synthesis. The flow pads these ports with delay buffers (973 in `tol_iterctl`, 1,010 in `tol_decimate`), which the assembled `tol_top` would not need. Port delays taken from the clock at a flop of the unit (`-reference_pin`) remove most of them but are not yet in the SDC. |
| Coverage | No coverage run over the whole suite has finished, so coverage is not part of CI and there is no whole-suite figure (`make coverage`). With coverage, `tb_top` took 1,310 s and `tb_engine` 1,124 s to build with two compile jobs on a loaded machine. Part of one run gave 97.8 % of lines and 94.7 % of branches of the files it reached, and 41 of 54 cover points. `c_llr_sat_high`, `c_llr_sat_low` (`tol_gkp_llr` never saturates, because Cq is clamped, `test_llr_largest_magnitude`) and `c_tag_every_beat` (rule 6 of section 4.3) cannot be hit, and replacement points are written beside them (`dv/coverage/README.md`). |
| CI time | CI took 42 minutes (above) against about 30. Coverage would add its slower builds and simulations to `make test`. |
| Numbering after refused advances | Advances refused by the round-token bucket until the tags drift past GAP are followed by a resynchronization that fills only the candidate rounds, so the rounds between are missing from the numbering (section 4.3). |
| Latency under output backpressure | With 50 % output backpressure the worst-case run reached 4,590 cycles at the ports and LATENCY_MAX 4,610. The specification bounds the latency with the output ready only. |
| Latency at W 2, C 1 | Up to 4,341 cycles in `test_top` (reported, not checked). The bound is specified for the default configuration. |
| Flooding issue rate | A flooding iteration waits for the previous count, so it takes 165 cycles on the default table instead of 144. |
| Outcomes where requests meet | Section 11.3 leaves some outcomes open, so `test_top_collide` checks only that each is consistent and reports the design's choice. These are a table beat in the cycle of the SWAP write (accepted), a table beat in the cycle of a CRC_CLEAR write (cleared), DRAIN and FLUSH in one write (whether the DRAIN bit is set), a swap requested between the close of a window's last round and its start (taken by the window up to 16 cycles after the close, not from 24), and a flush just before a record's first beat (the record completes). The cycle in which a dropped beat is counted is not given, so the counter and IRQ_STATUS tests take it from register reads. A LATENCY_MAX write beside a latency update has no rule and no test. |
| Not run to the end | `make soak` stopped at its former 30-minute wall-clock limit at about cycle 245,000 of 1,561,209 (51 windows, all equal to the model, latency 3,777 to 3,780). The limit now grows with the cycle watchdog, and a full soak takes about 3.5 hours on a loaded machine. The RTL match of `make quality` covered 550 of its 1,000 engine windows. |

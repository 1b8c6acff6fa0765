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

## Layout

| Folder | Content |
|---|---|
| `rtl/` | the design, one module per file, `tol_top.f` lists the sources |
| `dv/model/tolmodel/` | bit-exact and float64 reference model, table compiler, stimulus |
| `dv/tb/`, `dv/tests/` | testbenches and the pytest tests that run them |
| `dv/protocol/` | Murphi models of the round-tag rules and the posterior pipeline |
| `dv/mutants/` | mutant table (deliberate test bugs) and its scripts |
| `doc/` | specification, architecture, design review, verification plan |
| `syn/` | elaboration script |
| `sw/` | register header |

## Use

The test command is `make lint elab test mutants`, which `.ci/run` calls after
installing NumPy, SciPy, galois, pytest and pytest-xdist with pip. Verilator,
slang and Yosys come with the machine. `make model` runs the
Murphi models with rumur (Debian package `rumur`) and is not part of CI.

## Status

Every unit of the architecture is written and wired into `tol_top` with its
final ports. The whole top lints clean in Verilator (`-Wall`) and slang at the
full size and at the small instance, and Yosys elaborates it without latch,
loop, undriven or multiply driven net (`make lint`, `make elab`; the full-size
elaboration is `make elab-full`). Samples go in and records come out end to
end, with both schedules, both check rules, restarts with decimation, table
loading and swaps through the real ports, drain, flush and reset in traffic.

The following table gives the figures measured so far and the make target
that measured each.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| LLR error against SciPy float64, 65,536 codes x 32 sigmas | 0.25 | 0.134 worst | `test` (`test_gkp_llr`) |
| Window latency, default table, W 12, C 6, cap 24, layered | 4,608 cycles | 3,627 to 3,778 | `test` (`test_top`) |
| Window latency, flooding | 4,608 cycles | 3,627 to 4,215 | `test` (`test_top`) |
| Engine cycles for 24 layered iterations, start to done | | 3,520 | `test` (`test_engine`) |
| Iteration length, default table, dependency stalls | | 144 cycles, 0 stalls | `test` (`test_engine`) |
| Bit-exact vs float64 model failure rate, 20,000 windows at sigma 0.29 | 1.25 | 1.19 (model against model, not yet RTL-matched on 500 windows) | not in `make` |

The decoding-quality figure was measured once with
`python3 -m tolmodel.floatmodel` from `dv/model` and is not part of CI.
Synthesis, layout, coverage and formal proofs have not been run.

## Known issues

The following table lists every failing test, missed target, unfinished
feature and known weakness. A failing test stays in the suite, marked as an
expected failure with the reason below, so CI runs it and reports it.

| Item | Reason |
|---|---|
| `test_top` cases `variants[w2_c1]` and `drain_with_backlog` (expected failures) | The model decodes each window in the cycle its last round closes, so under backlog at C = 1 it splits the last rounds before a drain into one more window than the design does. Both commit every round once, as section 5.3 allows, but the records differ. |
| Latency at W 2, C 1 | Up to 7,121 cycles in `test_top` (reported, not checked). The bound is specified for the default configuration, which measures 3,778 at most. |
| `test_frontend_unit` case `ingest_full_rate_skips` (expected failure) | Long tag skips repeated at full rate fill the 32-item ingest queue, and the third skip is dropped as CORRUPT_TAG where the specification creates its rounds. |
| Mutant rows of `tol_window`, `tol_decimate` and `tol_graph` not in CI | Mutant M16 (reset of the queue-limit scan) survives `test_frontend_unit`, which has no flush while windows are queued, and M31 (flush of the candidate tracker) survives the engine cases, which never flush. Each needs that test before its unit's rows join CI. Graph mutants M26 and M28 had not finished a run under the engine cases' cycle watchdog, so the graph rows wait for one. |
| Decimation candidate in the model | The specification and the design break ties on min(\|L\|, 255), the model on the full \|L\|. They can differ when every candidate is at 255 or more, which no test has reached. |
| Resynchronization after a rate-limited attempt | It inserts CONFIRM - 1 erased rounds whatever the number of candidate rounds dropped, so the time base ends one round short per failed attempt. |
| Round-tag Murphi model | A rate-limited resynchronization keeps the old candidate in the model, the new one in the specification. |
| Iteration length of odd slot counts in the compiler | `compiler.simulate` still places the idle cycle after the iteration and gives one cycle less (106 for the cube8 table, against 107). CFG_COST is then one low, and the budget uses the measured length from the first iteration on. |
| Flooding issue rate | A flooding iteration waits for the previous count, so it takes 165 cycles on the default table instead of 144. The latency bound is still met (4,215 at most). |
| Restart overhead | Draining a running iteration before a restart can take more than the 64 cycles the budget reserves. |
| Not run | synthesis and timing, layout (no make targets yet), coverage, formal proofs, the gate-level run, a ring-overflow test, the 2,000-round throughput soak (`TOL_LONG=1`), and the decoding-quality target with the design matched on 500 windows. The check processor's box-plus stage holds two 12-bit adds, the bank arbiter chains its requests, and the variable lanes keep about 131 kbit of delay line in flops; none of these has been timed. |
| Table read-back | Reads of the check map, group and layer tables return only the defined fields, and a read of the active noise copy can wait as long as beats keep reading it. |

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
| `dv/coverage/` | coverage switch, cover points, exclusions and report |
| `dv/quality/` | decoding-quality run against the engine RTL and the float64 model |
| `formal/` | SymbiYosys harnesses, their deliberate faults and results |
| `syn/` | elaboration, synthesis and timing scripts, SDC |
| `doc/` | specification, architecture, design review, verification plan |
| `sw/` | register header |

## Use

The test command is `make lint elab formal test mutants`, which `.ci/run`
calls after installing NumPy, SciPy, galois, numba, pytest and pytest-xdist
with pip. Verilator, slang, Yosys and SymbiYosys come with the machine. The
following targets run outside CI: `make model` (Murphi models, Debian package
`rumur`), `make coverage`, `make quality` and `make synth` (Yosys and OpenSTA
with the ASAP7 platform of the OpenROAD flow in `$FLOW_HOME`).

## Status

Every unit of the architecture is written and wired into `tol_top` with its
final ports. The whole top lints clean in Verilator (`-Wall`) and slang at the
full size and at the small instance, and Yosys elaborates it without latch,
loop, undriven or multiply driven net (`make lint`, `make elab`; the full-size
elaboration is `make elab-full`). Samples go in and records come out end to
end, with both schedules, both check rules, restarts with decimation, table
loading and swaps through the real ports, drain, flush, ring overflow and
reset in traffic. Every row of the mutant table runs in CI. The ring-overflow
case runs with the cycle budget and the latency bound off and a cap of 96
iterations, so its windows leave 14,071 to 33,073 cycles after their last
sample, as that configuration allows.

The following table gives the figures measured so far and the make target
that measured each.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| LLR error against SciPy float64, 65,536 codes x 32 sigmas | 0.25 | 0.134 worst | `test` (`test_gkp_llr`) |
| Window latency, default table, W 12, C 6, cap 24, layered | 4,608 cycles | 3,627 to 3,778 (3,816 with output backpressure, 4,035 after a corrupt tag) | `test` (`test_top`) |
| Window latency, flooding | 4,608 cycles | 3,627 to 4,215 | `test` (`test_top`) |
| Engine cycles for 24 layered iterations, start to done | | 3,520 | `test` (`test_engine`) |
| Iteration length, default table, dependency stalls | | 144 cycles, 0 stalls | `test` (`test_engine`) |
| Proofs and deliberate proof faults | all pass, all caught | 33 of 33 proofs, 14 of 14 faults | `formal` |
| Mutants (deliberate test bugs) | every row killed, at most 2 waived | 28 killed, 2 waived, of 30 | `mutants` |
| Setup slack, slow corner, 2,604 ps, units synthesized alone | 0 ps or more | see below | `synth` |
| Bit-exact vs float64 model failure rate, 20,000 windows at sigma 0.29 | 1.25 | 1.19 (model against model, not yet RTL-matched on 500 windows) | not in `make` |

The decoding-quality figure was measured once with
`python3 -m tolmodel.floatmodel` from `dv/model`, before `make quality`
existed. `make synth` has run for six units at the default size, from the RTL
as it stood before the change that carries skipped rounds on a round's first
beat (memory arrays as black boxes, ideal clock, no wire load). The following
table gives its results.

| Unit | Cells | Setup slack, slow | Hold slack, fast |
|---|---|---|---|
| `tol_iterctl` | 5,203 | +524 ps | +27 ps |
| `tol_decimate` | 8,194 | +443 ps | +27 ps |
| `tol_graph_hazard` | 6,999 | +373 ps | +27 ps |
| `tol_gkp_llr` | 69,726 | +501 ps | +27 ps |
| `tol_commit` | 52,458 | +736 ps | +27 ps |
| `tol_ingest` | 66,392 | -1,866 ps | +27 ps |

## Known issues

The following table lists every failing test, missed target, unfinished
feature and known weakness. A failing test stays in the suite, marked as an
expected failure with the reason below, so CI runs it and reports it. No
test is marked as an expected failure at present.

| Item | Reason |
|---|---|
| `tol_ingest` timing | Setup fails by 1,866 ps at the slow corner (`make synth`). The tag difference, the erased-round count, the round creation, the free-slot compare and the item queue level are computed in one cycle. Its 32 x 337 item queue (10,784 bits) is kept as flops, above the flow's 4,096-bit memory limit. |
| Synthesis not finished | `tol_vnp`, `tol_csr`, `tol_cnp`, `tol_msgmem`, `tol_graph_seq`, `tol_window` and the full `tol_top` have not been synthesized, so the check processor's box-plus stage (two 12-bit adds), the bank arbiter's request chain and the variable lanes' 131 kbit of flop delay line are untimed. |
| Restart overhead | Draining a running iteration before a restart is worked out from the pipeline as up to one iteration, one layer's write phase and about 75 cycles, against the 64 cycles the budget reserves, so a restart near the deadline can end after it. |
| Flooding issue rate | A flooding iteration waits for the previous count, so it takes 165 cycles on the default table instead of 144. The latency bound is still met. |
| Latency at W 2, C 1 | Up to 4,338 cycles in `test_top` (reported, not checked). The bound is specified for the default configuration. |
| Drain-split check | The top-level checker decides which split section 5.3 gives from the port timing, assuming a window starts within 64 cycles of its start conditions and a readout ends within 32 cycles before its record's last beat. The specification gives no such figures, and a request inside that interval accepts either split. |
| Resynchronization after a rate-limited attempt | It inserts CONFIRM - 1 erased rounds whatever the number of candidate rounds dropped, so the time base ends one round short per failed attempt. |
| Round-tag Murphi model | At the default bucket of two tokens the model never reaches a rate-limited resynchronization. Two runs at three tokens were added to `make model` and have not been run. |
| Formal scope | Proofs cover the FIFO and the two arbiters. Window and record order through `tol_commit` and the round numbering of `tol_ingest` have no proof. |
| Not run | layout (`make pnr` does not exist yet), the gate-level run, the coverage figure (`make coverage` is built but has not completed a run), the 2,000-round throughput soak (`TOL_LONG=1`), and `make quality` (its 500-window RTL match has never run). |
| Table read-back | Reads of the check map, group and layer tables return only the defined fields, and a read of the active noise copy can wait as long as beats keep reading it. |

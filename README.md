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
KNOWN_ROWS

# Toliman-BP code and functional coverage

## 1 Measurement

Coverage is collected by a normal suite run with `TOL_COVERAGE=1` in the
environment, either `make test TOL_COVERAGE=1` (as CI runs it) or `make
coverage`, which runs the suite that way itself before it reports. With that
variable set, `dv/tests/vsim.py` verilates every testbench with
`--coverage-line --coverage-user`, adds `dv/coverage/tol_cover.sv` to its
sources, and gives every testbench run its own data file,
`build/<prefix>/coverage/<build>-<id>.dat`, named with
`+verilator+coverage+file+`. A run record beside it in `runs/` names the file
the run should leave. When the run starts, `dv/tests/conftest.py` removes the
data of the previous run and writes `suite.json` with the pytest arguments and
a digest of every file of `rtl/`. When the run ends it adds the exit status and
the number of tests. Without the variable the builds and runs are unchanged.

Every testbench run must go through `vsim.run`, which also sets the
Verilator seed and, with coverage, stretches the run's wall-clock limit four
times, because a coverage build simulates about four times slower. The cycle
watchdogs of the testbenches are unchanged. A run made around it would leave its data in `coverage.dat`
in its own folder, so the report fails when it finds such a file written
since the suite started.

A run that stops on an error writes no data file, because Verilator ends
before it writes one. A test that requires its run to stop that way (the late
range check of `test_ram`) passes `expect_failure=True` to `vsim.run`, which
puts the flag in the run record. The report lists such runs and accepts the
missing file only for a flagged run that exited non-zero. Any other run
without its data file fails the report.

`make coverage TOL_COVERAGE=1` only reports the data of the last such run.
This is how CI gets its coverage from its one suite run.

`dv/coverage/report.py` then merges the data files with
`verilator_coverage --write` into `merged.dat` and counts only points in files
of `rtl/`. Points are summed over instances, parameter sets and testbenches, so
a point counts as covered when any run reached it in any instance. The report
is printed and kept in `build/<prefix>/coverage/report.txt`.

The figures are defined from Verilator's points as the following table shows.

| Figure      | Counted items                                                                                   | Covered when                        |
|-------------|-------------------------------------------------------------------------------------------------|-------------------------------------|
| Lines       | source lines inside the statement range (`S` field) of any line or branch point                 | any point holding the line counted  |
| Branches    | every line or branch point except a block entry: `if`, `else`, `elsif`, `case`, `cond_then`, `cond_else` | the point counted at least once     |
| Cover point | one `cover property` of `tol_cover.sv`, summed over every instance and run                     | the sum is nonzero                  |

An `else` point without an `S` field is the implicit arm of an `if` without
`else`. It holds no statement line, so it counts as a branch only.

## 2 Targets

Lines and branches of `rtl/` must each reach 90 %, and every cover point must
be hit. `make coverage` fails when a figure is short, and also when
`suite.json` is missing or records a failed or unfinished run or a run of
less than the whole of `dv/tests`, when a recorded run left no data file,
when a line of the merged data does not parse, when a module file of
`rtl/tol_top.f` with procedural code has no points, when an exclusion row has
no reason or matches no point, or when a cover point of `cover_points.tsv` is
missing from the data. Points are mapped to the current source text, so the
report also fails when a file of `rtl/` has changed or been added since the
suite started.

Verilator 5.052 puts no points in the functions of a package, so the
saturation functions of `tol_pkg.sv` are counted nowhere and that file is not
required to have points.

Verilator 5.052 also never counts an `if`, `else` or `case` arm whose only
statement is a `return`, because it places the arm's counter after the jump
out of the function. A small module run with `--coverage-line` counted such
arms 0 times, and the same arms written as assignments to a result variable
as often as they ran. These points stay missed. The report marks them
`(return arm)` in `missed.txt` and counts them per file in its `ret` column,
so that they are not taken for untested code. The functions that have them
are `read_view` of `tol_csr`, the address and owner functions of
`tol_csr_table`, `pick` of `tol_decimate`, `clamp_entry` of `tol_gkp_llr`,
the pointer increments of `tol_fifo`, `tol_cnp` and `tol_vnp`, and
`tail_mask` of `tol_commit`.

## 3 Exclusions

Exclusions are listed in `exclusions.tsv`, one row per rule with the file
(`*` for every file), the line, and the reason. The line is a line number, a
`/regular expression/` matched against the source line of the point,
`ifndef SYNTHESIS`, which takes every point inside an `` `ifndef SYNTHESIS``
block, or `function NAME`, which takes every point from the header of that
function to its `endfunction`. A line number or pattern may be followed by one
point kind (`cond_then`, `else` and so on) to take only that arm of a line that
holds several. The report gives the number of points each row removed.

Every row except `ifndef SYNTHESIS` states that its points can never be
reached, so the report fails when one of them was, because the row would then
hide live code. A `function` row is used only for a constant function, one
that sizes an instance at elaboration and is never called while a testbench
runs. Verilator still places points in it. A pattern row takes the `default`
arm of a state machine only where no value of the register can select it. In
`tol_commit`, `tol_csr_table` (writes) and `tol_graph_tables` every encoding
of the state is a named state with its own arm. In `tol_iterctl` the case is
clocked in the block that resets the state, so it never sees the value from
before reset. The other `default` arms of state machines are left in, because
a combinational case can see the random state from before the first reset
edge. Those of `tol_csr`, `tol_gkp_llr`, `tol_window` and `tol_commit`
(sections) were reached that way. Two arms are excluded by their kind. The
kill arm of `tol_vnp` is never taken because `tol_bp_engine` ties
`i_write_kill` to 0, and the saturation of the stale count in `tol_iterctl`
cannot be reached because a run of at most 255 decisions leaves the count at
253 or less when it is read. One row takes a line by its number, the implicit
`else` of `if (accept_in)` inside `if (create)` in `tol_ingest`, because the
same text appears on a line whose `else` is reached. `accept_in` is set
whenever `create` is.

## 4 Cover points

Each row of the test plan's cover point table is split into cover properties
in `tol_cover.sv`, bound into the RTL module that decides the case.
`cover_points.tsv` maps every property to its module and plan row. The
binds only read signals of the module they are bound into, and a bind whose
module a testbench does not compile is dropped.

Three rows of the plan have no cover point where they first seem to arise,
because the case cannot occur there (section 3 of `doc/verification.rst`). The
LLR of `tol_gkp_llr` never saturates, so saturation is observed at the
posterior write of `tol_vnp`. A tag that advances on every beat creates no
round, so it is observed as held beats that replace each other. A flooding
iteration is granted only after the previous one is decided, so no iteration
is granted or in flight at a flooding convergence, and only the convergence is
observed. The report has no exclusion for a cover point, so a point that no
input can reach is left out of `cover_points.tsv` and `tol_cover.sv`, with its
reason in the plan.

Some rows are observed through a signal that stands for the case in the
design. These readings are listed in the following table.

| Cover property              | Reading in the RTL                                                                                   |
|-----------------------------|------------------------------------------------------------------------------------------------------|
| `c_wrap_boundary`           | a live lane of a beat entering `tol_gkp_llr` with x = -4096, the value both codes wrap to            |
| `c_posterior_sat_high`, `c_posterior_sat_low` | a valid posterior write of `tol_vnp` at +511 or -511, the values a sum out of range is clamped to |
| `c_rounds_out_of_order`     | a late beat after the open round was created across a skipped tag                                    |
| `c_tag_bit_within_gap`      | a held beat whose tag differs in one bit from the open or next tag, dropped, within the gap limit     |
| `c_resync_restart`          | a resynchronization to a tag behind the open tag by more than the gap                                |
| `c_tag_advance_held`        | two successive good beats that are each held and each drop a held beat of the tag before their own  |
| `c_decimate_tie`            | two candidates of equal magnitude and different variable meeting in the running minimum of `tol_decimate` |
| `c_drain_w12_c1_backlog`    | a drain point reaching `tol_window` at W 12, C 1 with STATUS.BACKLOG nonzero                         |
| `c_drain_late`              | a drain point reaching `tol_window` while it is idle with fewer than W rounds left                   |
| `c_record_backpressure`     | an output record in which every beat waited at least one cycle for tready                            |

## 5 Results

`make coverage` prints the figures and keeps them in
`build/coverage/report.txt`, and every missed point with its source line in
`missed.txt` beside it.

No run of the whole suite with coverage has completed yet, so no figure for
the whole suite is quoted. One run was started with

    make test TOL_COVERAGE=1 JOBS=3 TOL_BUILD_JOBS=2 TOL_HEAVY_BUILDS=1 TOL_SIM_JOBS=2

on the shared eight-core machine at a load of 12 to 17, and it had not
finished when these notes were written. Its build and run times are given in
the following table, beside the same builds without coverage where they are
known.

| Item                            | With coverage | Without coverage  |
|---------------------------------|---------------|-------------------|
| `tb_engine` build, 2 jobs       | 1,124 s       | not measured      |
| `tb_top` build, 2 jobs          | 1,310 s       | 305 s with 4 jobs |
| `tb_ingest`, `tb_window` builds | 75 to 144 s   | 9 to 27 s         |
| `test_top` run `nominal_0.25`   | 566 s         | 143 s             |

The load of the machine is part of every figure, so the table does not give
the cost of coverage alone. With `TOL_HEAVY_BUILDS=1` the three heavy builds
(`tb_engine` of both types and `tb_top`) ran one after another, and every
pytest worker that held a heavy test file waited for them. `conftest.py` now
starts these builds in the pytest controller when a session starts.

A copy of its data taken while it ran, 122 data files from every light test
file, most engine cases and 12 top-level simulations, gave 3,433 of 3,512
lines (97.8 %) and 1,374 of 1,451 branches (94.7 %) over the files it
reached, with 41 of the 54 cover points hit. The lowest branch figures were
`tol_csr.sv` (79.3 %) and `tol_csr_table.sv` (84.1 %). The following table
lists the cover points not hit in that copy and what is known of each.

| Cover point                  | State                                                                          |
|------------------------------|--------------------------------------------------------------------------------|
| `c_swap_mid_window`, `c_flush_with_beats`, `c_reset_mid_traffic`, `c_drain_w12_c1_backlog`, `c_record_backpressure`, `c_zero_iterations` | their `test_top` simulations had not yet ended |
| `c_flooding_writes_dropped`  | its flooding engine cases had not yet all ended                                |
| `c_llr_sat_high`, `c_llr_sat_low` | cannot be reached (below) |
| `c_wrap_code_minus`, `c_tag_bit_beyond_gap`, `c_round_overflowed` | hit by the `tol_ingest` tests with the fixed binds (below) |
| `c_rounds_out_of_order`      | hit by `test_ingest_late_across_skipped_tag` (below), and the hits in this run come from the stale bind |
| `c_tag_every_beat`           | cannot be reached (below)                                                      |

That run was started before two fixes, and its report will show both. The
binds of `tol_ingest` still named `back`, `free_r`, `overflow_rounds` and
`entry`, which the pipelined `tol_ingest` no longer has, so Verilator made
them undriven implicit nets. The points `c_ring_full`, `c_round_overflowed`,
`c_overflow_entered`, `c_tag_bit_beyond_gap`, `c_resync_restart`,
`c_resync_jump`, `c_rounds_out_of_order` and `c_tag_every_beat` of that run
do not count. The ring points are now bound into `tol_ingest_ring`, and
`` `default_nettype none`` makes a missing name stop the build. A coverage
run of the 30 `tol_ingest` tests of `test_frontend_unit` and
`test_ingest_cover` with the fixed binds

    TOL_COVERAGE=1 TOL_BUILD_PREFIX=covingest python3 -m pytest -q -p no:cacheprovider \
        dv/tests/test_frontend_unit.py dv/tests/test_ingest_cover.py -k ingest
    TOL_COVERAGE=1 TOL_BUILD_PREFIX=covingest python3 dv/coverage/report.py

passed, and the report counted `c_wrap_code_minus` 9 times,
`c_round_all_clipped` once, `c_tag_bit_beyond_gap` 44 times, `c_ring_full`
5,397 times, `c_round_overflowed` 157 times and `c_overflow_entered` 163
times. The seeded runs of `test_top_modes` also ran outside `vsim.run`, so
their data is in `coverage.dat` files the report rejects.

A later run of the three directed tests below with the same variables and
`TOL_BUILD_PREFIX=covcover` passed, and its report counted
`c_rounds_out_of_order` twice and `c_tag_advance_held` 8 times.

    python3 -m pytest -q -p no:cacheprovider -n 2 dv/tests/test_ingest_cover.py \
        dv/tests/test_gkp_llr.py -k "late_across or every_beat or largest_magnitude"

`c_llr_sat_high` and `c_llr_sat_low` cannot be reached in `tol_gkp_llr`.
Because Cq is clamped to 17,872, the even minus odd difference lies between
-17,697 and +17,697 (LLR -277 to +277) over every X and every Cq, far from the
threshold of 32,736 (LLR 511). Even the largest value of the 15 bits of Cq
that the datapath reads, 32,767, gives only 32,592. `test_llr_largest_magnitude`
checks the bound on the model and drives the extreme beats, and every output
matched the model. The saturation branches of `tol_gkp_llr.sv` were still
counted (10 and 3 times in that run), so they are taken only in cycles
without a valid live lane, where `head_r` and the datapath registers, which
are not reset, hold stale or random values. The saturated LLR is therefore
also observed where a posterior is written, as `c_posterior_sat_high` and
`c_posterior_sat_low` of `tol_vnp`. A run of the four `test_msgmem` cases with
posterior updates (`-k "vnp or one_round"`, `TOL_BUILD_PREFIX=covvnp`) passed
and counted them 299 and 226 times.

`c_tag_every_beat` cannot be reached either. A round is created only by a
beat that confirms a held beat of its own tag (rule 6 of section 4.3 of the
interface specification), and that beat is accepted, not held. The next
good beat therefore finds no held beat and cannot create a round. A tag that
advances on every beat is seen instead as held beats that replace each other,
each dropped as CORRUPT_TAG, which `c_tag_advance_held` records and
`test_ingest_tag_every_beat` reaches.

## 6 Running

The targets and scripts are listed in the following table.

| Command                                   | Action                                                          |
|-------------------------------------------|-----------------------------------------------------------------|
| `make test TOL_COVERAGE=1`                | suite with coverage builds, data in `build/coverage`            |
| `make coverage TOL_COVERAGE=1`            | `report.py` on the data of the last such run                    |
| `make coverage`                           | suite with coverage builds, then `report.py`                    |
| `python3 dv/coverage/report.py`           | report of the data already in `build/<prefix>/coverage`         |

A run of part of the suite with `TOL_COVERAGE=1` replaces the data and is
reported as such, so its figures never pass. `TOL_BUILD_PREFIX` moves the
data to `build/<prefix>/` as for `make test`.

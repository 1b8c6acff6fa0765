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

The configuration file `dv/coverage/tb_off.vlt` turns line coverage off in
the testbenches of `dv/tb` and in the RAM macro models of `rtl/tol_macros.f`.
The report never counted those files, because the testbenches lie outside
`rtl/` and every line of a model is inside `` `ifndef SYNTHESIS``, so the
figures are unchanged. The models are instantiated several hundred times in
`tb_top`, and their counters cost about 5 % of a top-level run.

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
be hit. The files of the post-processing unit (`tol_osd*.sv`) are held to the
same 90 % of lines and of branches on their own, and the report prints their
figure below the total (`UNITS` in `report.py`). `make coverage` fails when a
figure is short, and also when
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
are `read_view` of `tol_csr_regs`, the address and owner functions of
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
`tol_commit`, `tol_csr_table` (writes), `tol_graph_tables` and `tol_graph_columns` every encoding
of the state is a named state with its own arm. In `tol_iterctl` and `tol_osd` the case is
clocked in the block that resets the state, so it never sees the value from
before reset. The `else` arm of the leaf loads of the adder trees of
`tol_osd_checks`, `tol_osd_seeds` and `tol_osd_vars` takes the padding leaves
of a tree sized to the next power of two. COL_CHECKS_MAX, NCP and VARS
are powers of two in every build of the suite, so there is no padding leaf. The other `default` arms of state machines are left in, because
a combinational case can see the random state from before the first reset
edge. Those of `tol_csr`, `tol_gkp_llr`, `tol_window` and `tol_commit`
(sections) were reached that way. One arm is excluded by its kind. The
saturation of the stale count in `tol_iterctl` cannot be reached because a
run of at most 255 decisions leaves the count at 253 or less when it is read. One row takes a line by its number, the implicit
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
| `c_osd_fail_seeds_vars`, `c_osd_fail_seeds_checks` | the decision of `tol_osd` after the sweep, with more than OSD_VARS (at most OSD_CHECKS) or more than OSD_CHECKS seeds |
| `c_osd_fail_vars`, `c_osd_vars_full` | the end of the variable gathering, with the list overflowed or holding exactly OSD_VARS variables |
| `c_osd_fail_checks`, `c_osd_checks_full` | the end of the matrix build, with the check list overflowed or holding exactly OSD_CHECKS checks |
| `c_osd_flush_in_sweep`, `c_osd_flush_after_sweep` | `i_flush` of `tol_osd` while it waits for the sweep, or in any later state before `o_done` |
| `c_osd_seed_records_full`   | a sweep layer with seeds that finds all OSD_VARS seed records in use, which only a run with more than OSD_VARS seeds reaches |
| `c_osd_budget_skip`         | an `o_done` of `tol_iterctl` with CFG_ALGO.OSD set, unconverged and budget-limited, and no `o_osd_start` since `i_start`, read on its ports alone |

## 5 Results

`make coverage` prints the figures and keeps them in
`build/coverage/report.txt`, and every missed point with its source line in
`missed.txt` beside it.

### 5.1 Whole-suite run

One run of the whole suite with coverage has finished. It ran on a clone of
the design before the cover tests, the exclusions and the report changes
described in this file were added, with

    make test TOL_COVERAGE=1 JOBS=4 TOL_BUILD_JOBS=3 TOL_HEAVY_BUILDS=2
    make coverage TOL_COVERAGE=1 JOBS=4

on the shared eight-core machine at a load of about 20. The following table
gives its figures.

| Figure             | Measured                                    | Target            |
|--------------------|---------------------------------------------|-------------------|
| `make test`        | 4,491 s, 301 passed, 3 failed, 3 skipped    | every test passes |
| `make coverage`    | 12 s, failed                                | passes            |
| Lines of `rtl/`    | 3,564 of 3,635 (98.0 %)                     | 90 %              |
| Branches of `rtl/` | 1,419 of 1,489 (95.3 %)                     | 90 %              |
| Cover points       | 51 of 57 hit                                | every point       |

The three failed tests are the degenerate-pair tests of `test_top_modes`.
Their seed-1 simulation (cycle watchdog at 90,520 cycles) reached its
wall-clock limit of 1,810 s at about 30 cycles per second and left no data.
The late range check of `test_ram` stops on an assertion and left no data,
as it always does. Both are handled now (section 1). The cover points that
run missed are listed in the following table.

| Cover point                                                  | Handling                                                                 |
|--------------------------------------------------------------|--------------------------------------------------------------------------|
| `c_llr_sat_high`, `c_llr_sat_low`, `c_tag_every_beat`, `c_flooding_writes_dropped` | no input reaches them, removed with the reason in the plan (section 4)   |
| `c_zero_iterations`                                          | `test_cover_engine`, a cap of 0                                          |
| `c_record_backpressure`                                      | `test_cover_top`, 98 % output backpressure                               |

Of the 70 missed branch points, 45 are return arms (section 2). They alone
keep three files below 90 % of branches: `tol_csr.sv` (79.3 %, all 25 of its
missed points), `tol_csr_table.sv` (84.5 %, 11 of 13) and `tol_decimate.sv`
(81.2 %, 3 of 3). The other 25 points are listed in the following table.

| Points                                                       | Case                                                                     | Handling                     |
|--------------------------------------------------------------|--------------------------------------------------------------------------|------------------------------|
| `tol_commit.sv` 122, 462 (both arms), 468                    | a flush while a record's words are collected, records with M_X or M_Z 0  | `test_cover_csr`             |
| `tol_graph_tables.sv` 395, 398                               | a group table write with one byte strobe                                 | `test_cover_engine`          |
| `tol_iterctl.sv` 489, 657, 660                               | a saturated iteration count, no credited state, the best state from the priors of an earlier run | `test_cover_engine` |
| `tol_msgmem_msg.sv` 264                                      | an iteration whose message words fill the whole memory                   | `test_cover_msgmem`          |
| `tol_window_rounds.sv` 134                                   | a round opened across skipped slots that wrap past the end of the ring   | `test_cover_top`             |
| `tol_commit.sv` 140, `tol_csr_table.sv` 229, `tol_graph_tables.sv` 186, `tol_iterctl.sv` 327, 432, `tol_ingest.sv` 470, `tol_vnp.sv` 304 | no input reaches them | excluded (section 3) |
| `tol_csr_table.sv` 367                                       | `default` arm of the read state machine, seen only before reset          | left missed                  |
| `tol_ingest.sv` 113                                          | CFG_INGEST.CONFIRM written as 0, outside the specified 1 to 15           | left missed                  |
| `tol_graph_seq.sv` 554, `tol_iterctl.sv` 591                 | an iteration of 65,536 cycles or more, where 16-bit lengths saturate     | left missed                  |
| `tol_iterctl.sv` 477                                         | a granted iteration cancelled by a decision that stops the run          | left missed                  |
| `tol_graph_seq.sv` 324                                       | the first row word of a group requested only after it became current     | left missed                  |
| `tol_graph_hazard.sv` 146                                    | the end of a layer whose group is at or above G_MAX                      | left missed                  |

### 5.2 Cover tests

Each new cover test was run with coverage on its own testbench and reported
into its own prefix, for example

    TOL_COVERAGE=1 TOL_BUILD_PREFIX=covcsr python3 -m pytest -q -p no:cacheprovider \
        dv/tests/test_cover_csr.py
    TOL_BUILD_PREFIX=covcsr python3 dv/coverage/report.py

Such a report fails as a partial run, and only the counts of the points were
read from it. The following table gives them.

| Test file                                   | Result                     | Points reached (count)                                                                 |
|---------------------------------------------|----------------------------|----------------------------------------------------------------------------------------|
| `test_cover_csr.py`                         | 4 passed                   | `tol_commit.sv` 122 (7), 462 if (8), 462 else (9), 468 `cond_else` (6)                  |
| `test_cover_engine.py`, the three cases     | 2 passed, 1 failed         | `c_zero_iterations` (2), `tol_iterctl.sv` 489 else (255), 657 (2), 660 `cond_else` (3) |
| `test_cover_engine.py::test_cover_group_strobes` | passed                | `tol_graph_tables.sv` 395 else (1), 398 else (1)                                       |
| `test_cover_msgmem.py`                      | passed                     | `tol_msgmem_msg.sv` 264 `cond_then` (4)                                                |
| `test_cover_top.py` (plans run by hand, below) | 5 and 5 records equal to the model | `c_record_backpressure` (4), `tol_window_rounds.sv` 134 else (1)        |

The two plans of `test_cover_top` were simulated on a copy of the `tb_top`
coverage build of the whole-suite run, which has the same RTL and the bind
file before the four points were removed, through `topenv.Batch` and the
model replay of the test, because no slot was free for a `tb_top` coverage
build of its own.

Without coverage the new files were also run as `make test` runs them:
`test_cover_csr` 4 passed, `test_cover_engine` 3 passed and 1 expected
failure, `test_cover_top` 2 passed through its own `tb_top` build, and
`test_ram` with the flagged run passed.

The failed case, `cover_flooding_prior_best` (flooding, a cap of 1, three
restarts), failed on the design of those runs. When the best state was the
priors state of a run before the last, the restart fix changed the first
decimated prior before the priors were copied into the best-decision bits, so
one decision per window differed from the model (variables 0, 128 and 138 of
the three windows, which the model commits as 0). The fix now keeps the old
prior sign in that word's best-decision bit, and the case passes without
coverage (`python3 -m pytest -q -p no:cacheprovider dv/tests/test_cover_engine.py`).
Its coverage counts above were not measured again.

Merged with the data of the whole-suite run, the data of these runs gives
3,574 of 3,631 lines (98.4 %), 1,430 of 1,482 branches (96.5 %) and all 53
cover points. The whole-suite figure itself comes from the next run
of `make test TOL_COVERAGE=1` and `make coverage TOL_COVERAGE=1`.

### 5.3 Post-processing

The files of `tol_osd` and the OSD cover points were measured on the design
of that commit with coverage runs of the two test files that reach them, each
into its own prefix, and a report on the data of both:

    TOL_COVERAGE=1 TOL_BUILD_PREFIX=covosd taskset -c 2-7 python3 -m pytest -q \
        -p no:cacheprovider -n 2 --dist loadfile dv/tests/test_osd.py
    TOL_COVERAGE=1 TOL_BUILD_PREFIX=covtop taskset -c 2-7 python3 -m pytest -q \
        -p no:cacheprovider dv/tests/test_cover_osd.py

The data files and run records of `covosd` and `covtop` were copied into one
folder and reported with `report.py`. That report fails as a partial run, and
only its figures for `tol_osd` and its OSD points were read. The following
table gives them.

| Figure                                     | Measured                                  | Target      |
|--------------------------------------------|-------------------------------------------|-------------|
| `test_osd`                                 | 16 passed                                 | every test passes |
| `test_cover_osd`                           | 1 passed, 3 records equal to the model    | every test passes |
| Lines of `tol_osd*.sv`                     | 533 of 533 (100.0 %)                      | 90 %        |
| Branches of `tol_osd*.sv`                  | 159 of 159 (100.0 %)                      | 90 %        |
| OSD cover points                           | 17 of 17 hit                              | every point |

`test_cover_osd` alone hits only `c_osd_budget_skip` (6 times, both types of
3 windows), and `test_osd` the other 16. Before the seed-count case and the
exclusions of section 3, `test_osd` gave 529 of 535 lines (98.9 %) and 157 of
163 branches (96.3 %) of these files. The case took the branch of more than
OSD_VARS seeds at the decision of `tol_osd` and the dropped layer of
`tol_osd_seeds`, and four points are excluded as unreachable.
`test_top_osd` was not run with coverage, so its share of these figures was
not measured, and the whole-suite figures of section 5.1 do not include the
OSD points.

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

# Mutant table

The mutant table measures whether the unit testbenches notice a fault in the RTL. Every row
is a deliberate test bug: one line of a unit's RTL with one operator changed. A row is only
ever applied to a copy of the repository made for that run. It is never a switch, define or
parameter in the product, and the RTL in the repository is never edited by a run.

## Table

`table.tsv` is written by `scripts/mutants.py draw`, and its first line says so. Its columns
are listed below.

| Column | Contents |
| --- | --- |
| `id` | Row name (`M01`, `M02` and so on), never reused |
| `file` | RTL file that holds the line |
| `line` | Line number when the row was drawn |
| `old` | Text of the line without its indentation |
| `new` | The same text with the fault applied |
| `operator` | Operator from the fixed list that made the fault |
| `kind` | `control` or `data`, from the operator's group |
| `test` | Test that must catch the fault: `unit-<unit>` is that unit's testbench, and any plusargs after it select a shorter part of the bench |

The table is committed before any run of its rows. A row leaves the table only when it does not
build or its line is gone, and a later draw only appends rows.

## Drawing rows

You draw rows for one unit at a time, with a fixed seed:

```
python3 scripts/mutants.py draw rks_iq --control 2 --data 1 --seed 20261220
```

The candidates are the simulated design lines of the unit's RTL files (`rtl/<unit>.sv` and
`rtl/<unit>_*.sv`). Comments, declarations, parameters, loop headers, assertion macros, code under
`ifndef SYNTHESIS` and elaboration checks are left out, and so are lines whose text appears
twice in their file, because a run finds a moved line again by its text. A line is a candidate
of a kind when an operator of that kind applies to its code. `shuf`, fed from the seed, picks the
lines, and the first matching operator in the list makes the fault.

| Kind | Operator | Fault |
| --- | --- | --- |
| control | ` == ` | ` != ` |
| control | ` != ` | ` == ` |
| control | ` && ` | ` \|\| ` |
| control | ` \|\| ` | ` && ` |
| control | `1'b1` | `1'b0` |
| control | `1'b0` | `1'b1` |
| control | ` & ~` | ` & ` |
| data | ` + ` | ` - ` |
| data | ` - ` | ` + ` |
| data | ` ^ ` | ` \| ` |
| data | ` < ` | ` <= ` |
| data | ` >= ` | ` > ` |

The 30 rows are split over the eleven units as follows, with 15 control and 15 data rows in
total. `rks_replay` has no line that a data operator applies to, so both of its rows are control
rows.

| Unit | Control | Data |
| --- | --- | --- |
| rks_alloc | 1 | 1 |
| rks_ckpt | 1 | 2 |
| rks_disp | 1 | 2 |
| rks_exu | 1 | 2 |
| rks_free | 1 | 2 |
| rks_iq | 2 | 1 |
| rks_prf | 1 | 2 |
| rks_regs | 1 | 1 |
| rks_replay | 2 | 0 |
| rks_rename | 2 | 1 |
| rks_rob | 2 | 1 |

## Finding a row's line

A row names its file, the line number at which it was drawn and the line's text. Its line is
found at that number when the text there still matches, and otherwise at the one line of the
same file whose text (without indentation) equals `old`. The line is gone when the file no
longer exists, when no line of it has that text, or when the line has moved and its text now
appears more than once, because the fault could then land on the wrong line. Only the row's own file is searched.

After the RTL of a unit changes, you remove the rows whose line is gone and report the rest
with

```
python3 scripts/mutants.py prune
```

which rewrites the table without the gone rows and changes no other row. `--dry-run` only
reports. You then draw the same number of control and data rows for that unit, so that the
split below still holds, and commit the table before any of the new rows run.

## Running rows

```
python3 scripts/mutants.py run --build build/mutants
```

The run first looks up every row's line in the working tree. A row's line is found by its number
or, when later edits moved it, by its unique old text in the same file, and a row whose line is
found in neither way is reported as line gone before anything is built. The run then copies the
working tree once, builds each named testbench on that copy and runs every test of the table on
it to show that it passes on the real RTL, and then gives every row its own copy. `--unit` limits
the run to the rows of the units listed, `--only` to the rows listed, and `--waive` names the
waived rows.

A test without plusargs needs no baseline run when `make test` passed the whole bench after the
last change of its sources (its `sim.f` files, the files of its `dv/unit` folder, `rtl/*.svh` and
the Makefile). `--baseline` names the folders of those runs, and `make mutants` passes
`build/unit` and `build/cov/unit`. When that run was a coverage build, the compiler cache
already holds the objects of the bench, and every row of the unit starts at once. Otherwise the
unit's first row runs alone before its others, so that its build fills the cache for them. The
rows of the units with the largest benches start first, so that the run does not end on a long
build.

Rows run side by side, each in a job slot. Under `make -jN`, as `make mutants` runs it, the rows
take make's job slots, and a row's C++ compile takes any slot that is free, so the last rows to
run use the cores that the others have left. Run by hand, the script runs `-j` rows at a time
(the core count by default), and each compiles in one job. When ccache is installed, the Makefile
passes it to Verilator's build as `OBJCACHE`, and every row shares one cache (`build/ccache` for
`make mutants`). A row then takes the objects of the files that its fault leaves unchanged from
the cache, which the test stage, the baseline or the unit's first row has filled, and compiles
only the rest (4 of the 28 compiles of the `rks_alloc` bench for M01 in a trial). Without
ccache, every row compiles its whole bench. The unit benches other than `rks_exu` and `rks_iq`
are compiled with `-O0`, because their compile, not their run, takes most of a row's time.
The `rks_iq` bench is Verilated without Verilator's gate pass (see the Makefile), because the
pass took about 6 of the 7 CPU minutes of the Verilation that each of its rows repeats.

| Verdict | Meaning | Fails the run |
| --- | --- | --- |
| killed | The testbench reported a failure, an assertion fired or its cycle watchdog expired | no |
| equivalent | The testbench passed, and eqy proved the mutated module equivalent to the real one | no |
| survived | The testbench passed, and eqy did not prove equivalence | yes, unless waived |
| no build | The copy did not build | yes, and the row leaves the table |
| line gone | The line is at neither its number nor a unique place in its file | yes, and the row leaves the table |
| time-out | The wall-clock limit (`--timeout`, 2,700 s) expired | yes |
| crash | The simulation ended without a verdict | yes |
| not run | The testbench fails on the real RTL, so its rows prove nothing | yes |

A build error, a wall-clock time-out or a crash is never counted as a kill. The last line of a
run reads `N passed, N failed`, where passed counts the rows that are killed, proved equivalent
or waived, and the line before it gives the killed rows alone. The run exits non-zero when
any row is neither killed, proved equivalent nor waived.

An equivalence proof is run again for every surviving row in every run. eqy reads the unit's RTL
file list with `read_slang` for the real and the mutated tree, takes the module of the row's
file as the top and proves each partition with SymbiYosys (smtbmc with bitwuzla, depth 4).

## Results

The 30 rows were last run together, each against the unit bench in its `test`
column, in the `make -j2 mutants` stage of one clean-copy run of `.ci/run`
limited to two cores of a shared machine. Every baseline was the passing run of
the test stage. The stage passed in 445 s with 876 CPU seconds, and its longest
row (M43 of rks_iq) took 94 s. 29 rows were killed and M34 survived, was not
proved equivalent by eqy and is waived (see below). The first failure that
killed each row is listed.

| Row | Unit | Kind | Verdict | First failure |
| --- | --- | --- | --- | --- |
| M01 | rks_alloc | control | killed | ICOUNT priority differs from the model |
| M02 | rks_alloc | data | killed | RTL assertion `a_window_cycle` |
| M03 | rks_ckpt | control | killed | Restored integer vector differs from the model |
| M04 | rks_ckpt | data | killed | RTL assertion `a_count_is_population` |
| M05 | rks_ckpt | data | killed | RTL assertion `a_count_is_population` |
| M12 | rks_free | control | killed | Allocation limit differs from the model |
| M13 | rks_free | data | killed | Occupancy differs from the model |
| M18 | rks_prf | control | killed | Ready bit differs from the model |
| M19 | rks_prf | data | killed | ALU operand differs from the model |
| M21 | rks_regs | control | killed | Register read differs from the model |
| M22 | rks_regs | data | killed | Register read differs from the model |
| M24 | rks_replay | control | killed | Offered shadow slot is not free |
| M25 | rks_rename | control | killed | Buffered need differs from the model |
| M26 | rks_rename | control | killed | Old destination mapping differs from the model |
| M27 | rks_rename | data | killed | Source operand valid bit differs from the model |
| M28 | rks_rob | control | killed | RTL assertion `a_walk_pending_not_running` |
| M30 | rks_rob | data | killed | RTL assertion of rks_rob_retire on commit slot 1 |
| M31 | rks_disp | control | killed | Thread eligibility differs from the model |
| M32 | rks_disp | data | killed | Thread eligibility differs from the model |
| M33 | rks_exu | control | killed | Multiplier result differs from the model |
| M34 | rks_exu | data | waived | Survived, not proved equivalent by eqy |
| M35 | rks_replay | control | killed | Clear and cancel masks differ from the model |
| M36 | rks_rob | control | killed | Walk slot differs from the model |
| M37 | rks_disp | data | killed | Port steering differs from the model |
| M38 | rks_exu | data | killed | Multiplier result differs from the model |
| M39 | rks_free | data | killed | Allocation limit differs from the model |
| M41 | rks_prf | data | killed | FP write-back trace differs from the model |
| M43 | rks_iq | control | killed | Issue slot differs from the model |
| M44 | rks_iq | data | killed | Issue slot differs from the model |
| M45 | rks_iq | control | killed | ALU2 short-wait flag differs from the model |

Each unit bench is still the shortest test of its rows, because a bench runs
in under 20 s and its rebuild, not its run, takes most of a row's time, so no
row names a part of a bench.

## Equivalent rows

No row of the current table is proved equivalent. M06, which eqy proved
equivalent, left the table with the other rows whose lines are gone.

## Rows that left the table

M06, M07, M08, M09, M10, M11, M14, M17, M23 and M29 left the table because
their lines are gone from the RTL after the squash was moved to a register and
admission was rebuilt. M31 to M40 were drawn to keep thirty rows, with the same
split of control and data rows, and committed before they were run.

M20 left the table because its line is gone from rks_prf, whose read-port
arbitration moved to the select stage of rks_iq. M41, a data row of rks_prf,
was drawn to replace it and committed before it was run.

M15, M16 and M40 left the table because their lines are gone from rks_iq,
whose queue, read-port and select logic was rewritten and split into
rks_iq_pipe, rks_iq_need and rks_iq_age. M42 and M43 (control) and M44 (data)
were drawn from all rks_iq files with `prune` and `draw rks_iq --control 2
--data 1 --seed 20261220` and committed before they were run.

M42 left the table because its line is gone from rks_iq_queue. The count of
selected entries that leave now reads each part's request instead of its
grant, so that fill-pending stays out of the release count. M43 and M44 are
unchanged (M44 has moved within rks_iq_read and is found by its text). M45,
a control row of rks_iq, was drawn in its place with `draw rks_iq --control 1
--data 0 --seed 20261221` and committed before it was run.

## Waivers

| Row | Line | Reason |
| --- | --- | --- |
| M34 | `count_q < COUNT_W'(ITERATIONS)` in rks_exu_div | The mutant adds one iteration step when the count reaches `ITERATIONS`, which is also the result cycle (`LAST_COUNT` equals `ITERATIONS`). The step lands at the edge that ends that cycle, after the result is taken, and changes only the quotient and remainder registers, which the next start overwrites before they are read. eqy cannot prove it, because those registers differ after the edge, and so does `result_o`, which shows them while `valid_o` is low. eqy compares the outputs in every cycle, so it cannot show an equivalence that holds only while `valid_o` is high. |

At most two rows may be waived, each with a reason in this section.

## Known weaknesses

The kind of a row follows its operator's group, not the role of the signal. M01 flips the
increment constant of an ICOUNT rank and is counted as a control row for that reason.

Five rows (M02, M04, M05, M28 and M30) were killed by concurrent assertions in the RTL, not by a
testbench compare. Whether the testbenches alone would catch these faults was not run.

The rows were run before the commits that added them to the table, against the rule that the
table is committed first. The committed tables are byte for byte the tables that were drawn
and run, so no row changed between its draw and its run. Later draws are committed before they
run.

# Mutants

Every row of `mutants.tsv` is a deliberate test bug: a one-line fault in the
RTL of one unit, kept to measure whether that unit's own test notices it. A
mutant is applied only to a copy of the tree under `build/mutants/<id>/tree`.
It is never a parameter, define or switch of the design, and the files in
`rtl/` are never edited by the mutant run.

## Table

| Column | Meaning |
|---|---|
| `id` | row name, `M01` upward, never reused |
| `file`, `line` | the line that is mutated |
| `kind` | `control` or `datapath` |
| `operator` | the fault from the fixed operator list |
| `old`, `new` | the line without its indentation, before and after the fault |
| `test` | the make test that must fail (`make run-<test>`) |
| `waiver` | `-`, or the reason the row may survive |

The table is committed before any of its rows is run. A row leaves the table
only when its mutant does not lint or build, or when its old text is gone from
its file. Where the text occurs more than once in the file, the line number
decides which occurrence is mutated, so a line number that has moved is
corrected in the table, and the row stays. Later draws only append rows, under
a comment line that records the draw.
The test of a row may be changed only to another test of the same unit, and
the row is run again on it. At most two rows carry a waiver. A waiver that
begins with `equivalent` is checked on every run by an eqy proof of the unit's
module with and without the fault.

## Drawing rows

Rows are drawn by `scripts/mutants.py draw --seed <seed> --count <n>
[<folder or file> ...]`. The script collects every candidate line of the named
folders and files (`rtl/fe`, `rtl/dma`, `rtl/seg`, `rtl/rr` and `rtl/core` when
none are named), shuffles the whole list once with `shuf`, and takes
the first `n/2` control lines (rounded down) and as many datapath lines as
make up `n`, in shuffled order. The random source for `shuf` is a byte stream
derived from the seed with SHA-256, so a draw is repeatable. Generated files
(`uln_code_rom_pkg.sv`) are never drawn from.

A candidate is a line of logic (an assignment, a condition, or a piece of a
continued expression) that at least one operator changes. Declarations, ports,
parameters, loop headers, block keywords and lines with strings or block
comments are skipped. A line counts as control when it holds an `if`, `case`
or `while` condition, names a state, valid or ready signal, or assigns a signal
that is reset, a single bit, or named like a handshake, counter, pointer or
arbitration signal. Every other line counts as datapath.

The operator of a row is the first one in this list, starting at position
`(id - 1) mod 16`, that changes the line's code (comments are left alone):

| Position | Operator | Change |
|---|---|---|
| 0 | negate condition | `if (c)` to `if (!(c))` |
| 1 | and to or | `&&` to `\|\|` |
| 2 | or to and | `\|\|` to `&&` |
| 3 | equal to unequal | `==` to `!=` |
| 4 | unequal to equal | `!=` to `==` |
| 5 | less to less-equal | `<` to `<=` |
| 6 | greater to greater-equal | `>` to `>=` |
| 7 | plus to minus | `+` to `-`, outside brackets |
| 8 | minus to plus | `-` to `+`, outside brackets |
| 9 | drop inversion | removes the first `!` or `~` |
| 10 | bitwise and to or | ` & ` to ` \| ` |
| 11 | bitwise or to and | ` \| ` to ` & ` |
| 12 | one to zero | `1'b1` to `1'b0` |
| 13 | zero to one | `1'b0` to `1'b1` |
| 14 | drop increment | removes `+ 1`, `+ 1'b1` or `+ 1'd1`, outside brackets |
| 15 | invert value | `<= x;` to `<= ~x;` for a lower-case name `x` |

Each operator changes its first match on the line only.

## Tests per unit

A row runs on the smallest build whose test reaches its line. Three unit
tests (`harq_unit`, `enc_core_unit` and `rr_unit`) run a 32-lane and a
384-lane build one after the other, and the datapath and channel memory
testbenches run a 32-lane and a 384-lane bench side by side. Each of them has
an `_l32` test that builds and runs only the 32-lane half, with the same case
files and checks. A new row of such a unit is drawn onto its `_l32` test. If
it survives there, it is run on the full test before it counts as survived,
and its test column is changed to the full test.

| RTL | Test | Full test |
|---|---|---|
| `rtl/fe/*` | `fe_unit` | |
| `rtl/dma/*` | `dma_unit` | |
| `rtl/seg/uln_crc.sv` | `seg_crc_unit` | |
| `rtl/seg/uln_seg_calc.sv`, `uln_seg_mul.sv`, `uln_seg_lift.sv`, `uln_seg_emit.sv` | `seg_calc_unit` | |
| other `rtl/seg/*` | `seg_chain_unit` | |
| `rtl/rr/*` | `rr_unit_l32` | `rr_unit` |
| `rtl/core/uln_qc_shifter.sv` | `datapath_shifter_l32` | `datapath_shifter` |
| `rtl/core/uln_cnu_min.sv`, `uln_cnu_upd.sv` | `datapath_cnu_l32` | `datapath_cnu` |
| `rtl/core/uln_chan_mem.sv` | `chan_mem_unit_l32` | `chan_mem_unit` |
| other `rtl/core/*` | `core_lanes32` | |
| `rtl/harq/*` | `harq_unit_l32` | `harq_unit` |
| `rtl/enc/uln_enc_core.sv`, `uln_enc_bank.sv`, `uln_enc_steps.sv` | `enc_core_unit_l32` | `enc_core_unit` |
| other `rtl/enc/*` | `encpath_unit` | |

The channel memory is tested by `chan_mem_unit`, because it drives both load
ports (fill and combine) and both decoder reads. `datapath_chan` leaves the
combine port idle, so a fault on a combine-port line could survive it
unnoticed. `encpath_unit` and `seg_chain_unit` are built at 384 lanes only.

## Running

`make mutants` runs every row that has no valid kill record (see below), up to
`MUTANTS_JOBS` rows at a time, each compiling with `MUTANTS_ROW_JOBS` jobs.
The defaults follow the processor count as the testbench job counts do:

| Processors | `MUTANTS_JOBS` | `MUTANTS_ROW_JOBS` |
|---|---|---|
| 1 to 7 | number of processors | 1 |
| 8 or more | half the number of processors | 2 |

The rows also take their slots from the jobserver of the calling make, so
`make -j2` never runs more than two compiles of the mutant run at once.
`make mutants-all` runs every row and ignores the records.

For each row the script copies the tree, applies the fault, runs `make
lint-default` and the unit's own lint target, builds the test with `make
build-<test>` and then runs `make run-<test> UNIT_PLUSARGS=+first_fail`. Every
unit testbench used by the table reads `+first_fail` and ends with `$fatal` at
its first failed check, except the one of `dma_unit`, whose checks end the
simulation with `$fatal` in every run. Without the plusarg the testbenches
count every failed check and report at the end. Verilator stops a
simulation at its first failed assertion, because its error limit is left at
the default of one. The builds
that contain a 384-lane model are compiled one at a time across all rows.
The model vectors that `rr_unit` reads do not depend on the RTL, so they are
generated once per run and copied into each row. Each test used by the table
is also run once on an unchanged copy.

When `ccache` is installed, every build of the run compiles through it, with
its cache in `build/mutants/ccache`. A copy differs from the others in one
line, so most of the C++ that Verilator generates for a test, and the
Verilator runtime, is compiled once per run and taken from the cache for every other
row of that test. The cache is kept between runs. A stale entry cannot be
used, because ccache hashes the generated sources and the compiler options.

The target prints one line per row and leaves `build/mutants/results.tsv` and
a log per row in `build/mutants/<id>/run.log`.

| Result | Meaning |
|---|---|
| `killed` | the test failed with its own verdict: a `FAIL` line of the testbench, its cycle watchdog, a failed assertion or a `$fatal` |
| `survived` | the test passed with the fault in place |
| `crashed` | the test exited non-zero without a verdict, for example on a simulator error, so it is no kill |
| `timeout` | a step ran past its wall-clock limit (`MUTANTS_TIMEOUT`, 1200 s for the test), which counts as survived until rerun |
| `not built` | lint or the test build failed, so the row must leave the table |
| `line gone` | the old text is no longer in the file, so the row must leave the table |
| `wrong line` | the recorded line does not hold the old text, which stands on other lines of the file, so the table's line number must be corrected |

The verdict is looked for in the output of `make run-<test>` and in the
simulation logs the run wrote. The `FAIL: <test> (exit <n>)` lines that the
run recipes of `core_lanes32` and `enc_core_unit` print on any non-zero exit
are not a verdict, since a crash produces them too.

Only the recorded line of a row is mutated. A row whose line no longer holds
its old text is reported as `wrong line` with the lines where the text now
stands, and is never applied to another occurrence. Both targets first run
`scripts/mutants.py check` (`make mutants-check`), which compares the line of
every row with its file, prints each row whose line does not hold its text
with the file, the recorded line and the lines where the text is found, and
fails on any such row. The target fails when a row survives or times out
without a waiver, when a row crashes its test, when a row did not build, lost
its line or names the wrong line, when more than two rows are waived, when eqy
does not prove a row waived as equivalent, or when a test fails on the
unchanged copy. The summary line counts waived rows as `waived`.
`scripts/mutants.py prune` removes the rows that the last run reported as not
built or line gone.

## Kill records

A row killed by a check of its test is recorded in `dv/mutants/kills.tsv`,
which is committed, with the SHA-256 of every input of the row and the
verdict line. A later `make mutants` takes the kill from the record without
building the row when the hash is unchanged, and otherwise runs the row and
rewrites its record after a new kill. A row that survives, crashes, times out
or does not build leaves the file unchanged, so it runs again on the next
call. The waived rows survive by design, so they have no record and run
every time. The baselines and the stored eqy proofs are checked on every run,
and the target fails on the same conditions with or without records.

The input files of a row are taken from its baseline. The build and the run
of each test on the unchanged copy run under `strace`, and every file of the
tree they open for reading is hashed, except outputs of the run (`build/`,
`__pycache__` and files it writes). This covers the makefiles, file lists,
RTL, checkers, benches, case files and the scripts that generate case files,
with the model modules they import. The list of a test's input files, each
with its SHA-256, is written to `build/mutants/base/<test>.inputs`, so that the
inputs of two runs can be compared with `diff`. `scripts/mutants.py run
--digests` runs only the baselines and prints the hash of every selected row
and whether its record still holds.

Python reads a module's source only when it has no bytecode for it, and the
baselines share one tree, so with bytecode written a model file would be
traced only by the test that compiled it first, and the hash would depend on
the order and timing of the baselines. Every make of the mutant run is
therefore started with `PYTHONDONTWRITEBYTECODE=1`. The hash also covers:

- the faulty file and the row as written in the table (old and new text, test)
- the build and run goals with `UNIT_PLUSARGS=+first_fail`
- the model vectors and `rr_unit` inputs shared across the copies, for the
  tests that read them, hashed as files rather than through the trace of
  their generators, which run only when the kept files are out of date. They
  are made in a folder named relative to the tree, because the vectors record
  their output folder in their first line.
- the versions of Verilator, g++, make and Python, and the name and version
  of every installed Python package

Seeds and other plusargs sit in the makefiles and are covered through them.
Because the baseline is traced on every run, a file that a test starts to read
is in the hash as soon as it is read. A changed line in one RTL file reruns the
rows of every test whose build reads that file. When `strace` is missing, every
row runs and no record is written. `scripts/mutants.py` itself is not in the
hash, so after a change to its verdict rules the records are renewed with `make
mutants-all`.

The make reads every included makefile, so a change to any of them, in
any unit, changes the hash of every row. Whoever changes a file in a row's
hash runs `make mutants` before committing and commits the rewritten
`kills.tsv` with the change, because the records that a CI run writes are
not kept.

A run in which every record holds builds and runs only the twelve
baselines and the two waived rows, and reads the eqy proofs from
`proofs.tsv`. The summary line counts the rows run and the rows taken from
records separately, for example `mutants: 49 rows, 2 run (2 killed), 45 from records
(killed), 2 waived`. A row taken from its record prints `killed, record` with
the recorded verdict, and `results.tsv` marks it `killed (record)`.

## Equivalence proofs

`scripts/mutants.py equiv <id>` writes `build/mutants/<id>-equiv/<id>.eqy`,
which reads the unit's sources once as they are (gold) and once with the
faulty file (gate), and runs eqy on the module that holds the line. Registers
are matched by name, and each partition is proved with the `sby` strategy
(smtbmc with yices, induction depth 2), so a pass covers every reachable state.
The `sat` strategy was slower on the multiplier partitions of
`uln_llr_scale`. A passing proof is recorded in `dv/mutants/proofs.tsv`, which
is committed, with the SHA-256 of the files that define the mutated module
and every module, interface and package it names, the fault, the strategy
and the tool versions. `make mutants` reuses it only while that hash is
unchanged, and otherwise runs eqy again and rewrites the row. An edit
elsewhere in the unit does not touch the proof, because eqy elaborates only
the mutated module's hierarchy.

The proofs of M23 and M39 were run with a hash over every source of their
unit and are recorded with the present hash of their hierarchies, whose
files have not changed since.

## Waivers

| Row | Reason |
|---|---|
| M23 | equivalent, because `rounded` equal to `CH_LLR_MAX` gives `CH_LLR_MAX` in both arms of the clip, proved by eqy |
| M39 | equivalent, because `block_left` equal to `CHUNK_BITS` gives `CHUNK_BITS` in both arms of the select, proved by eqy |

## Removed rows

| Row | Reason |
|---|---|
| M11 | line gone, the line now tests `startable` instead of `waiting` |
| M26 | not built, the cast width of `s2_vec` became 513 bits (`WIDTHTRUNC`) |
| M34 | line gone, the reset branch of `done_valid` that it named moved with the coded-bit writer into `uln_group_writer.sv` |
| M53 | line gone, the filler flag line of `uln_chan_mem.sv` now compares `FILL_W'(lane)` where the row has `N_W'(lane)` |

M10, M13, M40 and M44 change a reset condition whose text occurs several times
in its file. When such a line moves, the new line number is the occurrence
that is the same statement, found from the change to the file.

## Results

Every row below was killed by a check, an assertion or the cycle watchdog of
its test, except the two waived rows, which survive as expected. The results
are those of `make mutants` in the 8-processor `.ci/run` of the README's
sign-off table, in which every row ran. Its kill records are the committed
`kills.tsv`. The baselines of all twelve tests passed, and the proofs of M23
and M39 were taken from `proofs.tsv`.

| Row | Line | Kind | Test | Result | Caught by |
|---|---|---|---|---|---|
| M01 | `uln_dma_rd.sv:186` | control | `dma_unit` | killed | `a_outstanding_limit` |
| M02 | `uln_regs.sv:295` | control | `fe_unit` | killed | IRQ_STATUS check |
| M03 | `uln_seg_calc.sv:604` | control | `seg_calc_unit` | killed | block parameters against py3gpp |
| M04 | `uln_term.sv:42` | control | `core_lanes32` | killed | iteration check |
| M05 | `uln_cnu_min.sv:158` | control | `datapath_cnu_l32` | killed | worked example minima check |
| M06 | `uln_rr_accum.sv:91` | control | `rr_unit_l32` | killed | `a_done_top` |
| M07 | `uln_job_table.sv:391` | datapath | `fe_unit` | killed | kill of a job not named |
| M08 | `uln_regs.sv:604` | datapath | `fe_unit` | killed | ring register reset values |
| M09 | `uln_cb_pack.sv:125` | control | `seg_chain_unit` | killed | `a_summary_ready` |
| M10 | `uln_cnu_upd.sv:52` | control | `datapath_cnu_l32` | killed | `a_early_latency` |
| M12 | `uln_core_issue.sv:241` | control | `core_lanes32` | killed | `a_free_overflow` |
| M13 | `uln_job_table.sv:256` | control | `fe_unit` | killed | records missing after the drain limit |
| M14 | `uln_job_table.sv:465` | control | `fe_unit` | killed | PENDING_ABORT reset values |
| M15 | `uln_core_crc.sv:195` | control | `core_lanes32` | killed | CB CRC flag check |
| M16 | `uln_core_drain.sv:124` | control | `core_lanes32` | killed | `a_q_ready` |
| M17 | `uln_cb_concat.sv:159` | control | `seg_chain_unit` | killed | cycle watchdog |
| M18 | `uln_rr_accum.sv:106` | control | `rr_unit_l32` | killed | `a_done_top` |
| M19 | `uln_seg_emit.sv:95` | datapath | `seg_calc_unit` | killed | block parameters against py3gpp |
| M20 | `uln_cb_pack.sv:165` | datapath | `seg_chain_unit` | killed | `a_beat_reserved` |
| M21 | `uln_cnu_min.sv:124` | datapath | `datapath_cnu_l32` | killed | minimum outputs against the reference arithmetic |
| M22 | `uln_cb_pack.sv:302` | datapath | `seg_chain_unit` | killed | `a_out_beat_size` |
| M23 | `uln_llr_scale.sv:247` | datapath | `rr_unit_l32` | survived, waived | proved equivalent by eqy |
| M24 | `uln_dma_split.sv:94` | datapath | `dma_unit` | killed | `a_ar_page` |
| M25 | `uln_seg_calc.sv:525` | datapath | `seg_calc_unit` | killed | block parameters against py3gpp |
| M27 | `uln_cb_concat.sv:319` | datapath | `seg_chain_unit` | killed | report word checks |
| M28 | `uln_qc_shifter.sv:56` | datapath | `datapath_shifter_l32` | killed | `a_tag` |
| M29 | `uln_term.sv:57` | datapath | `core_lanes32` | killed | iteration check |
| M30 | `uln_qc_shifter.sv:57` | datapath | `datapath_shifter_l32` | killed | `a_lane_low` |
| M31 | `uln_rr_ctrl.sv:276` | datapath | `rr_unit_l32` | killed | top column against the model |
| M32 | `uln_harq_reader.sv:54` | control | `harq_unit_l32` | killed | bank columns against the model |
| M33 | `uln_rm_setup.sv:214` | control | `encpath_unit` | killed | output bytes against the model |
| M35 | `uln_rm_select.sv:119` | control | `encpath_unit` | killed | cycle watchdog |
| M36 | `uln_rm_setup.sv:213` | datapath | `encpath_unit` | killed | output bytes against the model |
| M37 | `uln_tb_segment.sv:626` | datapath | `encpath_unit` | killed | `a_load_lanes_zero` |
| M38 | `uln_rm_setup.sv:196` | datapath | `encpath_unit` | killed | output bytes against the model |
| M39 | `uln_tb_segment.sv:395` | datapath | `encpath_unit` | survived, waived | proved equivalent by eqy |
| M40 | `uln_job_table.sv:367` | control | `fe_unit` | killed | cycle watchdog |
| M41 | `uln_job_table.sv:169` | datapath | `fe_unit` | killed | records missing after the drain limit |
| M42 | `uln_enc_core.sv:152` | control | `enc_core_unit_l32` | killed | `cw_valid` held until release |
| M43 | `uln_enc_core.sv:233` | datapath | `enc_core_unit_l32` | killed | codeword columns against the model |
| M44 | `uln_enc_steps.sv:98` | control | `enc_core_unit_l32` | killed | cycle watchdog |
| M45 | `uln_enc_steps.sv:182` | datapath | `enc_core_unit_l32` | killed | codeword columns against the model |
| M46 | `uln_harq_lock.sv:287` | control | `fe_unit` | killed | `a_harq_entry_once` |
| M47 | `uln_harq_lock.sv:308` | datapath | `fe_unit` | killed | job records of combining jobs after a clear |
| M48 | `uln_harq_pass.sv:256` | control | `harq_unit_l32` | killed | bank columns against the model |
| M49 | `uln_harq_pass.sv:284` | datapath | `harq_unit_l32` | killed | bank columns against the model |
| M50 | `uln_dec_seq.sv:372` | control | `seg_chain_unit` | killed | start against the loaded bank |
| M51 | `uln_dec_seq.sv:250` | datapath | `seg_chain_unit` | killed | fill command addresses and E |
| M52 | `uln_chan_mem.sv:139` | control | `chan_mem_unit_l32` | killed | fill read columns against the reference |

The split is 25 control rows and 24 datapath rows. By unit: `rtl/fe` 9,
`rtl/dma` 2, `rtl/seg` 10, `rtl/rr` 4, `rtl/core` 11, `rtl/harq` 3 and
`rtl/enc` 10.

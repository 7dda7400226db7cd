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
| `file`, `line` | the line as drawn |
| `kind` | `control` or `datapath` |
| `operator` | the fault from the fixed operator list |
| `old`, `new` | the line without its indentation, before and after the fault |
| `test` | the make test that must fail (`make run-<test>`) |
| `waiver` | `-`, or the reason the row may survive |

The table is committed before any of its rows is run. A row leaves the table
only when its mutant does not lint or build, or when its line is gone from the
RTL. Later draws only append rows, under a comment line that records the draw.
At most two rows carry a waiver.

## Drawing rows

Rows are drawn by `scripts/mutants.py draw --seed <seed> --count <n>`. The
script collects every candidate line of `rtl/fe`, `rtl/dma`, `rtl/seg`,
`rtl/rr` and `rtl/core`, shuffles the whole list once with `shuf`, and takes
the first `n/2` control lines and the first `n/2` datapath lines in shuffled
order. The random source for `shuf` is a byte stream derived from the seed with
SHA-256, so a draw is repeatable. Generated files (`uln_code_rom_pkg.sv`) are
never drawn from.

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

| RTL | Test |
|---|---|
| `rtl/fe/*` | `fe_unit` |
| `rtl/dma/*` | `dma_unit` |
| `rtl/seg/uln_crc.sv` | `seg_crc_unit` |
| `rtl/seg/uln_seg_calc.sv` | `seg_calc_unit` |
| other `rtl/seg/*` | `seg_chain_unit` |
| `rtl/rr/*` | `rr_unit` |
| `rtl/core/uln_qc_shifter.sv` | `datapath_shifter` |
| `rtl/core/uln_cnu_min.sv`, `uln_cnu_upd.sv` | `datapath_cnu` |
| `rtl/core/uln_chan_mem.sv` | `datapath_chan` |
| other `rtl/core/*` | `core_lanes32` |

## Running

`make mutants` runs every row, up to `MUTANTS_JOBS` rows at a time (the number
of processors by default), each compiling with `MUTANTS_ROW_JOBS` jobs. For
each row the script copies the tree, applies the fault, runs `make
lint-default` and the unit's own lint target, builds the test with `make
build-<test>` and then runs `make run-<test>`. Only the files that the row's
test needs are built. The model vectors that `rr_unit` reads do not depend on
the RTL, so they are generated once per run and copied into each row. Each
test used by the table is also run once on an unchanged copy. The target
prints one line per row and leaves `build/mutants/results.tsv` and a log per
row in `build/mutants/<id>/run.log`.

| Result | Meaning |
|---|---|
| `killed` | the test failed: a check, an assertion or its cycle watchdog |
| `survived` | the test passed with the fault in place |
| `timeout` | a step ran past its wall-clock limit (`MUTANTS_TIMEOUT`, 1200 s for the test), which counts as survived until rerun |
| `not built` | lint or the test build failed, so the row must leave the table |
| `line gone` | the old text is no longer in the file, so the row must leave the table |

A row whose recorded line has moved is applied where its old text now stands,
provided that text occurs exactly once in the file. The target fails when a
row survives or times out without a waiver, when a row did not build or lost
its line, when more than two rows are waived, or when a test fails on the
unchanged copy. `scripts/mutants.py prune` removes the rows that the last run
reported as not built or line gone.

## Results

The table has not been run yet.

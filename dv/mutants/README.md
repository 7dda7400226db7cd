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
At most two rows carry a waiver. A waiver that begins with `equivalent` is
checked on every run by an eqy proof of the unit's module with and without the
fault.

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

| RTL | Test |
|---|---|
| `rtl/fe/*` | `fe_unit` |
| `rtl/dma/*` | `dma_unit` |
| `rtl/seg/uln_crc.sv` | `seg_crc_unit` |
| `rtl/seg/uln_seg_calc.sv`, `uln_seg_mul.sv`, `uln_seg_lift.sv`, `uln_seg_emit.sv` | `seg_calc_unit` |
| other `rtl/seg/*` | `seg_chain_unit` |
| `rtl/rr/*` | `rr_unit` |
| `rtl/core/uln_qc_shifter.sv` | `datapath_shifter` |
| `rtl/core/uln_cnu_min.sv`, `uln_cnu_upd.sv` | `datapath_cnu` |
| `rtl/core/uln_chan_mem.sv` | `datapath_chan` |
| other `rtl/core/*` | `core_lanes32` |
| `rtl/harq/*` | `harq_unit` |
| `rtl/enc/uln_enc_core.sv`, `uln_enc_bank.sv`, `uln_enc_steps.sv` | `enc_core_unit` |
| other `rtl/enc/*` | `encpath_unit` |

## Running

`make mutants` runs every row, up to `MUTANTS_JOBS` rows at a time (the number
of processors by default), each compiling with `MUTANTS_ROW_JOBS` jobs. For
each row the script copies the tree, applies the fault, runs `make
lint-default` and the unit's own lint target, builds the test with `make
build-<test>` and then runs `make run-<test>`. Only the files that the row's
test needs are built. The builds of `harq_unit`, `enc_core_unit` and
`encpath_unit` each contain a 384-lane model, so only one of them is compiled
at a time across all rows. The model vectors that `rr_unit` reads do not
depend on the RTL, so they are generated once per run and copied into each
row. Each
test used by the table is also run once on an unchanged copy. The target
prints one line per row and leaves `build/mutants/results.tsv` and a log per
row in `build/mutants/<id>/run.log`.

| Result | Meaning |
|---|---|
| `killed` | the test failed with its own verdict: a `FAIL` line of the testbench, its cycle watchdog, a failed assertion or a `$fatal` |
| `survived` | the test passed with the fault in place |
| `crashed` | the test exited non-zero without a verdict, for example on a simulator error, so it is no kill |
| `timeout` | a step ran past its wall-clock limit (`MUTANTS_TIMEOUT`, 1200 s for the test), which counts as survived until rerun |
| `not built` | lint or the test build failed, so the row must leave the table |
| `line gone` | the old text is no longer in the file, so the row must leave the table |

The verdict is looked for in the output of `make run-<test>` and in the
simulation logs the run wrote. The `FAIL: <test> (exit <n>)` lines that the
run recipes of `core_lanes32` and `enc_core_unit` print on any non-zero exit
are not a verdict, since a crash produces them too.

A row whose recorded line has moved is applied where its old text now stands,
provided that text occurs exactly once in the file. The target fails when a
row survives or times out without a waiver, when a row crashes its test, when
a row did not build or lost its line, when more than two rows are waived,
when eqy does not prove a row waived as equivalent, or when a test fails on
the unchanged copy. The summary line counts waived rows as `waived`.
`scripts/mutants.py prune` removes the rows that the last run reported as not
built or line gone.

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

The hash was narrowed to that hierarchy after the last proofs ran. M39 was
proved (4,326 s) on sources whose hierarchy files (`uln_pkg.sv`,
`uln_fifo.sv`, `uln_crc.sv`, `uln_rm_pkg.sv`, `uln_tb_segment.sv`) are byte
for byte those in the tree now, and M23 (1,746 s) on the tree after the
input path's scaler was narrowed, with `uln_pkg.sv`, `uln_rr_pkg.sv` and
`uln_llr_scale.sv` unchanged since. Their records were rewritten with the new
hash from those results and were not proved again.

## Results

The first draw (seed 38212) gave 30 rows. In the first run M26 did not lint
(the cast width of `s2_vec` became 513 bits, a `WIDTHTRUNC` warning), so it was
removed. A second draw (seed 38213, one row) added M31 in its place, and the
table was committed again before M31 was run. Four rows survived the first
run. Three of them were killed by new test cases, and one was proved
equivalent and waived.

| Row | First run | Action |
|---|---|---|
| M02 | survived | `fe_unit` now writes IRQ_ENABLE, COAL_COUNT and a zero to IRQ_STATUS while COMPLETION is set, and expects COMPLETION, IRQ_PENDING and `irq` to stay |
| M07 | survived | `fe_unit` now holds two jobs in two slots, aborts one, and expects the other's kill to stay low until it is aborted in turn (builds with more than one slot) |
| M17 | survived | `seg_chain_unit` now runs a third case file in which the first job after reset is killed at dispatch (`chain_cases.py --first-kill 101`) |
| M23 | survived | equivalent, because `rounded` equal to CH_LLR_MAX gives CH_LLR_MAX in both arms of the clip, proved by eqy and waived |

After the HARQ lock was added, M11 and M13 reported their lines gone and were
removed. The line of M11 now tests `startable` instead of `waiting`, and the
text of M13 (`if (!rst_n) begin`) is no longer at line 216 and occurs several
times in `uln_job_table.sv`. Two draws were then appended and the table was
committed before any of their rows was run:

| Draw | Over | Rows |
|---|---|---|
| seed 38214, 8 rows | `rtl/harq`, `rtl/enc`, `rtl/fe/uln_harq_lock.sv` | M32 to M39 |
| seed 38215, 2 rows | `rtl/fe`, in place of M11 and M13 | M40, M41 |

The first of these draws gave one row in `rtl/harq` and seven in the encode
path, and none in the encoder core or the HARQ lock. M39 survived. It is
equivalent, because `block_left` equal to CHUNK_BITS gives CHUNK_BITS in
both arms of the select, so it was proved by eqy and waived. M23 and M39
are the two waivers the table allows.

Six more draws were then appended for the files that had no row or one row.
Each draw covers one file and gives one control and one datapath row. The
first five were committed together before any of their rows was run. The
draw over `uln_chan_mem.sv` was made later, because that file was being
changed, and was committed before its rows were run.

| Draw | Over | Rows | Test |
|---|---|---|---|
| seed 38216, 2 rows | `rtl/enc/uln_enc_core.sv` | M42, M43 | `enc_core_unit` |
| seed 38217, 2 rows | `rtl/enc/uln_enc_steps.sv` | M44, M45 | `enc_core_unit` |
| seed 38218, 2 rows | `rtl/fe/uln_harq_lock.sv` | M46, M47 | `fe_unit` |
| seed 38219, 2 rows | `rtl/harq/uln_harq_pass.sv` | M48, M49 | `harq_unit` |
| seed 38220, 2 rows | `rtl/seg/uln_dec_seq.sv` | M50, M51 | `seg_chain_unit` (two cores) |
| seed 38221, 2 rows | `rtl/core/uln_chan_mem.sv` | M52, M53 | `datapath_chan` |

Every one of the twelve rows was killed by its unit's own test on the first
run, so no new test case was needed and no row was waived. M46, M47, M50 and
M51 were run again after new assertions for the front end and a change to
`uln_done_arb.sv` came in, and were killed in the same way.

M32 was first counted as killed, but `harq_unit` had crashed on a null
handle while it printed the block it waited for after its stall limit, so
its log ended with `%Error` and no verdict. The testbench now prints its
`FAIL: watchdog` line before the state dump and prints no block when none is
outstanding, and the runner reports a run without a verdict as `crashed`.
On its rerun M32 was killed by that watchdog line, after the bank checks had
already reported wrong column values.

M34 was removed after the coded-bit writer of `uln_enc_path.sv` moved into
the shared `uln_group_writer`, which took its line (`if (!rst_n) begin`, one
of several in the file) out of the file. M40 and M44 change a reset condition
whose text occurs several times in its file. If that line moves, the row will
report its line gone.

The table below gives every row with its last result. M01 to M41, except
M32, are from the last full run of `make mutants`, which passed (36 killed,
2 survived and waived, every baseline passed). That run counted any failed
test as a kill. Those rows were not rerun with the verdict rule above, but
the cause recorded for each of their kills is a check, an assertion or the
watchdog. M32 and M42 onward are from `scripts/mutants.py run --only` with
the verdict rule, and the baselines of their tests passed:

| Row | Line | Kind | Test | Result | Caught by |
|---|---|---|---|---|---|
| M01 | `uln_dma_rd.sv:186` | control | `dma_unit` | killed | `a_outstanding_limit` |
| M02 | `uln_regs.sv:291` | control | `fe_unit` | killed | IRQ_STATUS check |
| M03 | `uln_seg_calc.sv:566` | control | `seg_calc_unit` | killed | block parameters against py3gpp |
| M04 | `uln_term.sv:40` | control | `core_lanes32` | killed | iteration and syndrome checks |
| M05 | `uln_cnu_min.sv:158` | control | `datapath_cnu` | killed | `a_res_minima` |
| M06 | `uln_rr_accum.sv:91` | control | `rr_unit` | killed | `a_done_top` |
| M07 | `uln_job_table.sv:337` | datapath | `fe_unit` | killed | kill of a job not named |
| M08 | `uln_regs.sv:578` | datapath | `fe_unit` | killed | ring register reset values |
| M09 | `uln_cb_pack.sv:119` | control | `seg_chain_unit` | killed | `a_summary_ready` |
| M10 | `uln_cnu_upd.sv:50` | control | `datapath_cnu` | killed | `a_latency` |
| M12 | `uln_core_issue.sv:180` | control | `core_lanes32` | killed | `a_free_overflow` |
| M14 | `uln_job_table.sv:400` | control | `fe_unit` | killed | PENDING_ABORT reset values |
| M15 | `uln_core_crc.sv:195` | control | `core_lanes32` | killed | CB CRC flag check |
| M16 | `uln_core_drain.sv:122` | control | `core_lanes32` | killed | `a_q_ready` |
| M17 | `uln_cb_concat.sv:159` | control | `seg_chain_unit` | killed | cycle watchdog |
| M18 | `uln_rr_accum.sv:106` | control | `rr_unit` | killed | `a_done_top` |
| M19 | `uln_seg_emit.sv:95` | datapath | `seg_calc_unit` | killed | block parameters against py3gpp |
| M20 | `uln_cb_pack.sv:159` | datapath | `seg_chain_unit` | killed | `a_beat_reserved` |
| M21 | `uln_cnu_min.sv:124` | datapath | `datapath_cnu` | killed | `a_q_range` |
| M22 | `uln_cb_pack.sv:296` | datapath | `seg_chain_unit` | killed | `a_out_beat_size` |
| M23 | `uln_llr_scale.sv:240` | datapath | `rr_unit` | survived, waived | proved equivalent by eqy |
| M24 | `uln_dma_split.sv:94` | datapath | `dma_unit` | killed | `a_ar_page` |
| M25 | `uln_seg_calc.sv:487` | datapath | `seg_calc_unit` | killed | block parameters against py3gpp |
| M27 | `uln_cb_concat.sv:319` | datapath | `seg_chain_unit` | killed | report word checks |
| M28 | `uln_qc_shifter.sv:56` | datapath | `datapath_shifter` | killed | `a_tag` |
| M29 | `uln_term.sv:55` | datapath | `core_lanes32` | killed | iteration and syndrome checks |
| M30 | `uln_qc_shifter.sv:57` | datapath | `datapath_shifter` | killed | `a_lane_low` |
| M31 | `uln_rr_ctrl.sv:276` | datapath | `rr_unit` | killed | `a_piece_shape` |
| M32 | `uln_harq_reader.sv:53` | control | `harq_unit` | killed | cycle watchdog |
| M33 | `uln_rm_setup.sv:214` | control | `encpath_unit` | killed | output bytes against the model |
| M35 | `uln_rm_select.sv:119` | control | `encpath_unit` | killed | cycle watchdog |
| M36 | `uln_rm_setup.sv:213` | datapath | `encpath_unit` | killed | output bytes against the model |
| M37 | `uln_tb_segment.sv:626` | datapath | `encpath_unit` | killed | `a_load_lanes_zero` |
| M38 | `uln_rm_setup.sv:196` | datapath | `encpath_unit` | killed | output bytes against the model |
| M39 | `uln_tb_segment.sv:395` | datapath | `encpath_unit` | survived, waived | proved equivalent by eqy |
| M40 | `uln_job_table.sv:360` | control | `fe_unit` | killed | cycle watchdog |
| M41 | `uln_job_table.sv:168` | datapath | `fe_unit` | killed | cycle watchdog |
| M42 | `uln_enc_core.sv:152` | control | `enc_core_unit` | killed | `a_read_while_valid` |
| M43 | `uln_enc_core.sv:233` | datapath | `enc_core_unit` | killed | codeword columns against the model |
| M44 | `uln_enc_steps.sv:98` | control | `enc_core_unit` | killed | cycle watchdog |
| M45 | `uln_enc_steps.sv:182` | datapath | `enc_core_unit` | killed | codeword columns against the model |
| M46 | `uln_harq_lock.sv:206` | control | `fe_unit` | killed | `a_harq_entry_once` |
| M47 | `uln_harq_lock.sv:227` | datapath | `fe_unit` | killed | job records of combining jobs after a clear |
| M48 | `uln_harq_pass.sv:220` | control | `harq_unit` | killed | cycle watchdog, after bank column checks |
| M49 | `uln_harq_pass.sv:284` | datapath | `harq_unit` | killed | bank columns against the model |
| M50 | `uln_dec_seq.sv:372` | control | `seg_chain_unit` | killed | `a_start_hold` |
| M51 | `uln_dec_seq.sv:250` | datapath | `seg_chain_unit` | killed | fill command addresses and E |
| M52 | `uln_chan_mem.sv:95` | control | `datapath_chan` | killed | `a_fill_rd_idle` |
| M53 | `uln_chan_mem.sv:131` | datapath | `datapath_chan` | killed | `a_rd_lanes` |

The split is 25 control rows and 25 datapath rows. By unit: `rtl/fe` 8,
`rtl/dma` 2, `rtl/seg` 10, `rtl/rr` 4, `rtl/core` 12, `rtl/harq` 3 and
`rtl/enc` 11.

Note that `datapath_chan` leaves the combine port of `uln_chan_mem` idle, so
a row on a combine-port line would be caught, if at all, only through
`harq_unit`, which is not the test the table names for that file. Neither
chan_mem row fell on such a line.

## Run time

All runs were made on a shared 8-processor machine. The runs up to M41 used
`JOBS=4` and `MUTANTS_ROW_JOBS=1`, so at most four compile jobs ran at once,
while other builds kept the load average between 5 and 18. The runs of M42
onward used `--jobs 2 --row-jobs 2` at a load average of 20 to 27. The times
are longer than on an idle machine.

| Run | Rows | Wall-clock time |
|---|---|---|
| `scripts/mutants.py run --only` with four baselines | M32, M42 to M51 | 1126 s |
| `scripts/mutants.py run --only` with one baseline | M52, M53 | 118 s |
| `make mutants` on the table up to M41, with both proofs stored | M01 to M41, 38 rows | 1309 s |
| `make mutants` on the table before the new draws | M01 to M31 | 1110 s |
| `scripts/mutants.py run --only` on the new rows | M32 to M41 | 872 s |
| `scripts/mutants.py equiv M39` | M39 | 1378 s |

The last run spent its final eight minutes on the seven `encpath_unit` rows
(230 s to 320 s each), whose 384-lane builds wait for one another across rows.
The first run includes the M23 proof, which took 993 s because its stored
proof no longer matched the sources. The M39 proof covers 3,132 partitions of
`uln_tb_segment` and took 23 minutes with two eqy jobs. Both proofs are
recorded in `dv/mutants/proofs.tsv`, so `make mutants`, also on a fresh CI
checkout, reruns one only when its inputs change. Without a matching record
both run and add about 40 minutes of eqy time beside the rows.

# Uelen-LDPC

Uelen-LDPC is a 5G NR LDPC channel-coding subsystem for a base-station
baseband SoC. It decodes transport blocks with layered offset min-sum on two
decoder cores of up to 384 lanes, combines HARQ soft bits against an external
soft buffer, encodes and rate-matches transport blocks, takes jobs from eight
prioritized descriptor rings, moves data over two AXI4 512-bit masters and
reports each job in a completion ring. The RTL matches the bit-true model in
`dv/model` exactly.

```
                 +----------------------------------------------------------------+
  s_axil  ------>| job front end: registers, 8 rings, slots, HARQ lock, abort,    |--> irq
                 | completion                                                     |
                 +------+----------------------------------------------+----------+
                        | jobs                                         ^ job results
                        v                                              |
                 +-------------+  decode  +-----------+  results  +----+---------+
                 | segmentation|--------->| decode    |---------->| concatenator |
                 | and params  |          | sequencer |           | TB CRC       |
                 +------+------+          +--+-----+--+           +----+---------+
                        | encode     fill cmd|     | start/result      |
                        v                    v     v                   |
                 +-------------+  +-------------+ +-----------------+  |
                 | encode path:|  | HARQ        | | decoder core 0  |  |
                 | TB CRC, seg,|  | combiner    | | decoder core 1  |  |
                 | QC encoder, |  +------+------+ | banks, APP,     |  |
                 | rate match, |         |        | shifter, CNUs,  |  |
                 | interleave  |  +------v------+ | ET, CRC, retry  |  |
                 +------+------+  | input path: |->                 |  |
                        |         | LLR scale,  | +-----------------+  |
                        |         | de-select,  |                      |
                        |         | accumulate  |                      |
                        |         +------^------+                      |
                        | payload, coded | LLR, CSI                    | payload, reports
                 +------v----------------+-----------------------------v---------+
  m_axi_data <---| data mover: descriptors, LLR, CSI, payload in and out,         |
                 | coded bits, reports, completions                              |
                 +---------------------------------------------------------------+
  m_axi_harq <---| HARQ data mover: soft-buffer reads and write-back            |
                 +---------------------------------------------------------------+
```

## Features

- Eight descriptor rings with strict and weighted round-robin priority, eight job slots, abort by sequence number with a pending-abort table, quiesce, a completion ring and interrupt coalescing by count and timer.
- HARQ process ownership with one job per process at a time and an invalid-process table for the buffers of killed HARQ jobs.
- Two AXI4 512-bit masters with unaligned transfers, up to 32 bursts outstanding per direction, and errors that fail only their own job.
- Both base graphs and every lifting size up to `LANES`, every redundancy version and limited-buffer rate matching.
- LLR scaling with CSI gain and rate recovery at 64 LLRs per cycle.
- HARQ combining with read-ahead, saturating add and write-back, overlapped with the fill of the next block. A first transmission skips the read.
- HARQ soft-buffer companding: HARQ_FORMAT stores the soft buffer as 8-bit values, 6-bit or 4-bit companded codes, each column in whole bytes. The core decodes the uncompressed combined value, and CAPABILITY bit 15 reports the feature.
- Two layered offset-min-sum decoder cores with a generated schedule, a column scoreboard with write forwarding, early termination, an iteration cap, the CB CRC check and a retry with a second offset. Blocks of one job spread over both cores and return in block order.
- Encoding with CRC attach, segmentation, rate matching and interleaving.
- A kill (abort or bus error) flushes its job while later jobs continue.
- The encoder path, the HARQ combiner and the retry can each be left out (`ENCODER_EN`, `HARQ_EN`, `RETRY_EN`). The default build has all three, `LANES` 384 and two decoder cores.

The ports and registers are specified in `doc/interface.rst`, the values in
`doc/numerics.rst`, and the units, synthesis, layout and unit performance in
`doc/architecture.rst`. `doc/design_review.rst`, `doc/testplan.rst`,
`doc/formal.rst` and `dv/model` hold the review, tests, proofs and model, and
software uses `include/uln_regs.h`.

## Build and test

The test command, which CI runs through `.ci/run`:

```
make -k -j$(nproc) -O lint elab test formal mutants coverage
```

It needs Verilator 5.052 with `verilator_coverage`, slang, Yosys with
`read_slang`, SymbiYosys, eqy, Yices, GNU make, flock, and Python 3 with
py3gpp 0.6.0, NumPy, SciPy and importlib_resources. `.ci/run` installs make,
g++, Perl, ccache and strace with apt when they are missing, installs the
Python packages in a virtual environment under `build/venv`, and fails when
another tool is missing. Without strace every mutant row runs and no kill
record is written. The synthesis and layout targets also need the OpenROAD
flow with the ASAP7 platform (`FLOW_HOME`), and the gate-level runs need
Icarus Verilog.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on each build with one option left out, and slang on every testbench with the files and parameters of its build, at 32 lanes |
| `make elab` | Yosys reads the 32-lane build and refuses latches, loops, undriven and multiply driven nets (`ELAB_LANES=384` for the full size) |
| `make test` | every unit, top-level and model test and the proofs registered as tests, ending with `N passed, N failed` |
| `make run-<test>` | one test, for example `make run-tb_throughput` |
| `make formal` | every SymbiYosys proof |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs) against its test, a row whose inputs match its kill record taken from the record |
| `make coverage` | line, branch and cover point coverage of the top-level tests |
| `make fer`, `make harq-gain` | the model's frame error rates against py3gpp, and two transmissions against one |
| `make synth` | the full default build on ASAP7 at `SYN_LANES` lanes (384 by default), the core and the top without cores synthesized on their own, buffered and linked in OpenSTA |
| `make pnr` | place and route of one decoder core at `PNR_LANES` lanes, then the pass criteria |
| `make pnr-gate` | the gate-level core test in Icarus on the routed netlist of `make pnr` |
| `make pnr-gate-synth`, `make pnr-rtl` | the same test on the synthesized netlist of `make pnr`, and in Verilator on the RTL core at `PNR_LANES` lanes |

The synthesis, layout and error-rate targets run outside CI. `make pnr`
places and routes one decoder core (`uln_core_top`) at 13 lanes, the
smallest lane count at which every RAM of the core is a macro, with the
clock, I/O budget and macro list of the full build (`syn/config.mk`,
`syn/constraint.sdc`).

## Measured results

| Specification target | Result | Make target |
|---|---|---|
| Hard bits, iteration counts and CRC flags of the RTL match the bit-true model on every vector | no mismatch, every test that compares with the model passes | `make test` |
| Each core at least 2.5 information bits per clock, largest BG1 block, 8 iterations, early termination off | 2.854 payload bits per clock per core with both cores busy, the same with every job a HARQ first transmission | `make run-tb_throughput`, `make run-tb_throughput_harq` |
| Model within 0.3 dB of py3gpp at FER 0.1, BPSK on AWGN, BG1 A = 1,352, Zc 64, 8 iterations, reset values of OFFSET_BG1 and OFFSET_BG2, 1,000 blocks per point | model 1.71 dB, py3gpp default decoder 2.60 dB | `make fer` |
| The same on fast Rayleigh fading with ideal CSI | model 4.57 dB, py3gpp 5.01 dB | `make fer` |
| Two transmissions of one RV at least as good as one, in the model | never worse in any soft-buffer format, Eb/N0 -2 to 3 dB | `make harq-gain` |
| At FER 0.1 with two transmissions, the 6-bit buffer within 0.1 dB and the 4-bit buffer within 0.5 dB of the 8-bit one, 1,000 blocks per point | 8-bit -1.065 dB, 6-bit -1.074 dB (-0.009 dB), 4-bit -1.035 dB (+0.030 dB) | `make harq-gain` |

| Sign-off check | Result | Pass criterion | Make target |
|---|---|---|---|
| Synthesis of the full default build at 450 MHz, cores and top linked after pre-placement buffering, slow corner | 3,120,206 cells, 588,926 um2, 841 macros, worst slack +522.1 ps (`rst_n` to `s_axil_bvalid`), worst `rst_n` slack to a register +882.0 ps and to a macro pin +1,264.2 ps, TNS 0, per unit in `doc/architecture.rst`; run in three steps on commit 8aa79fa, whose RTL and `syn/` files are those of this tree: core 37 min at 5.6 GB, top without cores 63 min at 5.0 GB, buffering and link 25 min at 11.3 GB, the last two beside a `.ci/run` | no negative slack | `make synth` |
| Layout of one core at 13 lanes, WC and BC | passes. 58,710 standard cells (49,138 from synthesis) and 19 macros, every one of 56,572 signal nets routed, 0 router DRC violations, no unplaced instance, worst setup slack +655.3 ps (WC) and +910.4 ps (BC), worst hold slack +39.3 ps (WC) and +14.8 ps (BC), no negative total at either corner, worst output setup slack +749.1 ps at WC, reset tree of 12 buffers, 1 h 16 min of flow with detailed routing at 18.9 GB | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | `make pnr` |
| Gate-level test of the routed core of that layout, started from X | control outputs known for 40 cycles after one cycle of reset, 9 of 9 blocks as the model | every control output known after reset, every block as the model | `make pnr-gate` |
| Gate-level test of the synthesized 13-lane core of that layout, started from X | control outputs known for 40 cycles after one cycle of reset, 9 of 9 blocks as the model | every control output known after reset, every block as the model | `make pnr-gate-synth` |
| Line and branch coverage of the RTL, cover points | lines 97.1 % (1,248 of 1,285), branches 97.9 % (1,799 of 1,838), every unit at least 96.0 %, 153 of 153 cover points, 159 top-level tests merged (the five `tb_abort_error_*` sweeps joined after that run) | 90 % per unit and in total, every cover point | `make coverage` |
| Mutants (deliberate test bugs), 62 rows | 60 killed, all run in that `.ci/run`, M23 and M39 proved equivalent by eqy (stored proofs) and waived; `kills.tsv` holds the kill records of that run | all killed, at most two waived | `make mutants` |
| SymbiYosys proofs | 26 tasks of 21 proofs pass, the longest `formal_harq_pass_beats` in 2,350 s | all pass | `make formal` |
| Unit, model and top-level tests, proofs counted under `make formal` | 198 passed, none failed, none known failing (the 159 top-level tests on the instrumented builds of `make coverage`) | all pass | `make test` |
| CI on a clean clone with an empty HOME and no standard input | passes on 8 processors in 46 min 31 s, 11,833 s user and 862 s system time, with `make synth` running beside it, on commit 0d71619; the later commits add a table check to `tb_kill_order_later_first`, put the `tb_abort_error_*` sweeps into `make coverage`, renew `kills.tsv` and change documents; not run on 2 processors since companding was added | 100 minutes on 2 processors, half an hour aimed at, CI limit 120 minutes | `.ci/run` |

## Release

Release 1.0 (VERSION reads 0x00010000) had every feature listed above but
HARQ soft-buffer companding, which was added after it and changes the HARQ
combiner, the register file and the segmentation unit. Two mends of the job
front end followed: a first transmission's completion keeps the
invalid-process entry of a later job of its process that was killed first,
and an abort decides the status against an error response of its job that
arrives in or after the ABORT write's cycle. `make synth` measured this RTL,
with `rst_n` timed into every register and macro pin. `make pnr` measured
the decoder core of release 1.0. The core's own files have not changed
since, but the block parameters at its ports now carry the soft-buffer
format and S, which the core does not use, and the layout has not been run
again. The `make pnr-gate` and `make pnr-gate-synth` runs passed on the
netlists of that layout. The test, proof, coverage and mutant figures come
from the `.ci/run` in the table. The known issues below list no data
corruption or hang.

## Known issues

- `.ci/run` has not been run on 2 processors since companding was added. The 66-lane HARQ pass proof alone now takes about half an hour of one processor, so a 2-processor run will be longer than the 39 min 41 s measured for release 1.0.
- An abort decides the status against an error response of its job because every job error reaches the job table 2 cycles after its bus handshake. No assertion checks that latency, and the top-level sweeps (`tb_abort_error_*`) cover the LLR read, the payload write and both directions of the HARQ master, not CSI, TB or report bursts.
- The same-cycle bypass of the HARQ lock (a first transmission's commit in the cycle in which a later killed job of its process is released) cannot occur at the top level, because the completion unit commits at most once every 3 cycles, so only `harq_lock_meet` reaches it.
- The 13-lane core is above the 40,000 cells at which a block is placed whole, because the layer scheduler's code tables do not shrink with the lane count.
- The power of the core's candidate reads, made in every cycle including stalls, has not been estimated, because the ASAP7 RAM macro libraries charge the same clock energy in every cycle whether the macro is enabled or not.
- The AXI-Lite ready and valid outputs, the `arvalid`, `rready`, `awvalid`, `wvalid` and `bready` outputs of both masters, and `irq` are gated by `rst_n`, so the 200 ps input delay of `rst_n` holds only if the SoC drives it straight from its reset synchronizer flop, as the interface specification requires, and `irq` can pulse for less than a cycle when `rst_n` falls in the cycle in which the interrupt state rises.
- Filling a bank and running its HARQ pass in series misses the budget of half a block time by 4 cycles at the top level (`make run-tb_fill_harq`). Blocks still reach the cores at the fill interval, because the pass overlaps the next fill.
- The top without its cores is larger than either core. Combining 64 lanes per beat in the HARQ pass and realigning read data once on the shared R channel would shrink it, and neither is done.
- The HARQ pass moves the 64-byte word at a column boundary twice, which adds bus beats at lifting sizes other than 384 and in the 6-bit soft-buffer format at every size: a BG1 block at Zc 384 in that format takes 330 beats each way where its bytes fill 297 (`make run-tb_compand_beats`).
- Blocks with Zc below 64 encode well below 32 coded bits per cycle, because the encoder moves at most Zc bits per cycle.
- Some two-core and error tests read design state through `dv/tb/uln_tb_design_probe.sv`, because the ports do not show what they check.
- `uln_fe_cover` keeps its own copy of the job table's held and dispatched flags, built from the slot handshakes, so a change to the table's slot rules must be made in the cover module too.
- The random initial state and the decode of encoder output have no cover point, because no port or bound checker sees them.
- Verilator 5.052 gives package functions (such as the saturating adders) no coverage points and counts a bare `return` arm after its statement, so the functions are not measured and those arms are excluded.
- A mutant row reruns in CI whenever its kill record does not match, because the record is keyed by every file its build reads (every makefile included) and by the tool and package versions. `kills.tsv` is renewed by `make mutants` and committed with the change.
- The run time of `formal_harq_lock_refused` varies with the load on the machine, because pdr's anytime schedule restarts on time budgets: 19 s to 1,035 s in earlier runs of `make formal`, 33 s and 41 s alone, and past its former limit of 30 minutes of processor time in one `.ci/run` on six loaded processors. Its limit is now 60 minutes, and a run may still exceed it. Plain pdr without the anytime schedule, which would give the same run time on every machine, did not get past frame 6 in four minutes.
- The issue checker's channel read latency (`CHAN_LATENCY` of `uln_core_issue_chk`) is set by hand to the 2 that `uln_dec_core` gives the channel memory, because the bind cannot see that value.
- Without a stored proof the eqy runs of M23 and M39 take about 30 and 70 minutes (`make mutants`, recorded in `dv/mutants/proofs.tsv`), so a change to any file of their hierarchy lengthens CI by that much.
- CI elaborates the 32-lane build only, because the 384-lane run (`make elab ELAB_LANES=384`) takes over a quarter of an hour.
- A wrong-sign channel value above 31 minus the offset in a degree-one parity column is never corrected, so such a block runs to the iteration cap even when its CRC passes.
- The model is 0.47 dB worse than py3gpp's normalized min-sum at FER 0.1 on Rayleigh fading with CSI, about 0.15 dB of it from the CSI rule, which ignores fades below 1. No make target runs this comparison (`python3 -m dv.model.fer fer --algorithm "Normalized min-sum"`).
- The input path loses 13 to 15 percent of its rate at Zc 384 to column splits (`make run-rr_unit`) and moves only 2 LLRs per cycle at Zc 2.
- No mutant row plants a fault in `uln_harq_combine.sv`, `uln_harq_region.sv`, `uln_harq_expand.sv`, the completion, coalescing, queue arbiter and ring fetch units of the front end, `uln_enc_bank.sv`, `uln_enc_pack.sv`, `uln_rm_interleave.sv`, `uln_done_arb.sv`, `uln_blk_split.sv` or `uln_cb_writer.sv`.
- The reach check of `tb_random_order` (at least one job aborted, one failed by a bus error and one refused as HARQ invalid) depends on the seed: seeds 5623 and 6803 of the same run meet none of its planned bus errors, because every job that carried an error rule was aborted or refused first. Both runs matched the model on every job. The committed seed meets it.
- New seeds of the random top-level tests reshuffle the same model job set (the stress cases' fixed model seed), so they do not draw new block parameters or LLRs.
- Only `tb_high_addr` checks that every burst of the data master lies inside a placed buffer. Elsewhere a data read at a wrong address shows only as a data mismatch.
- `formal_harq_pass_beats`, the 66-lane proof of columns that take two beats, keeps format 0, because 66 lanes of 6-bit or 4-bit codes fill one beat and a free format took it past 30 minutes. It still passed only after 1,993 s alone (`make run-formal_harq_pass_beats`), so its processor-time limit is 60 minutes instead of the 30 of the other long proofs, and it sets the length of `make formal`. Two-beat columns in the companded formats are checked in simulation only (`harq_unit`, the top-level companding tests).
- The bound checker's `a_entry_rules` checks each write-back entry of the HARQ pass as it is written, while `formal_harq_pass` proves the rule for every valid entry in every cycle.
- Nothing in the block detects a combining job whose soft buffer was written in another HARQ_FORMAT. The interface specification makes the change rule software's, and `tb_compand_format_change` tests only changes made under it.
- The testbench's HARQ_FORMAT change waits until no HARQ job is pending, so a test that posts a descriptor without advancing PROD and then needs another format fails on its timeout instead of going on.

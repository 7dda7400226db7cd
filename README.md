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

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, rings, descriptor, memory layouts, completion, abort, HARQ ownership, reset, errors, ordering |
| `doc/numerics.rst` | the bit-true definition of every value |
| `doc/architecture.rst` | units, flows, memories, pipelines and their measured figures |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/testplan.rst` | tests, cover points and coverage collection |
| `doc/formal.rst` | SymbiYosys proofs, their sizes, engines and depths |
| `include/uln_regs.h` | register, descriptor, completion and report layouts for software |

## Build and test

The test command, run by CI:

```
make -k -j$(nproc) -O lint elab test formal mutants coverage
```

It needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy
with Yices, Python 3 with py3gpp 0.6.0, NumPy and SciPy. `.ci/run` installs
make, g++, perl and python3-venv where they are missing, puts the Python
packages in a virtual environment in `build/venv`, fails if a tool of the
flow image is missing, and runs the command.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and each build option left out |
| `make elab` | Yosys reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests, ending with `N passed, N failed` |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs) on its own copy of the tree against its unit's test |
| `make coverage` | line, branch and cover point coverage of the top-level tests on instrumented builds, with per-unit checks; see `doc/testplan.rst` |
| `make formal` | every SymbiYosys proof at small sizes, including the two long ones; see `doc/formal.rst` |
| `make synth` | the full default build on ASAP7 at the slow corner: the 384-lane core and the top without cores are synthesized in the OpenROAD flow, the core is timed as `make synth-core` times it, and OpenSTA links the two netlists into `uln_top` with no black box left |
| `make synth-core SYN_CORE_LANES=n` | one decoder core at n lanes, the build `make pnr` will place, timed as synthesized and again after pre-placement buffering |
| `make pnr` | OpenROAD flow place and route of one decoder core at `PNR_LANES` lanes (13 by default) on ASAP7, then its pass criteria (outside CI) |
| `make pnr-gate`, `make pnr-gate-synth` | the gate-level core test in Icarus on the routed or the synthesized netlist of `make pnr` (outside CI) |
| `make pnr-rtl` | the same blocks on the RTL core at `PNR_LANES` lanes in Verilator |
| `make synth-top-rest` | the full top with both cores as black boxes, timed in OpenSTA |
| `make synth-flat` | the full default build synthesized flat in one run, which has not completed on a 24 GB machine |
| `make code-rom` | regenerates the code table from py3gpp |
| `make vectors` | bulk vectors from the bit-true model |
| `make fer`, `make harq-gain` | model-level error-rate figures (outside CI) |

Every target runs its independent steps side by side within make's job
count, and `-k` lets every target finish and print its verdict after
another has failed. `make test` and `make coverage` first build the inputs
of all their tests in one make, the 384-lane builds first, so that no two
runs build one folder at once, and then run the tests, those on 384-lane
builds first. Verilator splits each build in that phase into two compile
units (`TEST_BUILD_JOBS`), which take their slots from make's job server.
The testbench builds, which the top-level tests wait for, are compiled by
jobs of their own outside the job server, so that they do not wait for
slots behind shorter work: two for each 32-lane build (`TB_SMALL_JOBS`)
and four for the 384-lane build (`TB_LARGE_JOBS`), the longest. The
testbench builds compile their run-once code (constructors, coverage point
tables, settle) without optimization. The case files and model vectors
shared by the tests, the coverage runs and the mutant copies are made once,
under a lock. The mutant rows and the proof tasks take their slots from the
same job server.

Each proof and each top-level testbench runs once per command. When
`formal` is among the goals, `make test` leaves the proofs to it. When
`coverage` is among the goals, the top-level tests run only on the
instrumented builds of `make coverage`, and `make test` builds and runs the
unit tests and counts the top-level verdicts from there. The PASS and FAIL
lines, the known failing list and the `N passed, N failed` line are those
of `make test` alone, and a failing top-level test fails both targets.

The eqy proofs of the mutant rows waived as equivalent are kept in
`dv/mutants/proofs.tsv`, each with the SHA-256 of its inputs: the files that
define the mutated module and every module, interface and package it names
(found by name over the unit's sources), the mutated file, the eqy strategy
and the Yosys and eqy versions. `make mutants` takes a stored proof only when that hash
matches. A missing or different hash runs eqy, and a pass rewrites the row,
which is then committed.

`make coverage` runs every top-level test of the 32-lane default and bare
builds and, on one instrumented 384-lane build, every 384-lane test
(`COV_LARGE_TESTS` in `dv/coverage/coverage.mk`). Beside `make test`, a top-level
test left out of `COV_TESTS` would run on its instrumented build too,
without merging its data. The builds count lines, branches and cover
properties (`--coverage-line --coverage-user`, no toggle coverage).
`dv/coverage/instrument.vlt` turns the line and branch counters off in the
testbench, the bound and formal checkers, Verilator's std package and the
generated code table, whose points the figures leave out whole, and their
cover properties are still counted.
A figure below its target, a missed cover point not listed in
`dv/coverage/known_missed.txt`, a passing test without coverage data or a
missing tool fails the target.

The shipped default build has `LANES` 384, two decoder cores, and the
encoder, the HARQ combiner and retry. The top-level tests run it at 32 and
384 lanes, and a bare build without encoder and combiner at 32 lanes. `make
synth` and `make synth-core` share `syn/config.mk` and `syn/constraint.sdc`
(one 450 MHz clock). Both cores are one module with the core number as a
tied input, which is what lets one core netlist stand for both in `make
synth`. `make pnr` uses the same two files for one decoder core at a
reduced lane count, through the flat-port wrapper `uln_core_top` (see
below).

Synthesis leaves every net unbuffered, and a net into tens of RAM macro
pins then shows about a nanosecond that the flow removes at floorplan and
placement. `syn/report_synth.tcl` therefore times a core netlist twice at
the slow corner, as synthesized and after `repair_design -pre_placement`,
which buffers the unplaced netlist for fanout, slew and capacitance with no
wire load and no sizing for timing. The second figure decides whether `make
synth-core` passes and is the core figure given below. OpenSTA cannot
buffer, so the linked report of `make synth` times both netlists as
synthesized. It names the core netlist it linked, says that its own figures
are unbuffered, and quotes the core's two figures from the core report under
their own label. `make synth` passes only if the core report and the linked
report both meet timing. The procedures shared by the three reports are in
`syn/report_procs.tcl`.

## Layout

`make pnr` places and routes one decoder core at 13 lanes in the stock
OpenROAD flow on ASAP7. It reads `syn/config.mk` and `syn/constraint.sdc` as
`make synth` does, and only the design (`uln_core_top`) and the lane count
differ, so the clock, the I/O budget and the macro list are those of the
full build. Thirteen is the smallest lane count at which the per-edge sign
RAM and the Q RAM hold more than 4,096 bits and are mapped to register-file
macros. At 8 lanes both stay flip-flops and the core synthesized to 79,172
cells, against 57,049 at 13 lanes, both on the RTL before the scheduler change
below. Layout run time and memory grow with the cell count, so the smallest
core that keeps every RAM in a macro is placed.
The lane count is set with `PNR_LANES`. The flow runs on four threads
(`PNR_THREADS`) under a 16 GB virtual memory cap, with timing-driven global
placement turned off. The timing repairs after placement, after the clock
tree and after global routing run as the flow sets them, on both corners.

The layer scheduler does not grow with the lanes except through the lifting
sizes it has to serve, so at the layout's lane count it keeps shifts,
rotations and fill bounds only as wide as the largest lifting size that fits
(4 bits at 13 lanes, 9 at 384). Its 20-entry read queue holds 36 bits per
entry at 13 lanes and 56 at 384 instead of the 85-bit read entry, and the
column, rank, write index and layer are looked up on the edge at the queue
output. The queue depth and every pipeline stage are unchanged, so the core
runs the same cycles per block. The 13-lane core is 52,539 cells from
synthesis with this change, against 58,911 before it (`make synth-core
SYN_CORE_LANES=13`).

The hold repair after the clock tree inserts most of its buffers on paths
from the block's input ports. `syn/constraint.sdc` gives every data input a
minimum delay of 111 ps after the ideal clock edge, but inside the block the
propagated clock reaches the flip-flops 320 to 330 ps (BC) and 470 to 480 ps
(WC) after the clock port and the RAM macros up to 440 ps (BC), and the
clock insertion of the flip-flop that drives the input outside is not
modelled. Every input that reaches a register or a macro through little logic
then needs 200 to 300 ps more delay, and the repair puts it in as buffers.
The rest sit in front of RAM macro pins driven straight from flip-flops. The
flow builds the macros their own clock tree, which reaches them 50 to 130 ps
after the register tree at BC, and the register-file macro models have a hold
time of 50 ps on every input against a clock-to-output of about 54 ps. No
path from one flip-flop to another violates hold before the repair. The
figures come from the 13-lane layout below, before the repair, with the
flow's own clock tree commands run again on its placed database. The hold
buffers per unit are listed by `syn/report_pnr.tcl` (see the results).

| Hold endpoints before the repair, BC | Endpoints | Worst slack (ps) |
|---|---|---|
| input port to a channel bank macro (fill and combiner write data) | 272 | -303 |
| input port to a flip-flop (block parameters, written mask, scheduler, unload, CRC) | 437 | -188 |
| flip-flop to a RAM macro pin (APP, check-message, Q, sign and info RAMs) | 581 | -111 |
| flip-flop to flip-flop | 0 | |

After the flow, `syn/report_pnr.tcl` reads the final database with the
flow's extracted parasitics and propagated clocks, and `scripts/pnr_check.py`
applies the pass criteria below. A missing report, a missing section or a
line the script cannot parse fails the target.

| Criterion | Read from |
|---|---|
| every signal net with two or more terminals has a routed wire | final database (`uln_pnr.rpt`) |
| no router DRC violation | `5_2_route.json` and `5_route_drc.rpt` |
| no unplaced instance | final database |
| worst setup and hold slack at least zero and no negative total, at the WC and at the BC corner | final database |
| the `rst_n` port feeds buffers only, and no net of its buffer tree drives more than 64 loads | final database |

The gate-level test `dv/gate/tb_core_gate.sv` runs in Icarus on the netlist
with the platform's RVT cell models, `empty.v` and the RAM macro models in
`syn/models`. The flip-flop models start at X. `rst_n` is held low for one
clock, and `start_ready`, `bank_release` and `res_valid` must then be known
for 40 cycles. The payload of those handshakes (`bank_release_id`,
`res_slot`, `res_block`, `res_status`) and the RAM read data stay unknown
until their first transfer. The test then loads and decodes every block of
`dv/tests/cases/lanes32.blk` that fits the lane count, the first one
straight after reset, and checks the hard decisions, iteration count and
syndrome, CRC and retry flags against the model's values, as `make
run-core_lanes32` does for the RTL. At 13 lanes these are nine blocks: BG1
at Zc 2 and 10, and BG2 at Zc 7. `make pnr-rtl` runs the same blocks on the
RTL core at the layout's lane count.

## Features

- Eight descriptor rings with strict and weighted round-robin priority, job
  slots, abort by queue and sequence number with a pending-abort table,
  quiesce, a completion ring written only after every data write response,
  and interrupt coalescing by count and timer.
- HARQ process ownership: a process is held by one job from dispatch to its
  completion, a waiting job holds back only its own ring, and an
  invalid-process table marks the buffers of killed HARQ jobs until a first
  transmission or software clears them.
- A data mover per AXI4 512-bit master with unaligned start and end, bursts
  split at 4 KB and 64 beats, up to 32 bursts outstanding per direction, and
  error capture per job slot. An error response fails only its own job.
- Segmentation parameters for both base graphs and every lifting size up to
  `LANES`, limited-buffer rate matching, descriptor validation.
- LLR scaling with per-symbol CSI gain, de-interleaving, de-selection and
  repetition accumulation at 64 LLRs per cycle, filler forcing on read.
- HARQ combining: a per-column pass over each block's circular buffer with
  read-ahead, saturating add and write-back, skipped read on a first
  transmission, overlapping the input path's fill of the next block.
- Two layered offset-min-sum decoder cores with a generated schedule, column
  scoreboard with write forwarding, early termination, iteration cap, retry
  with a second offset on CB CRC failure, and CB CRC check. Blocks of one job
  spread over both cores and return in block order.
- Payload concatenation at any alignment with TB CRC check, and per-block
  report words.
- Encoding: TB CRC attach, segmentation with CB CRC and filler, a
  quasi-cyclic encoder driven by the generated code table, circular-buffer
  bit selection for every redundancy version with limited-buffer rate
  matching, bit interleaving, and a G-bit coded output at any alignment.
- A kill (abort or bus error) flushes the job through every stage, and later
  jobs continue.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| Cycles per block, BG1, Zc 384, 46 layers, 8 iterations, early termination off, one core | 2,952 measured, 2,952 predicted by the code-table generator | at most 3,369 (2.5 payload bits per clock) | `make run-core_bg1_z384`, `make code-rom` |
| The same at the top level, both cores busy through the front end, data mover and input path | 2,952 cycles per block per core, 2.854 payload bits per clock per core | 2.5 | `make run-tb_throughput` |
| The same with every job a HARQ first transmission on its own process | 2,952 cycles per block per core, 2.854 payload bits per clock per core | 2.5 | `make run-tb_throughput_harq` |
| Input path at the top level, BG1 Zc 384, E_r = 64,000 | blocks handed to the cores 1,005 cycles apart with and without HARQ; from fill command to hand-over 1,090 cycles without HARQ and 1,480 with it (fill 1,088, pass 392) | within half a block time (1,476 cycles) | `make run-tb_fill_harq` |
| The same at E_r = 25,344 | 401 cycles apart without HARQ and 403 with it; hand-over after 468 and 858 cycles | within half a block time | `make run-tb_fill_harq` |
| HARQ pass, BG1 Zc 384, 66 columns, unit test with a modelled 1,153-cycle fill | 392 cycles for a first transmission, 401 combining; with 70% ready and 20 to 200 cycles of latency 392 to 402 and 464 to 478; blocks finish 1,154 cycles apart (1,144 to 1,168 with 70% ready) | pass overlapped with the next fill | `make run-harq_unit` |
| Encoder core, BG1 Zc 384 | 357 cycles from the first column to the coded block, 335 cycles per block back to back | under 800 (32 coded bits per cycle) | `make run-enc_core_unit` |
| Encode path, BG1 Zc 384, E_r = 25,344, while write beats flow | 56.9 coded bits per cycle at Qm 2, 56.0 at Qm 8 | 32 | `make run-encpath_unit` |
| Encoder at the top level, eight back-to-back BG1 Zc 384 encodes of G = 25,344 at Qm 2, between the first and the last record | 50.6 coded bits per cycle | 32 | `make run-tb_encode_throughput` |
| Model against py3gpp's default floating-point decoder (layered min-sum), BG1 A = 1,352, Zc 64, BPSK, 8 iterations, 1,000 blocks per point, Eb/N0 at FER 0.1, AWGN | model 1.71 dB, py3gpp 2.60 dB | model within 0.3 dB | `make fer` |
| The same on fast Rayleigh fading with ideal CSI | model 4.57 dB, py3gpp 5.01 dB | model within 0.3 dB | `make fer` |
| Two transmissions of one redundancy version against one, Eb/N0 -2 to 3 dB | never worse at any point | never worse | `make harq-gain` |
| Input path, Zc 384, E = 25,344, Qm 1 | 449 cycles per block | under half a block time | `make run-rr_unit` |
| Input path, Zc 384, E = 64,000, Qm 2 or 8, A = 8,000 (424 filler bits) | 1,153 cycles per block | under half a block time | `make run-rr_unit` |
| Input path, Zc 384, E = 64,000, Qm 2, A = 8,424 (no filler, the top-level fill test's block) | 1,005 cycles per block, a lone block 1,088 from command to loaded | under half a block time | `make run-rr_unit` |
| One read client of the data mover at 200 cycles of memory latency | 0.998 beats per cycle | one beat per cycle | `make run-dma_unit` |
| Synthesis, one core at 32, 128 and 192 lanes, slow corner, data pins | 95,801, 235,963 and 313,764 cells; worst slack +860, +459 and +47 ps at 2,222 ps | no negative slack at 450 MHz | `make synth-core SYN_CORE_LANES=n` |
| Layout, one decoder core at 13 lanes, after the clock tree, placement parasitics, propagated clock at 2,222 ps | 57,049 cells from synthesis, 75,485 standard cells after 11,796 hold buffers, 19 macros, 44.7 percent utilization of 31,114 um2; no unplaced instance; worst setup slack +135.5 ps at WC and +611.5 ps at BC, TNS 0; worst hold slack +48.6 ps at WC and -0.6 ps at BC (TNS -1.3 ps); `rst_n` drives one buffer of a 26-buffer tree, largest fanout 15 | no negative setup or hold slack at WC and BC | `make pnr-report PNR_STAGE=4_cts` on the `make pnr` run |
| Hold buffers of that layout by the unit of the pin each chain feeds | 11,796: 3,417 between input ports and their input buffers, 1,531 at core control registers, 4,706 in the channel banks (2,531 at flip-flops and 2,175 at macro pins), 838 at the APP RAM, 556 at the check-message RAM, 442 at the Q RAM, 175 at the sign RAM, 100 in the unload, 18 in the issue, 11 at the info RAM and 2 in the CRC | | `make pnr-report PNR_STAGE=4_cts` on the `make pnr` run |
| Hold endpoints of that layout before the repair, with the flow's clock tree commands run again on its placed database | 1,290 at BC (worst -303.0 ps, TNS -145,819 ps) and 828 at WC (worst -365.8 ps, TNS -158,246 ps, as the flow's own repair log gives); 709 start at an input port and 581 end at a macro pin fed by a flip-flop, none is from flip-flop to flip-flop (table above) | no negative hold slack after the repair | OpenROAD on `3_place.odb` of the `make pnr` run, by hand |
| Synthesis, one core at 96 lanes, slow corner, RTL before the candidate reads of the issue and the scheduler's narrowed read queue | 230,376 cells, 91 macros; worst slack +637.1 ps as synthesized and +813.8 ps after `repair_design -pre_placement` (30,875 cells added), both at the channel bank ports (from the `comb_core` input before buffering, to the `comb_rd_data` output after) | no negative slack at 450 MHz | `make synth-core SYN_CORE_LANES=96` |
| Synthesis, one core at 128 lanes, slow corner, with the candidate reads, before the scheduler's narrowed read queue | 298,175 cells, 117 macros; worst slack +522.0 ps as synthesized and +842.5 ps after `repair_design -pre_placement` (39,827 cells added), both at the channel bank ports; worst control pin after buffering +1,874.7 ps at the APP RAM (its read enable, +1,408.5 ps before) and +1,872.0 ps at the sign RAM (+1,554.5 ps before) | no negative slack at 450 MHz | `make synth-core SYN_CORE_LANES=128` |
| Synthesis, one core at 13 lanes, slow corner | 52,539 cells, of which the layer scheduler with its read queue is 13,770; 58,911 before the scheduler change (scheduler and queue 20,175) | below 40,000, so the core is placed whole | `make synth-core SYN_CORE_LANES=13` |
| Layout after global routing, global-route parasitics, worst of WC and BC | 75,506 standard cells; all 72,908 nets routed globally with no overflow, 624,156 um; worst setup slack +0.5 ps and worst hold slack +0.7 ps, no negative total; no antenna violation; 51 minutes, peak memory 2.1 GB | no negative setup or hold slack at WC and BC | `make pnr` (the flow's `5_1_grt.json`) |
| Layout to the end, routed | not finished: detailed routing was ended by signal 9 twice, after about a minute at a 10 GB address-space cap and after 43 minutes without a cap at a peak of 11.8 GB (10 percent of the first iteration done, no violations), both while other builds shared the machine; the best figure is the global route above | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | `make pnr` |
| Gate-level core test on the synthesized 13-lane netlist in Icarus, from X | `start_ready`, `bank_release` and `res_valid` known for 40 cycles after one cycle of reset; 9 of 9 blocks match the model (hard decisions, 1 to 8 iterations, flags), 12,312 cycles in about 30 minutes | every control output known after reset, the block decodes as the model does | `make pnr-gate-synth` |
| The same nine blocks on the 13-lane RTL core | 9 of 9 match the model | as above | `make pnr-rtl` |
| Line and branch coverage of the RTL by all 76 top-level tests (32-lane default and bare builds, 384-lane default build), one point per source position | met: total 97.4 percent of lines (1,182 of 1,213) and 97.6 percent of branches (1,741 of 1,784); by unit, lines 96.1 (harq) to 100 (dma) percent and branches 96.1 (harq) to 99.2 (dma) percent | 90 percent per unit and in total | `make coverage` (in `.ci/run`) |
| Cover points reached by the same tests, every generate loop written out | met: 142 of 142, none listed as known missed | every cover point | `make coverage` (in `.ci/run`) |
| Synthesis, one core at 384 lanes, from the RTL before the issue, scoreboard and bank-write changes of the known issues, slow corner, data pins | 597,694 cells, 488 macros, 167,143 um2; worst slack -1,488 ps, TNS -1,447,782 ps over the 100,000 worst endpoints; 1 h 48 min, 5.5 GB peak | no negative slack at 450 MHz | `make synth-core SYN_CORE_LANES=384` |
| Full default build, both 384-lane cores and the rest linked into `uln_top` in OpenSTA with no black box, slow corner, before placement; the core netlist of the row above and a top without cores from the RTL before the size changes of the data master and input path (985,772 cells, worst slack +18.1 ps) | 2,181,158 cells, 491,121 um2 (each core 597,694 cells and 488 macros); worst slack -1,488.3 ps, TNS -2,147,215 ps over the 100,000 worst endpoints, every failing endpoint inside a core; `rst_n` to `s_axil_bvalid` -189 ps on the unbuffered reset net; 13 minutes and 8.1 GB for the link | no negative slack at 450 MHz | `make synth` (its link step, run on the two netlists) |
| Top without its cores (both cores black boxes), current RTL, slow corner, before placement | 942,509 cells, 160,616 um2: input path 239,399, data master 209,609 (95 macros), encoder 167,649, HARQ combiner 115,280, segmentation and concatenation 84,301, HARQ master 64,583, front end 51,213, glue 10,473; worst slack +125.1 ps (`rst_n` to `s_axil_bvalid` and `s_axil_rvalid` on the unbuffered reset net), data paths +787.4 ps (encoder) and better, the data master +792.8 ps with its one-stage rotator; 1 h 13 min at low priority beside a CI run, 3.7 GB peak | no negative slack at 450 MHz | `make synth-top-rest` |
| Mutants (deliberate test bugs in `dv/mutants/mutants.tsv`), the whole table of 49 rows | 47 killed by a FAIL line, watchdog or assertion; M23 and M39 equivalent (stored eqy proofs, hashes matched) and waived | every row killed, at most two waived | `make mutants` (in `.ci/run`) |
| SymbiYosys proofs, including no HARQ process combined by two jobs at once | all pass (engines, depths and times in `doc/formal.rst`) | every proof passes | `make formal` |
| `.ci/run` on a clean clone with an empty HOME and no standard input: lint, elab, test, formal, mutants and coverage side by side | passed in 2,183 s (36 minutes) on 8 processors, with a low-priority synthesis beside it for its first 20 minutes: lint and elab clean, 96 tests passed and none failed, 22 proof tasks of 17 proofs passed, 47 mutant rows killed and 2 waived, coverage met | 45 minutes on 8 processors; half an hour aimed at | `.ci/run` |
| 32-lane default testbench build, `JOBS=2`, on the same loaded machine | plain: 23 minutes, 984 s of processor time, 1.0 GB peak per process, 24.1 MB of C++ (5.9 MB run-once code); instrumented before the changes of `make coverage` below: 35.6 MB of C++ (15.6 MB run-once code), its two run-once units at `-O2` unfinished after 75 minutes at 9.0 and 6.9 minutes of processor time each, so no total | none | `make build/tb_full_lanes32/Vuln_tb_top JOBS=2` with and without `COVERAGE=1` |
| eqy proofs of M23 and M39 (`scripts/mutants.py equiv`) | both proved: M23 in 1,746 s on four jobs on the narrowed scaler, M39 in 4,326 s on six, at a load average near 30; their records carry the hash of the unchanged hierarchy files | every waived row proved | `scripts/mutants.py equiv M23 M39` |

The model's error-rate figures assume the offsets tuned by `make model-tune`
(BG1 offset 2, retry offset 3; BG2 offset 3, retry offset 2), which are also
the reset values of OFFSET_BG1 and OFFSET_BG2.

## Known issues

Each line is a missing feature, a failing or missing test, a missed target
or a weakness, with its reason.

- `make synth` misses 450 MHz on the full two-core build after two
  attempts. A flat build does not fit a 24 GB machine (stopped after 13
  minutes of reading the design), so `make synth` synthesizes the 384-lane
  core and the top without cores on their own and links them in OpenSTA. The
  linked build gives -1,488.3 ps worst slack, every failing endpoint inside a
  core, from a core netlist of the RTL before the timing changes below; the
  top without cores meets timing on its data paths. With the reset net still
  unbuffered before placement, `rst_n` reaches `s_axil_bvalid` at -189 ps in
  the linked build, where it fans out into both cores.
- The 384-lane core misses 450 MHz as synthesized: worst slack -1,488 ps
  (`make synth-core SYN_CORE_LANES=384`, from the RTL before the changes
  below). This is the best figure after this run and two earlier ones that
  exceeded a 6 GB memory cap. The failing paths end at RAM macro control
  pins driven through nets of 54 to 134 macro pins that synthesis leaves
  unbuffered, each costing about 0.9 to 1 ns. The worst runs from the
  termination unit's stop through the stop-gated write enable (67 loads) and
  the issue (102 loads) to the APP RAM read enable (54 macros). The drain's
  result RAM read enable fails at -957 ps straight from its flop, because the
  four latched results of 6,144 bits map to 134 register-file macros. The
  sign RAM read enable fails at -871 ps. No 384-lane netlist has been timed
  after `repair_design -pre_placement`, which is the figure `make
  synth-core` now passes or fails on, so the buffered 384-lane figure is
  missing. At 96 and 128 lanes buffering adds about 177 and 320 ps to the
  worst slack. At 128 lanes the worst control pins of the APP, sign and
  check-message RAMs, which the issue feeds, keep more than 1.8 ns after
  buffering, and those of the channel banks +944.8 ps, from the `comb_core`
  input port.
- The issue takes the update ahead of the stop gate, looks up the
  candidate's scoreboard bit a cycle early, and reads the APP, sign and
  check-message memories for the waiting candidate in every cycle, so that
  the stop and the issue decision no longer reach those read enables. The
  channel bank write ports are registered (+210 ps at 192 lanes before), and
  the drain keeps its four latched results in flops instead of 134 macros.
  None of this has been synthesized at 384 lanes. A 384-lane core run of
  the RTL with the bank-write, drain and scoreboard changes (before the
  candidate reads) was stopped after 2 hours 6 minutes, still in Yosys's
  coarse passes at a load average of 25 to 30, to leave the machine to a
  clean-clone CI run, so the link of `make synth` was not run again. Still fed through logic
  are the APP and sign write enable (the update valid gated by the stop,
  about 72 macros at 384 lanes) and the channel bank read address and
  enable, which come from the issue decision through the next candidate into
  48 macros per bank. At 128 lanes neither is among the worst paths after
  buffering. Registering each macro column's controls inside the RAM wrapper
  is not done, because the wrapper has no reset for a registered read
  enable and every caller would have to present its controls a cycle early.
- The candidate reads take place in stalls too, and the read power that
  costs has not been estimated.
- The linked report of `make synth` times the core netlist as synthesized,
  because OpenSTA cannot buffer. Its core paths into RAM macros therefore
  carry the unbuffered delays above, and its figure is not comparable with
  the core's buffered one, which it quotes separately.
- The reset false path of the synthesis reports did not reach the macro
  input pins until the pin filter was fixed, so earlier reports timed any
  `rst_n` path into a macro pin. Which earlier figures that touched was not
  checked.
- The AXI-Lite ready and valid outputs are still gated by `rst_n`, so they
  are low from the first reset cycle. `syn/constraint.sdc` gives `rst_n` an
  input delay of 200 ps, which holds only if the SoC drives it straight from
  its reset synchronizer flop as the reset section of the interface
  specification requires. Before placement the reset-to-output path showed
  -475 to -656 ps with the 889 ps data-input budget, and +125.1 ps with the
  200 ps delay on the unbuffered net (`make synth-top-rest` on the current
  RTL).
- `make pnr` has not run to its end after two attempts. The 13-lane core
  was synthesized, placed and its clock tree built in 55 minutes (peak
  memory 1.0 GB), and global routing took 51 minutes. Detailed routing was
  then ended by signal 9 twice: once about a minute in, under the flow's
  10 GB address-space cap, and once when it was resumed from the global
  route without the cap, after 43 minutes at a peak of 11.8 GB, while a
  synthesis, a clean-clone CI run and other builds shared the 24 GB machine.
  The best figure is the global route: every net routed globally with no
  overflow, worst setup slack +0.5 ps and worst hold slack +0.7 ps. No
  routed net count, router DRC count or routed slack exists, `make pnr-gate`
  has not run on a routed netlist (only `make pnr-gate-synth` on the
  synthesized one), and `scripts/pnr_check.py` has not read a finished run.
  The layout is of the core RTL before the registered bank writes and the
  issue change. Setup and hold slack within 1 ps of zero after global
  routing may turn negative with routed parasitics. The cap in `syn/pnr.mk`
  was raised from 10 to 16 GB after these runs.
- The 13-lane core is 52,539 cells from synthesis (`make synth-core
  SYN_CORE_LANES=13`), still above the 40,000 at which a block is placed
  whole, and no layout of it has run. The largest blocks besides the
  scheduler (13,770) are the drain (6,935), the minimum search (6,425), the
  unload (5,734), the CRC (4,142), the issue (4,140) and the channel banks
  (3,997). The unload keeps a 68-column rotation table at the full 9-bit
  shift width, which at 13 lanes needs 4 bits. Because the core is
  synthesized one module at a time, the constant upper bits that the
  scheduler now hands the issue at 13 lanes are not removed inside the
  issue.
- Most of the 11,796 hold buffers of the first layout come from the I/O
  budget of `syn/constraint.sdc` (see Layout): the minimum input delay of
  111 ps does not include the clock insertion of the flip-flop that drives
  the input, while the block's own clock tree is 320 to 480 ps deep. Inside
  the full build these inputs come from flip-flops on the same clock tree.
  The constraint is unchanged, and the flop-to-macro share (about 2,000
  buffers) comes from the flow's separate macro clock tree and the 50 ps
  hold time of the macro models.
- Filling a bank and running the HARQ pass in series takes 1,480 cycles at
  the top level at Zc 384 and E_r = 64,000 (`make run-tb_fill_harq`, quiet
  memory), 4 above half a block time (1,476), and 1,545 to 1,631 in the
  combiner's unit test with a slower memory model. The pass overlaps the next
  block's fill, so blocks still reach the cores 1,005 cycles apart and both
  cores stay busy, but the latency of one block misses the figure. The
  combiner's unit test models the fill of a block with 424 filler bits
  (1,153 cycles), which splits more runs than the filler-free block of the
  top-level test (1,088 cycles); `doc/architecture.rst` gives the reason.
- The top without its cores is larger than a 384-lane core is estimated
  at. Per-unit Yosys counts put half of the input path in its scaler
  multipliers and a third of the data master in its eight byte rotators;
  the changes so far cut the four largest units by about 6 percent of their
  generic gates (`doc/architecture.rst`), and `make synth-top-rest` gives
  942,509 cells on them against 985,772 before. Combining 64 lanes per beat in the HARQ pass and
  realigning read data once on the shared R channel are not done.
- The HARQ pass reads and writes the 64-byte word at a column boundary twice
  when a column starts inside a beat. It costs nothing at Zc 384 but adds
  bus beats at other lifting sizes.
- The encoder's column loader and bit selection move at most Zc bits per
  cycle, so blocks with Zc below 64 encode well below 32 coded bits per
  cycle.
- The encoder core has no read-after-write stall on parity columns. The code
  table generator refuses a schedule that reads a parity column within 4
  steps of its write, and the core refuses to elaborate if that gap no
  longer covers its pipeline.
- The HARQ address check cannot see the issue of a record, where the
  specification ends a job's hold on its process. It rejects a later job's
  soft-buffer burst only when it comes no later than the holder's last
  response, and counts one between that response and the holder's record
  address as inside the window (`tb_harq_record_window` reaches it). On
  lines that the holder's blocks also cover, which is every line when the
  two jobs have the same block sizes, it cannot tell a later job's burst from
  the holder's, so the order of two jobs on one process rests there on
  `tb_harq_lock` and the soft-buffer comparison with the model. A design
  that released the process inside the window would pass, and would differ
  from the specification only when the holder is killed there, which no test
  does.
- Without a stored proof, the eqy proofs of the two waived mutant rows take
  long: M23 took 1,746 s on four jobs and M39 4,326 s on six, both at a load
  average near 30. A change to a file of either row's hierarchy reruns them
  in CI.
- `.ci/run` has been timed on 8 processors only. Two processors would
  likely exceed the 120-minute limit, because the instrumented 384-lane
  build alone took 31 minutes of compiling in four units on a loaded
  machine.
- The cover point `c_kill_coded_write` could never count before the latest
  cover changes. Its
  bind named output states of the encode path that the shared group writer
  had replaced, and the testbench build passes `-Wno-fatal`, so Verilator
  made them undriven implicit nets with only an `IMPLICIT` warning in
  `build.log`. The point now follows the request and data handshakes of
  `coded_wr`. No check makes such a warning fail the build.
- Until the summary fix in `formal/formal.mk`, `make formal` failed after
  every proof had passed, because it read the blanks between the names of
  proofs without tasks as a name. CI failed on it. The proofs themselves
  were not affected.
- `dv/coverage/report.py` stopped on points in Verilator's own
  `verilated_std.sv` and in `formal/uln_formal_rr_accum_chk.sv`, which are
  neither RTL nor excluded, so `make coverage` could not write its report
  on the current testbench. Both are now excluded with their reasons.
- The new cover modules warn in the testbench build (`BLKSEQ` for the
  per-process table of `uln_job_cover`, `PROCASSINIT` for the start values
  of the completion-record point in `uln_tb_cover`). They were measured as
  they are.
- Verilator 5.052 places the counter of an `if` or `case` arm after the
  arm's statement, so an arm that is a bare `return` reads zero however
  often it runs. This is why the RV 1 to 3 arms of `k0_numerator` in
  `uln_seg_calc` read as unreached although `tb_corner_rv_mid` passes. The
  arms of `k0_numerator`, `poly_of` and `segment_end` are excluded for that
  reason and the k0 arms are counted by cover points instead. Writing the
  result to a variable in each arm would let the tool count them. Package
  functions (the saturating adders of `uln_pkg`) carry no points at all.
- The random initial state and the decode of encoder output have no cover
  point and are checked by `tb_rand_init` and `tb_encode_loop` only,
  because no port or bound checker can see them (`doc/testplan.rst` gives
  the reasons).
- The two-core tests `tb_cores_*`, `tb_fill_harq`, `tb_abort_error_cycle`
  and `tb_rw_error_cycle` read internal state of the design (core and
  sequencer states, fill commands, job table and data mover error captures),
  because the order they need is not visible at the ports. Every such name
  is in `dv/tb/uln_tb_probe.svh`, so a rename breaks the build there and is
  fixed in that one file.
- The combine port of the channel memory is driven by `chan_mem_unit`, but
  the mutant table names `datapath_chan` for `uln_chan_mem.sv`, and that
  test leaves the combine port idle. A row on a combine-port line would be
  run against `datapath_chan` and, through the table, could survive a fault
  that `chan_mem_unit` catches.
- The HARQ lock proof took 45 to 776 s of wall time on a loaded machine
  (33 to 57 s alone). Its limit is 1,800 s, counted in processor time, and
  a smaller size, k-induction and one property at a time were each tried
  without a reliable gain.
- A check message is at most 31 minus the offset, so a wrong-sign channel
  value of larger magnitude in a degree-one parity column is never
  corrected. Such a block keeps its syndrome flag clear and runs to the cap
  although its CRC passes. Early termination then saves nothing on it.
- Against py3gpp's normalized min-sum (not its default decoder, which the
  target names) the model is 0.47 dB worse at FER 0.1 on Rayleigh fading
  with CSI (`python3 -m dv.model.fer fer --algorithm "Normalized min-sum"`).
  About 0.15 dB of that comes from the CSI rule, which ignores fades below 1.
- The input path loses 13 to 15 percent of its rate at Zc 384 to column
  splits, and at Zc 2 it moves 2 LLRs per cycle. Its set-up time grows with
  Qm (55 cycles at Qm 1, 188 at Qm 8).
- The data mover merges a read and a write error response of one slot in the
  same cycle into one `slot_error` pulse. The front end only needs one.
- `make elab` reads the 32-lane build in CI. The 384-lane build took about
  15 minutes before the encoder and the combiner were added and is run by
  hand.
- The 384-lane instrumented build still counts lines and branches of the
  lane-replicated modules, which the 32-lane builds count at the same source
  positions. Leaving them out needs a check on the coverage data that the
  32-lane tests reach every such point, which has not been made.
  The plain 384-lane build gives 22.5 MB of C++ against 24.1 MB at 32
  lanes, which fits Verilator unrolling loops of at most 64 passes only, and
  the counters add mostly run-once code, now compiled without optimization.
- Still serial within CI: the model's case and vector generation, which
  the tests, the coverage runs and the mutant copies wait for, the
  verilation of each build, the builds of `make test` and of `make
  coverage` followed by their runs (a run starts only when every input of
  the target's tests is built), each simulation, the merge and report of `make coverage` after its
  last run, the mutant rows' 384-lane builds (one at a time, for memory),
  and the two builds of `make run-harq_unit`. Every Verilator build but the
  testbench builds compiles one unit at a time when make's job server has
  no free slot. In the run above the 32-lane instrumented builds still took
  their slots from the job server and were not done when the 384-lane one
  was. Their own jobs outside it came after that run and have not been
  timed.
- `uln_dec_core.sv` holds about 510 lines of logic and `uln_rr_ctrl.sv`
  about 450, near the point where a module is split.

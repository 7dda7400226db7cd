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

- Eight descriptor rings with strict and weighted round-robin priority,
  eight job slots, abort by sequence number with a pending-abort table,
  quiesce, a completion ring and interrupt coalescing by count and timer.
- HARQ process ownership with one job per process at a time and an
  invalid-process table for the buffers of killed HARQ jobs.
- Two AXI4 512-bit masters with unaligned transfers, up to 32 bursts
  outstanding per direction, and errors that fail only their own job.
- Both base graphs and every lifting size up to `LANES`, every redundancy
  version and limited-buffer rate matching.
- LLR scaling with CSI gain and rate recovery at 64 LLRs per cycle.
- HARQ combining with read-ahead, saturating add and write-back, overlapped
  with the fill of the next block. A first transmission skips the read.
- Two layered offset-min-sum decoder cores with a generated schedule, a
  column scoreboard with write forwarding, early termination, an iteration
  cap, the CB CRC check and a retry with a second offset. Blocks of one job
  spread over both cores and return in block order.
- Encoding with CRC attach, segmentation, rate matching and interleaving.
- A kill (abort or bus error) flushes its job while later jobs continue.
- The encoder path, the HARQ combiner and the retry can each be left out
  (`ENCODER_EN`, `HARQ_EN`, `RETRY_EN`). The default build has all three,
  `LANES` 384 and two decoder cores.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, rings, descriptor, memory layouts, completion, abort, HARQ ownership, reset, errors, ordering |
| `doc/numerics.rst` | the bit-true definition of every value |
| `doc/architecture.rst` | units, flows, memories, pipelines, synthesis and layout |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/testplan.rst` | testbench, tests, cover points and coverage collection |
| `doc/formal.rst` | SymbiYosys proofs, their sizes, engines and depths |
| `dv/model/README.rst` | the bit-true model |
| `include/uln_regs.h` | register, descriptor, completion and report layouts for software |

## Build and test

The test command, which CI runs through `.ci/run`:

```
make -k -j$(nproc) -O lint elab test formal mutants coverage
```

It needs Verilator 5.052 with `verilator_coverage`, slang, Yosys with
`read_slang`, SymbiYosys, eqy, Yices, GNU make, flock, and Python 3 with
py3gpp 0.6.0, NumPy, SciPy and importlib_resources. `.ci/run` installs the
Python packages in a virtual environment under `build/venv` and fails when a
tool is missing. The synthesis and layout targets also need the OpenROAD
flow with the ASAP7 platform (`FLOW_HOME`), and the gate-level runs need
Icarus Verilog.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on each build with one option left out |
| `make elab` | Yosys reads the 32-lane build and refuses latches, loops, undriven and multiply driven nets (`ELAB_LANES=384` for the full size) |
| `make test` | every unit, top-level and model test and the short proofs, ending with `N passed, N failed` |
| `make run-<test>` | one test, for example `make run-tb_throughput` |
| `make formal` | every SymbiYosys proof |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs) against its test, a row whose inputs match its kill record taken from the record |
| `make mutants-all` | every row run, the kill records rewritten |
| `make coverage` | line, branch and cover point coverage of the top-level tests |
| `make synth` | the full default build on ASAP7: the core and the top without cores synthesized on their own at `SYN_LANES` lanes (384 by default), both buffered before placement and linked in OpenSTA |
| `make synth-link` | the buffering and link step of `make synth` on the netlists named by `SYN_CORE_NETLIST` and `SYN_REST_NETLIST` |
| `make synth-core SYN_CORE_LANES=n` | one decoder core at n lanes, timed as synthesized and after pre-placement buffering |
| `make synth-top-rest` | the full top with both cores as black boxes |
| `make synth-flat` | the full default build synthesized in one run |
| `make pnr` | place and route of one decoder core at `PNR_LANES` lanes, then the pass criteria |
| `make pnr-report`, `make pnr-check` | the report and the pass criteria of an existing `make pnr` run |
| `make pnr-gate`, `make pnr-gate-synth` | the gate-level core test in Icarus on the routed or the synthesized netlist of `make pnr` |
| `make pnr-rtl` | the blocks of the gate-level test on the RTL core at `PNR_LANES` lanes |
| `make code-rom` | the code table regenerated from py3gpp |
| `make vectors`, `make model-cases` | bulk and case vectors from the bit-true model |
| `make fer`, `make harq-gain`, `make model-tune` | model error rates, HARQ gain and offset tuning |

The synthesis, layout and error-rate targets run outside CI. `make pnr`
places and routes one decoder core (`uln_core_top`) at 13 lanes, the
smallest lane count at which every RAM of the core is a macro, with the
clock, I/O budget and macro list of the full build (`syn/config.mk`,
`syn/constraint.sdc`).

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| Cycles per block on one core, BG1 Zc 384, 8 iterations, early termination off | 2,952 (the code-table generator predicts 2,952) | at most 3,369 (2.5 payload bits per clock) | `make run-core_bg1_z384` |
| Payload bits per clock per core at the top level, both cores busy, the same block | 2.854 | 2.5 | `make run-tb_throughput` |
| The same with every job a HARQ first transmission on its own process | 2.854 | 2.5 | `make run-tb_throughput_harq` |
| Interval between blocks handed to the cores, BG1 Zc 384, E_r = 64,000 | 1,005 cycles with and without HARQ | 1,476 (half a block time) | `make run-tb_fill_harq` |
| Fill command to block handed over, the same block | 1,090 cycles without HARQ, 1,480 with HARQ (fill 1,088, pass 392) | 1,476 | `make run-tb_fill_harq` |
| Interval and hand-over at E_r = 25,344 | 401 and 468 cycles without HARQ, 403 and 858 with HARQ | 1,476 | `make run-tb_fill_harq` |
| Input path, Zc 384, E = 25,344, Qm 1 | 449 cycles per block | 1,476 | `make run-rr_unit` |
| Input path, Zc 384, E = 64,000, Qm 2 or 8, 424 filler bits | 1,153 cycles per block | 1,476 | `make run-rr_unit` |
| Input path, Zc 384, E = 64,000, Qm 2, no filler | 1,005 cycles per block, 1,088 for a lone block from command to loaded | 1,476 | `make run-rr_unit` |
| HARQ pass, BG1 Zc 384, 66 columns, memory always ready | 392 cycles for a first transmission, 401 combining, blocks 1,154 cycles apart | overlapped with the next fill | `make run-harq_unit` |
| The same at 70 % ready and 20 to 200 cycles of latency | 392 to 402 and 464 to 478 cycles, blocks 1,144 to 1,168 cycles apart | overlapped with the next fill | `make run-harq_unit` |
| Encoder core, BG1 Zc 384 | 357 cycles to the coded block, 335 per block back to back | 800 (32 coded bits per cycle) | `make run-enc_core_unit` |
| Encode path, BG1 Zc 384, E_r = 25,344, while write beats flow | 56.9 coded bits per cycle at Qm 2, 56.0 at Qm 8 | 32 | `make run-encpath_unit` |
| Encoder at the top level, eight BG1 Zc 384 encodes of G = 25,344 | 50.6 coded bits per cycle | 32 | `make run-tb_encode_throughput` |
| Data mover read client at 200 cycles of memory latency | 0.998 beats per cycle | 1 | `make run-dma_unit` |
| Eb/N0 at FER 0.1, BPSK on AWGN, BG1 A = 1,352, Zc 64, 8 iterations, 1,000 blocks per point | model 1.71 dB, py3gpp default decoder 2.60 dB | model within 0.3 dB of py3gpp | `make fer` |
| The same on fast Rayleigh fading with ideal CSI | model 4.57 dB, py3gpp 5.01 dB | model within 0.3 dB of py3gpp | `make fer` |
| Two transmissions of one RV against one, Eb/N0 -2 to 3 dB | never worse | never worse | `make harq-gain` |
| Line and branch coverage of the RTL, all 76 top-level tests | lines 97.4 % (1,182 of 1,213), branches 97.6 % (1,741 of 1,784); per unit, lines 96.1 % (harq) to 100 % (dma) and branches 96.1 % (harq) to 99.2 % (dma) | 90 % per unit and in total | `make coverage` |
| Cover points | 142 of 142 | all | `make coverage` |
| Mutants (deliberate test bugs), 47 rows | 45 killed, M23 and M39 proved equivalent by eqy and waived; every row run on the current tree and its kill recorded in `dv/mutants/kills.tsv` | all killed, at most two waived | `make mutants-all` |
| SymbiYosys proofs, 22 tasks of 17 proofs | all pass | all pass | `make formal` |
| Unit, model and top-level tests, proofs counted under `make formal` | 96 passed, none failed | all pass | `make test` |
| The test command on a clean clone, empty HOME, 6 processors, every mutant row run | passed in 2,401 s, 11,578 s user and 717 s system time; 111 tests passed, 22 proof tasks, 45 rows killed and 2 waived, lines 97.3 %, branches 97.6 %, 142 of 142 cover points | half an hour aimed at; 100 minutes on 2 processors | `.ci/run` |
| Full default build at 450 MHz, both cores and the top linked after pre-placement buffering, slow corner (core RTL without the registered RAM write and channel read controls) | 2,871,892 cells, 559,149 um2, 841 macros; worst slack +589.7 ps (`rst_n` to `s_axil_bvalid`), data paths +673.4 ps (input path scaler) and better, TNS 0; per unit in the table below | no negative slack | `make synth` |
| One core at 384 lanes, the core of that build | 793,174 cells and 354 macros as synthesized, 906,223 after buffering; worst slack -932.1 ps as synthesized (channel bank read enable from the issue) and +746.7 ps after buffering | no negative slack after buffering | `make synth-core SYN_CORE_LANES=384` |
| Run time and peak memory of `make synth` | core synthesis 1 h 36 min and 5.6 GB, top without cores 1 h 05 min and 3.3 GB (side by side), buffering and link 50 min and 10.5 GB | none | `make synth` |
| The same chain at 32 lanes, the same RTL | 1,052,412 cells, each core 105,113 cells and 34 macros; worst slack +588.5 ps (`rst_n` to `s_axil_bvalid`), data paths +692.4 ps | no negative slack | `make synth SYN_LANES=32` |
| One core at 13 lanes, synthesized | 49,094 cells, of which the layer scheduler 12,461; worst slack +906.8 ps after pre-placement buffering | below 40,000, for a layout of the whole core | `make synth-core SYN_CORE_LANES=13` |
| Layout of one core at 13 lanes after global routing, WC and BC | 75,506 standard cells and 19 macros, every net routed globally without overflow; worst setup slack +0.5 ps, worst hold slack +0.7 ps (core RTL without the registered bank writes, candidate reads and narrowed scheduler queue) | no negative slack | `make pnr` (the flow's `5_1_grt.json`) |
| Layout after detailed routing | not measured, because detailed routing has not finished (see known issues) | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | `make pnr` |
| Gate-level test on the synthesized 13-lane netlist of that layout, started from X | control outputs known for 40 cycles after one cycle of reset; 9 of 9 blocks match the model | every control output known after reset, every block as the model | `make pnr-gate-synth` |
| The same nine blocks on the 13-lane RTL core, core RTL of the layout | 9 of 9 match the model | every block as the model | `make pnr-rtl` |

The error-rate figures use the offsets found by `make model-tune` (BG1
offset 2 and retry offset 3, BG2 offset 3 and retry offset 2), which are
also the reset values of OFFSET_BG1 and OFFSET_BG2.

Per unit of `make synth` (the first row above), after pre-placement
buffering, slow corner. Every unit has TNS 0.

| Unit | Cells | Macros | Area (um2) | Worst slack (ps) | Worst path |
|---|---|---|---|---|---|
| each decoder core | 906,223 | 354 | 192,683 | +928.0 | block state to the channel bank filler register |
| data master | 236,244 | 95 | 57,010 | +678.8 | read split burst count to page |
| input path | 268,410 | 0 | 34,235 | +673.4 | scaler first product stage |
| encoder | 188,311 | 12 | 27,300 | +806.2 | pack beat count to job offset |
| HARQ combiner | 129,511 | 0 | 16,155 | +921.6 | channel bank combine read into the pass |
| segmentation and concatenation | 92,142 | 0 | 12,898 | +875.0 | writer beat count to request address |
| HARQ master | 71,878 | 26 | 16,997 | +885.2 | read client free count to page |
| front end | 55,592 | 0 | 7,583 | +946.5 | ring fetch to the HARQ lock |
| port buffers and glue | 17,358 | 0 | 1,605 | +589.7 | `rst_n` to `s_axil_bvalid` |

No release is named. Release 1.0 needs `make synth` and `make pnr` to pass
on the current RTL.

## Known issues

- The 384-lane figures of `make synth` come from the core RTL without the
  registered APP and sign write controls, the channel read behind the
  candidate and the lane-dependent widths. The current core RTL has been
  synthesized at 13 and 32 lanes only. `make synth-flat` does not fit a
  24 GB machine.
- The power of the core's candidate reads, made in every cycle including
  stalls, has not been estimated.
- The AXI-Lite ready and valid outputs are gated by `rst_n`. The 200 ps
  input delay of `rst_n` holds only if the SoC drives it straight from its
  reset synchronizer flop, as the interface specification requires.
- `make pnr` has not run to its end, because detailed routing of the
  13-lane core did not finish in the memory left on a shared 24 GB machine
  (it had reached 11.8 GB). The slack of +0.5 ps after global routing may
  turn negative once routed.
- The 13-lane core is 49,094 cells, above the 40,000 at which a block is
  placed whole, because the layer scheduler's code tables do not shrink
  with the lane count. The current core RTL has not been placed.
- The port delays are referenced to virtual clocks that carry the clock
  insertion delay of the SoC registers, but no layout has run with them, so
  the hold buffers they save are not measured.
- Filling a bank and running its HARQ pass in series takes 1,480 cycles at
  the top level, 4 more than half a block time. Blocks still reach the cores
  1,005 cycles apart because the pass overlaps the next fill.
- The top without its cores (942,509 cells) is larger than either core.
  Combining 64 lanes per beat in the HARQ pass and realigning read data once
  on the shared R channel would shrink it and are not done.
- The HARQ pass moves the 64-byte word at a column boundary twice, which
  adds bus beats at lifting sizes other than 384.
- The encoder moves at most Zc bits per cycle, so blocks with Zc below 64
  encode well below 32 coded bits per cycle.
- The encoder core has no read-after-write stall on parity columns and
  relies on the code table generator to keep reads 4 steps from the write.
- A HARQ process released between the holder's last response and the issue
  of its record would pass the tests, because the ports do not show the
  issue and no test kills a holder there.
- Some two-core and error tests read design state through
  `dv/tb/uln_tb_probe.svh`, because the ports do not show what they check.
- The random initial state and the decode of encoder output have no cover
  point, because no port or bound checker sees them.
- Arms that are a bare `return` are excluded from coverage, because
  Verilator 5.052 counts an arm after its statement. Package functions carry
  no coverage points.
- A mutant row's kill record is keyed by every file its build reads,
  including every makefile, so a change to any makefile reruns every row
  in CI (about 5,300 s of processor time) unless `kills.tsv` is renewed by
  `make mutants` and committed with the change.
- Without a stored proof the eqy runs of M23 and M39 take about 30 and 70
  minutes, and a change to any file of their hierarchy reruns them in CI.
- `.ci/run` has not been timed on 2 processors. With the kill records
  matching, its processor time is estimated at about 8,100 s (the 6-processor
  run less the 4,826 s of the mutant rows plus 664 s for the baselines and
  waived rows), which needs at least 68 minutes on 2 processors. On 6
  processors it takes 40 minutes, above the half hour aimed at.
- CI elaborates the 32-lane build only, because the 384-lane run takes about
  15 minutes.
- A wrong-sign channel value above 31 minus the offset in a degree-one
  parity column is never corrected, so such a block runs to the iteration
  cap even when its CRC passes.
- Against py3gpp's normalized min-sum the model is 0.47 dB worse at FER 0.1
  on Rayleigh fading with CSI, about 0.15 dB of it from the CSI rule, which
  ignores fades below 1.
- The input path loses 13 to 15 percent of its rate at Zc 384 to column
  splits and moves only 2 LLRs per cycle at Zc 2.

# Uelen-LDPC

Uelen-LDPC is a 5G NR LDPC channel-coding subsystem for a base-station
baseband SoC. It decodes transport blocks with layered offset min-sum on
decoder cores of up to 384 lanes, takes jobs from eight prioritized
descriptor rings, moves data over two AXI4 512-bit masters and reports each
job in a completion ring. The RTL matches the bit-true model in `dv/model`
exactly.

```
                 +-------------------------------------------------------------+
  s_axil  ------>| job front end: registers, 8 rings, slots, abort, completion |--> irq
                 +------+-------------------------------------------+----------+
                        | jobs                                      ^ job results
                        v                                           |
                 +-------------+   blocks   +-------------+  results  +-------------+
                 | segmentation|----------->| decode      |---------->| concatenator|
                 | and params  |            | sequencer   |           | TB CRC      |
                 +-------------+            +--+-------+--+           +------+------+
                                     fill cmd  |       | start/result        |
                                               v       v                     |
                 +------------------------------+   +----------------------+ |
                 | input path: LLR scale, CSI,  |-->| decoder core         | |
                 | de-interleave, de-select,    |   | banks, APP, shifter, | |
                 | repetition accumulation      |   | check nodes, ET, CRC | |
                 +--------------^---------------+   +----------------------+ |
                                | LLR, CSI                                    | payload, reports
                 +--------------+---------------------------------------------v--------------+
  m_axi_data <---| data mover: descriptor, LLR, CSI reads; payload, report, completion writes |
                 +-----------------------------------------------------------------------------+
  m_axi_harq <--- held idle in this build
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, rings, descriptor, completion, abort, reset, errors, ordering |
| `doc/numerics.rst` | the bit-true definition of every value |
| `doc/architecture.rst` | units, flows, memories and pipelines |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/testplan.rst` | tests and their cover points |
| `include/uln_regs.h` | register, descriptor, completion and report layouts for software |

## Build and test

The test command, run by CI:

```
make lint elab test
make mutants
```

It needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
py3gpp 0.6.0, NumPy and SciPy. `.ci/run` installs the Python packages and
runs it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and each build option left out |
| `make elab` | Yosys reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests, ending with `N passed, N failed` |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs) on its own copy of the tree against its unit's test |
| `make -f Makefile -f formal/formal.mk formal` | SymbiYosys proofs at small sizes (outside CI, about 14 minutes); see `doc/formal.rst` |
| `make code-rom` | regenerates the code table from py3gpp |
| `make vectors` | bulk vectors from the bit-true model |
| `make fer`, `make harq-gain` | model-level error-rate figures (outside CI) |

## Features

- Eight descriptor rings with strict and weighted round-robin priority, job
  slots, abort by queue and sequence number with a pending-abort table,
  quiesce, a completion ring written only after every data write response,
  and interrupt coalescing by count and timer.
- A data mover per AXI4 512-bit master with unaligned start and end, bursts
  split at 4 KB and 64 beats, up to 32 bursts outstanding per direction, and
  error capture per job slot. An error response fails only its own job.
- Segmentation parameters for both base graphs and every lifting size up to
  ``LANES``, limited-buffer rate matching, descriptor validation.
- LLR scaling with per-symbol CSI gain, de-interleaving, de-selection and
  repetition accumulation at 64 LLRs per cycle, filler forcing on read.
- A layered offset-min-sum decoder core with a generated schedule, column
  scoreboard with write forwarding, early termination, iteration cap, retry
  with a second offset on CB CRC failure, and CB CRC check.
- Payload concatenation at any alignment with TB CRC check, and per-block
  report words.
- A kill (abort or bus error) flushes the job through every stage, and later
  jobs continue.

Not built yet: the encoder and rate matcher, the HARQ combiner and the HARQ
lock, and the second decoder core. Jobs that ask for the encoder or for HARQ
complete with status unsupported, and CAPABILITY reports them absent.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| Cycles per block, BG1, Zc 384, 46 layers, 8 iterations, early termination off, one core | 2,952 measured, 2,952 predicted by the code-table generator | at most 3,369 (2.5 payload bits per clock) | `make run-core_bg1_z384`, `make code-rom` |
| Payload bits per clock per core on that block | 2.85 | 2.5 | `make run-core_bg1_z384` |
| The same at the top level, seven back-to-back blocks through the front end, input path and one core | 2,952 cycles per block, 2.854 payload bits per clock | 2.5 | `make run-tb_throughput` |
| Encoder at the top level, eight back-to-back BG1 Zc 384 encodes of G = 25,344 at Qm 2, between the first and the last record | 50.6 coded bits per cycle | 32 | `make run-tb_encode_throughput` |
| Model against py3gpp's default floating-point decoder (layered min-sum), BG1 A = 1,352, Zc 64, BPSK, 8 iterations, 1,000 blocks per point, Eb/N0 at FER 0.1, AWGN | model 1.71 dB, py3gpp 2.60 dB | model within 0.3 dB | `make fer` |
| The same on fast Rayleigh fading with ideal CSI | model 4.57 dB, py3gpp 5.01 dB | model within 0.3 dB | `make fer` |
| Two transmissions of one redundancy version against one, Eb/N0 -2 to 3 dB | never worse at any point | never worse | `make harq-gain` |
| Input path, Zc 384, E = 25,344, Qm 1 | 449 cycles per block | under half a block time | `make run-rr_unit` |
| Input path, Zc 384, E = 64,000, Qm 2 or 8 | 1,153 cycles per block | under half a block time | `make run-rr_unit` |
| One read client of the data mover at 200 cycles of memory latency | 0.998 beats per cycle | one beat per cycle | `make run-dma_unit` |
| Mutants (deliberate test bugs in `dv/mutants/mutants.tsv`) | 29 killed, M23 equivalent (proved by eqy) and waived | every row killed, at most two waived | `make mutants` |
| `.ci/run` on a clean clone | 43 tests passed, 0 failed; 19 minutes with the mutants, 9 without | ten minutes aimed at | `.ci/run` |
| Yosys elaboration of the 384-lane build | no latch, loop, undriven or multiply driven net (15 minutes) | clean | `make elab ELAB_LANES=384` |

The model's error-rate figures assume the offsets tuned by `make model-tune`
(BG1 offset 2, retry offset 3; BG2 offset 3, retry offset 2), which are also
the reset values of OFFSET_BG1 and OFFSET_BG2.

## Known issues

Each line is a missing feature, a failing or missing test, a missed target
or a weakness, with its reason.

- The record of a combining job refused as HARQ invalid is not checked for
  its HARQ_INVALID flag, because the interface does not say whether it is
  set.
- The HARQ address check counts every posted HARQ job without a record as
  owning its process, so an access to the process of a job still waiting
  for dispatch is not flagged.
- Only one decoder core is instantiated. The sequencer is written for two
  (``seg_chain_unit`` runs it with two), but the top level and CAPABILITY
  have one.
- `make synth` and `make pnr` do not exist yet, so the 450 MHz clock is
  unverified. Timing rests on the stage structure only.
- The coverage target and the SymbiYosys proofs for the HARQ process rule are
  not built. See `doc/formal.rst` for the proofs that exist.
- A check message is at most 31 minus the offset, so a wrong-sign channel
  value of larger magnitude in a degree-one parity column is never
  corrected. Such a block keeps its syndrome flag clear and runs to the cap
  although its CRC passes. Early termination then saves nothing on it.
- Against py3gpp's normalized min-sum (not its default decoder, which the
  target names) the model is 0.47 dB worse at FER 0.1 on Rayleigh fading
  with CSI (`python3 -m dv.model.fer fer --algorithm "Normalized min-sum"`).
  About 0.15 dB of that comes from the CSI rule, which ignores fades below 1.
- Descriptor validation does not refuse a TBS_LBRM small enough to give Ncb
  below K' - 2 Zc, nor a G small enough to give a block E_r = 0. Both pass to
  the input path untested.
- No directed test yet aborts a completed job after software has reused its
  ring index (design review R13). The sequence-number rule that prevents the
  wrong kill is built and tested through other abort cases.
- SEQ wrap at 65,536, IRQ_PENDING saturation and an abort meeting an error
  response in the same cycle have no directed test.
- The input path loses 13 to 15 percent of its rate at Zc 384 to column
  splits, and at Zc 2 it moves 2 LLRs per cycle. Its set-up time grows with
  Qm (55 cycles at Qm 1, 188 at Qm 8).
- The data mover merges a read and a write error response of one slot in the
  same cycle into one `slot_error` pulse. The front end only needs one.
- `make elab` reads the 32-lane build in CI. The 384-lane build passes the
  same checks but takes about 15 minutes, so it is run by hand.
- CI takes about 19 minutes against the ten it aims at: 9 for lint, elab and
  tests, mostly Verilator builds, and 10 for the mutant runs.


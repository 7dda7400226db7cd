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
```

It needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
py3gpp 0.6.0, NumPy and SciPy. `.ci/run` installs the Python packages and
runs it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and each build option left out |
| `make elab` | Yosys reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests, ending with `N passed, N failed` |
| `make code-rom` | regenerates the code table from py3gpp |
| `make vectors` | bulk vectors from the bit-true model |
| `make fer`, `make harq-gain` | model-level error-rate figures (outside CI) |

## Features

## Measured results

## Known issues

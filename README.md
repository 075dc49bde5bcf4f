# Cunningham-QEC

Cunningham-QEC is a streaming parallel-window union-find decoder for one
stabilizer type of a distance-17 rotated surface-code memory. It takes one
144-bit syndrome round per microsecond on an AXI4-Stream input, decodes
overlapping windows on four engines at 400 MHz, and sends in-order
Pauli-frame corrections, one 289-bit frame delta and a status word per
segment, on a 32-bit AXI4-Stream output. It is configured over APB.

```
 s_syn ─► ingest ─► defect store ─► dispatcher ─► engine 0..3 ─► commit reorder ─► frame out ─► m_frame
          (XOR,      (8 segment      (slots,       (cluster engine   (8 slots)          │
           compress)  banks)          loader,       + peeler)                           │
                        ▲             artificial ◄────┘                                 │
                        │             store)                                            │
                        └──────────── slot release on status-beat acceptance ◄──────────┘
 s_apb ─► registers (weights, enable, status, errors, counters) ─► irq
```

## Features

- Core and seam segments of 17 rounds. A windows (51 rounds) commit their
  core and hand artificial defects to the seams, and B windows commit the
  seams, so every defect is resolved exactly once across every seam.
- Weighted union-find growth with run-time spatial and temporal weights from
  1 to 4, union by size with path compression, generation-tagged tables and
  a fixed growth and peeling order, bit-exact with the C++ reference model.
- Four engine slices, oldest-first dispatch, and a reorder buffer that
  releases segments strictly in order.
- Backpressure from the output through the ring to `s_syn_tready`, with no
  loss and no deadlock.
- Overflow, segment-bank overflow, protocol and internal errors mark the
  affected segments invalid, clipped to the experiment, and never drop a
  frame.
- Parameters for the code distance (`D`), the check type (`CHECK_TYPE`, Z
  or X), the engine count, the defect limit and the ring depth.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, stream and frame formats, registers, reset |
| `doc/specification.rst` | geometry, windows, growth, peeling, slots, unit interfaces, cycle budget |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `include/cq_regs.h` | register header for software |
| `tools/README.rst` | tool versions and the tool that runs each step |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what
it needs. It runs the following targets.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (waivers in `lint/`) |
| `make test` | top-level and engine-slice testbenches (`dv/Makefile`), the model tests (`dv/model`) and the measured targets (`dv/perf`) |
| `make elab` | synthesis lint: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at `D = 3` (`formal/`) |
| `make coverage` | line and branch coverage of the RTL (`dv/coverage`) |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv` (deliberate test bugs on copies) |
| `make synth` | full-size synthesis for ASAP7 at the slow corner, outside `make ci` |

Tests use fixed seeds. The top-level harness checks every segment's frame
words bit-exact against the reference model, checks zero residual syndrome
at the end of every experiment, runs the bound SystemVerilog checkers of
`dv/checkers/` in every build, and starts from random initial state.

## Measured results

The figures below were measured on the current design with the default
seeds. Each names the make target that measured it.

| Target (requirements) | Measured | Make target |
|---|---|---|
| Throughput at p = q = 1%: 40 segments at one round per 400 cycles, `s_syn_tready` never low, at most two windows waiting | every round accepted 400 cycles after the previous one over 680 rounds (40 segments), 0 stall cycles, at most 2 windows waiting, largest A_k plus B_(k-1) chain 11,425 cycles against a 30,000-cycle budget | `make perf-throughput` |
| Commit latency at p = q = 0.5%: 99th percentile at most 30,000 cycles | 5,844 cycles over 1,000 segments | `make perf-latency` |
| Accuracy at p = q = 2%: windowed failure rate per segment within 1.25 times whole-experiment decoding | Z checks 1.025, X checks 1.005 (4,000 experiments of 6 segments each, 24,000 segments per check type, fixed seeds) | `make model-test` (`accuracy`) |
| No error of weight 8 or less flips the logical observable | 0 flips over 887 cases of weight 1 to 8 at the top level (default weights 2, 2); 0 flips in the model search, which also covers weights (1,4) and (4,1) up to the weighted bound | `make perf-low-weight`, `make model-test` (`lowweight`) |
| 100-round burst at 5% on a 1% background | `s_syn_tready` drops, all 24 segments bit-exact with their 11 beats, valid frames resume after the burst | `make perf-burst` |
| Zero residual syndrome, in-order commit, every defect resolved once | checked on every experiment and window of every test | `make test` |
| 400 MHz at the ASAP7 slow corner | slack +3 ps by the synthesis layout estimate; -6,354 ps with an ideal clock and unbuffered wires (see known issues); 580,581 um2, 111,577 cells, 1,688 macros | `make synth` |
| 90% line and branch coverage | 99.7% of lines, 98.1% of branches (27 lines excluded, each with a reason in `dv/coverage/exclusions.tsv`) | `make coverage` |
| Mutants | 30 mutants: 28 killed, 2 waived with reasons in the table | `make mutants` |
| Formal proofs at D = 3 | reorder ordering proved unbounded; dispatcher slot rules bounded at 30 cycles; union-find tables bounded at 48 cycles | `make formal` |

## Known issues

Each item is a missed target, a weakness found by a test or by reasoning,
or a step not yet built.

- Timing at 400 MHz is met only by the synthesis layout estimate, by 3 ps
  (`make synth`). With an ideal clock and unbuffered wires the worst
  negative slack is -6,354 ps, on the path from the peeler's table reads
  through the edge-support address decode in each engine, and -281 ps in
  the dispatcher's B-window loader. No layout has been run to confirm
  either figure.
- The ASAP7 RAM views build the large 1R1W tables of the engines and the
  peeler from 1,608 `fakeregfile_128x64` macros, because the platform has
  no larger 1R1W macro. That is not practical to place. Those tables must
  move to one-port macros before layout.
- Place and route, equivalence of the routed netlist, and the gate-level
  run from X (`make pnr`) are not built.
- With burst seed 4 of `make perf-burst`, `s_syn_tready` never drops
  during the 5% burst, although every frame is correct. The test reports
  it and does not fail for it.
- With unequal weights (`Ws = 1`, `Wt = 4`) some random errors of weight 6
  to 8 flip the logical observable, in whole-experiment decoding as well.
  The weight-8 rule is met and tested at the reset-default weights.
- After the 5% burst, the first valid A window (close to 1,024 defects)
  commits 32,000 to 42,000 cycles after its last needed round. The
  30,000-cycle budget is stated at 1%, where the worst chain is 11,425.
- The peeler takes about 3.6 cycles per cluster node against the budget
  of three.
- The dispatcher and engine proofs of `make formal` are bounded and do not
  reach a seam release at the next core's commit or a cluster union. Those
  cases are checked by the bound SVA in simulation only. The proofs read
  the RTL with Yosys's Verilog front end, because its slang front end
  builds wrong logic from two files that share loop variables between
  always blocks.
- Mutants m30 and m32 are waived by reasoning, not proved equivalent. No
  test checks the peeler's or the engine's cycle counts.
- The internal-error reason cannot be caused from the ports, so only its
  absence is checked.
- The test `out_of_order` reads internal engine result signals to confirm
  out-of-order completion.
- There is no separate test plan with cover points. The bound checkers'
  five cover properties are all hit.
- `make ci` took 20 minutes on an 8-core machine, within the 30-minute
  aim, of which `make test` took about 11 minutes against the 10-minute
  aim for the first three targets.

Tool versions and the tool that runs each step are in `tools/README.rst`.

# Cunningham-QEC

Cunningham-QEC holds three blocks of the control ASIC of a superconducting
quantum computer: two for one distance-17 rotated surface-code memory, and a
decoder for bivariate-bicycle quantum LDPC memories.

The decoder, `cq_decoder`, is a streaming parallel-window union-find decoder
for one stabilizer type. It takes one 144-bit syndrome round per microsecond
on an AXI4-Stream input, decodes overlapping windows on four engines at
400 MHz, and sends in-order Pauli-frame corrections, one 289-bit frame delta
and a status word per segment, on a 32-bit AXI4-Stream output. It is
configured over APB. The chip instantiates it twice, for X and Z checks.

The sequencer, `cq_sequencer`, runs the measurement schedule from a program,
issues timed commands to the pulse and readout-trigger fabric, forms one
syndrome round per readout for each of the two decoders, and joins their
frames into one result per experiment (section Sequencer below).

The BP+OSD decoder, `cq_bposd`, decodes one check type of a [[144,12,12]]
bivariate-bicycle memory in sliding windows by belief propagation with an
ordered-statistics fallback, with the stream and APB ports of `cq_decoder`
(section BP+OSD decoder below).

## Decoder

The decoder is at release 1.0. `make pnr` lays out every unit at 400 MHz with
no negative slack at either corner, and the known issues below hold no data
corruption or hang.

```
 s_syn ─► ingest ─► defect store ─► dispatcher ─► engine 0..3 ─► commit reorder ─► frame out ─► m_frame
          (XOR,      (8 segment      (slots,       (cluster engine   (8 slots)          │
           compress)  banks)          loader,       + peeler)                           │
                        ▲             artificial ◄────┘                                 │
                        │             store)                                            │
                        └──────────── slot release on status-beat acceptance ◄──────────┘
 s_apb ─► registers (weights, enable, status, errors, counters) ─► irq
```

### Features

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
- Every table of more than 4,096 bits on the ASAP7 platform's macros: 41
  one-port macros per engine slice and 180 in the decoder, with an access
  schedule that gives each one-port table one access per cycle.
- Parameters for the code distance (`D`), the check type (`CHECK_TYPE`, Z
  or X), the engine count, the defect limit and the ring depth.

## Sequencer

`cq_sequencer` is the readout and feedback sequencer that produces the two
decoders' syndrome rounds and consumes their frames. A program core runs
ahead of real time and pushes timestamped commands into a timed queue, which
presents each one on `m_cmd` in the cycle of its timestamp. Readout triggers
carry a round tag, the collector places every returned result into a round
slot and a table of latest results, the syndrome former sends one round to
each decoder, and a frame tracker joins both decoders' frames with the raw
logical of each experiment into a result on `m_result`.

The sequencer is at release 1.0. `make pnr BLOCK=sequencer` lays it out
whole at 400 MHz with no negative slack at either corner, its proofs,
coverage, mutants and gate-level runs pass, and the known issues below hold
no data corruption or hang.

```
 s_apb ─► regs ─► program RAM ─► core ─► timed queue ─► m_cmd ─► pulse and readout-trigger fabric
                  map RAM          ▲ ▲        ▲ condition reads                      │
                                   │ │        │                                      ▼
 s_meas ─► collector (map, 4 round slots, 577 latest results) ◄──── readout results
                 │
                 ▼
            syndrome former ─► round FIFO X ─► m_syn_x ─► X-check decoder ─► s_frame_x ─┐
                 │          └► round FIFO Z ─► m_syn_z ─► Z-check decoder ─► s_frame_z ─┤
                 └── raw logical ──────────────────────────────────────────► frame tracker ─► m_result
                                                       (commit counts, flips) ─► core
```

### Features

- A program of up to 1,024 instructions (START, PLAY, CPLAY, MEAS, WAIT,
  RETIME, two loop levels, BRANCH on a measured bit, on the decoded logical
  after n segments or always, END, IRQ, HALT), one instruction per cycle,
  with a 48-bit program time and commands released in the exact cycle of
  their timestamp from a 64-entry queue.
- Conditional commands and branches on the latest result of any of the 577
  qubits, with valid bits and tag residues so that a stale result is never
  taken as known.
- Round tags with credit: a MEAS waits for a free round slot and for room in
  both round FIFOs, so a stalled decoder never causes a loss, and a stall past
  a trigger's cycle is counted as slip.
- Collection at one beat per cycle with a programmable feedline map,
  duplicate and unexpected results dropped and counted, deadlines from
  trigger acceptance, and fill values that add no detection event.
- Reset and no-reset ancilla modes, the round-0 reference of the type
  opposite the basis, final-round parities for bases Z and X, and the raw
  logical of each experiment.
- Per-type summary queues joined by experiment number, so one decoder can be
  several experiments behind the other, and frame snapshots over APB.
- Abort and program errors close both decoders' streams cleanly with one
  closing round per type, and the result of each experiment so closed
  carries the aborted flag.
- A 48-bit time count compared by the sign of the wrapped difference, so
  commands release in their cycle across the wrap, and a `TIME_RESET`
  parameter for the count's value after reset (0 in the product).
- Counter and ERRORS clears aligned with the events of their own write
  cycle, although counted events reach the register block up to four
  cycles late.
- Parameters for the patch size (`D` = 3, 5 or 17) and the feedline count
  (`NUM_FEEDLINES`).

## BP+OSD decoder

`cq_bposd` decodes one check type of a bivariate-bicycle quantum LDPC memory,
by default the [[144,12,12]] gross code, in sliding windows of 12 rounds that
commit 6. Each window runs normalized min-sum belief propagation with integer
messages, one round of 72 check lanes per cycle, and a window on which BP
does not converge falls back to ordered-statistics decoding of order zero
over at most 128 candidate columns, eliminated in a 256-row Gauss-Jordan
array of flops. It has the stream ports, reset and APB4 port of
`cq_decoder`, sized for its code, and sends one frame delta over the 144
data qubits and a status word with 12 logical flips per window.

```
 s_syn ─► ingest ─► syndrome ring ─► window control ─► BP engine ─────────────► commit ─► m_frame
         (detectors,  (24 rounds)       (carry, budget)  (72 check lanes,   │      (frame delta,
          protocol)                                       posterior RAM,    │       logicals, carry)
                                                          check-state RAM)  │          ▲
                                                                 │ not converged       │
                                                                 ▼                      │
                                                         OSD order ─► OSD eliminate ────┘
                                                         (bins, row map) (Gauss-Jordan array)
 s_apb ─► registers (LLRs, iterations, scale, OSD enable, status, errors, counters) ─► irq
```

### Features

- The code as an elaboration parameter: [[144,12,12]] (`CODE = 0`) or
  [[72,12,6]] (`CODE = 1`), Z or X checks (`CHECK_TYPE`), with the check
  wiring as fixed cyclic shifts and a generated table of the 12 logical
  operators (`rtl/gen_bp_logicals.py`).
- Windows of W rounds committing C (12 and 6, or 6 and 3), a carry of the
  committed measurement corrections into the next window, and exactly one
  final window per experiment, which commits everything it holds.
- Flooding min-sum with 8-bit posteriors, 5-bit messages, a run-time scale
  of 1 to 1/2 and channel LLRs, bit-exact with the C++ reference model, and
  a convergence test after every iteration.
- OSD-0 over 16 reliability bins, with the candidate, row and examined
  limits of the BP+OSD Decoder Specification, section 5, and every failure
  marked on its segment with its reason, never silently wrong.
- At most 1,400 cycles per window at the largest iteration limit (34 at
  `CODE = 0`) with OSD running to its limit, so the stream of one round per
  400 cycles is kept with `s_syn_tready` high.
- The posterior and check-state RAMs on 51 ASAP7 1R1W register-file macros;
  the row map and the elimination array in flops.
- Registers for the LLRs, the iteration limit, the scale and the OSD enable,
  sampled at each window's start, sticky errors with an interrupt, and
  counters of windows, convergence, OSD runs and failures by reason,
  invalid segments, iterations and rounds (`include/cq_bp_regs.h`).

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | the decoder's ports, stream and frame formats, registers, reset |
| `doc/specification.rst` | the decoder's geometry, windows, growth, peeling, slots, unit interfaces, RAM map and access schedule, cycle budget |
| `doc/test_plan.rst` | features, tests and cover points of the three blocks |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `include/cq_regs.h` | register header for software |
| `doc/sequencer_interface.rst` | the sequencer's ports, command, result-beat and result formats, registers, reset |
| `doc/sequencer_specification.rst` | the sequencer's program semantics and timing, queue, collection, formation, credit, frames and results, abort and errors, unit interfaces |
| `include/cq_seq_regs.h` | the sequencer's register header for software, with instruction and stream fields |
| `doc/bposd_interface.rst` | the BP+OSD decoder's ports, beat formats, registers, reset |
| `doc/bposd_specification.rst` | the BP+OSD decoder's code and wiring, windows and carry, integer min-sum, OSD-0, outcomes, cycle budget, unit interfaces, errors |
| `include/cq_bp_regs.h` | the BP+OSD decoder's register header for software, with the status-beat fields |
| `tools/README.rst` | tool versions and the tool that runs each step |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what
it needs. It runs the steps of section CI steps side by side, prints one
line with the time, CPU time and status of each step, and ends with the
tests' total line. The make targets are given in the following table.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build of the three blocks, Verible format and lint of every RTL file, a Verilog-2005 parse (waivers in `lint/`), and the generated logical table of the BP+OSD decoder against its generator |
| `make elab` | synthesis lint: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the decoder at `D = 3`, of four sequencer units and of the BP+OSD elimination and window control at small sizes, through both Yosys front ends (`formal/`) |
| `make coverage` | the coverage runs of the testbenches, then line and branch coverage of the decoder's, the sequencer's and the BP+OSD decoder's RTL and the cover points of the test plan, one report section per block (`dv/coverage`) |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv` of the three blocks (deliberate test bugs on copies), the rows of one block with `MUTANT_BLOCK=decoder`, `sequencer` or `bposd` |
| `make test` | the decoder's top-level and engine-slice testbenches, the RAM-view test (`dv/Makefile`), its model tests (`dv/model`) and measured targets (`dv/perf`), the sequencer's model test and testbench (`dv/seq`), the short cases of the system testbench (`dv/system`), and the BP+OSD model tests and top-level testbench (`dv/bposd`), ending with one total line |
| `make synth` | full-size synthesis of the decoder for ASAP7 at the slow corner, with the macro limits per unit |
| `make synth-seq` | full-size synthesis of the sequencer for ASAP7 at the slow corner |
| `make synth-bposd` | full-size synthesis of the BP+OSD decoder (`CODE = 0`) for ASAP7 at the slow corner, with flops and macros by unit |
| `make perf-seq-stream`, `make perf-seq-burst` | the sequencer with two decoders at `D = 17`: the stream and burst targets |
| `make perf-bposd-stream`, `make perf-bposd-latency` | the BP+OSD stream and latency targets in its four testbench builds |
| `make pnr` | layout of each decoder unit at full size, with the report check and equivalence of the routed netlist (`UNIT=NAME` for one unit), and with `BLOCK=sequencer` layout of the whole sequencer, and with `BLOCK=bposd` of each BP+OSD unit |
| `make gate` | the synthesized decoder and sequencer: one top-level test of each bit-exact, and reset from unknown state |
| `make equiv` | equivalence of the synthesized reorder buffer and edge support with their RTL |

### CI steps

Each step of `make ci` is a target `ci-step-NAME` of the top Makefile,
listed in `CI_SHARES` with its share of the cores in eighths (at least one
job), and `CI_AFTER_NAME` names the steps that it waits for. A step starts
when those have ended and its jobs fit in a budget of 1.5 jobs per core,
in the order of `CI_SHARES`, and a ready step that does not fit holds back
the steps listed after it (`.ci/steps.py`). Every step runs whatever the
others give, and a step that fails or cannot run fails `make ci`. The
steps are given in the following table, in their order.

| Step | Share | Waits for | What it runs |
|---|---|---|---|
| `test-dv` | 8 | | `make -C dv test`: seven top-level builds, four of them with line coverage and the cover points (`COVERAGE_CONFIGS`), three engine-slice builds, two builds by the simulator, the RAM-view test, and every run of the table `RUNS` |
| `formal` | 2 | | `make formal`: every proof and cover of `formal/Makefile`, the longest first |
| `test-dv_seq` | 2 | | `make -C dv/seq test`: the sequencer's testbench at `D = 17` with coverage, at `D = 3` and 5, and across the time wrap |
| `test-dv_bposd` | 2 | | `make -C dv/bposd test`: the BP+OSD testbench in its builds `c0z` and `c1x`, both with coverage, which hold both codes and both check types |
| `mutants` | 8 | `test-dv`, `test-dv_seq`, `test-dv_bposd` | `make mutants`: every row of the mutant table |
| `test-dv_system` | 2 | | `make -C dv/system test`: one build of the system with coverage of the sequencer's files, which runs the 17 cases |
| `lint` | 2 | | `make lint elab`, the longest targets first |
| `test-dv_perf` | 2 | | `make -C dv/perf perf`: the decoder's measured targets on their own build |
| `test-dv_model`, `test-dv_seq_model`, `test-dv_bposd_model` | 1 | | the model tests of `dv/model`, `dv/seq/model` and `dv/bposd/model` |
| `coverage` | 1 | `test-dv`, `test-dv_seq`, `test-dv_system`, `test-dv_bposd` | `make -C dv/coverage coverage-reuse`: the report and its thresholds from the data of the coverage runs of `make test` |

On two cores the decoder's suite takes both cores' jobs, and the proofs,
which then run one at a time for about half an hour, start beside it.

The testbenches are built once and shared. The coverage builds are the
test builds, so coverage adds no build and no run of its own. Each
testbench makefile names the runs whose data the report merges
(`COVERAGE_RUNS`), checks their logs (`coverage-check`), and writes each
run's data under `build/*/coverage/RUN`. The report fails on a run that
did not pass, on a run without data, and on data older than the RTL. The
decoder's merged runs are every test of the default and smoke groups in
the builds `d5z`, `d5x` and `d17z`, and the seam overflow case in
`d5z-m32`. The runs of the limits group at `D = 17` and the further seeds
write data that is not merged. The BP+OSD decoder's merged runs are every
test of the default list in its builds `c0z` and `c1x`. The system build
counts coverage in the sequencer's files only, because the report takes
only those from its runs.

The `all` runs of the decoder's builds `d5z` and `d5x` begin with the
smoke test, on the same build and seed, so `make test` leaves out the
separate smoke runs of those builds (`make -C dv test-smoke` runs them).
The decoder's top-level and engine-slice builds link one archive of
Verilator's runtime and the reference model (`build/dv/common`), compiled
once.

The mutants are applied to copies of the RTL under `build/mutants/`, never
to `rtl/`. Each configuration of the table's test column (`top_d5z`,
`engine_d5z`, `seq_d17`, `bp_c1z` and so on) gets one copy, built once,
that holds every row of that configuration. In that copy each row's line
carries its old and its new text behind a selector,
`((cq_mutant == N) ? (new) : (old))`, on the right-hand side or in the
`if` condition, and each mutated module reads `cq_mutant` at start-up from
the file `cq_mutant.sel` in the folder where the simulation runs. Only row
N's own run folder holds that file, so every other run of the copy behaves
as the RTL. A row whose line the selector cannot take (today m29, on a line
of a function that sets a parameter, and m99, a local parameter) is
applied alone to a copy of its own, and a configuration whose copy does not build falls back to one copy
per row (`dv/mutants/run.py`, `--own-copies` for the old way throughout).
The table's kill column names the test that killed the row on its last
recorded run (`RUN:TEST`). That test runs first and alone, and only when
it does not kill does the row's whole run follow, which stops at its
first failing test. `make -C dv/mutants mutants-record` copies the kills
of the last run (`build/mutants/kills.tsv`) into the column. The baseline,
the tests that pass on the unchanged RTL, is read from the logs of
`make test` when they are newer than their binaries, and made by the
testbench makefiles otherwise (the drawn BP+OSD rows run the build `c1z`,
which `make test` does not build, so the mutant step builds it and runs
its baseline; m98 and m99 run `c0z`).

Verilator's slow code (construction, initial and settle), which runs once,
is compiled at `-O0` in every testbench. The fast code and the harness are
compiled at `-O2` where the runs are long (the decoder's `d5z`, `d17z` and
engine `d17z` builds, the perf build) and at `-O1` elsewhere: the other
decoder builds, the sequencer's, the BP+OSD decoder's (at `-O0` before,
where its runs took ten times as long) and the system build, whose two
decoders' evaluation lands in files of several megabytes that took about
five times as long to compile at `-O2` and ran no faster. The sequencer's
and the BP+OSD testbenches build no precompiled header.

The stabilizer index and coordinates of the decoder's geometry
(`rtl/cq_geometry.vh`) are closed-form. The search of the grid in every
call that they replaced made Verilator spend about 140 CPU seconds on the
constant tables of each `D = 17` build (lint, three test builds, the perf
build, both decoders of the system build, a mutant copy); Verilator's lint
of `cq_decoder` at `D = 17` now takes about 9 s. Every value of the
changed functions was compared with the old ones at `D = 3`, 5, 7, 9 and
17 and both check types (identical), and the equivalence checker proved
the old and new netlists of `cq_stab_rom`, `cq_peel_bfs` and `cq_peel_walk`
equal at `D = 17` and `D = 5`. The check of `cq_peel_walk`'s new netlist
against the RTL reference ended undecided in its 600 s budget, and Yosys
proved that unit equal to its old RTL at `D = 5` only.

Every engine of sby was timed on each proof, and each proof runs on the
fastest one that decides it at its stated depth: the union-find induction
proof moved from smtbmc with yices to bitwuzla (97 s to 23 s), the
collector's bounded proof from smtbmc to `abc bmc3` (51 s to 23 s), and
the queue's cover to btormc. pdr kept every unbounded proof that it held,
because smtbmc's induction did not close any of them. The dispatcher's
bounded proof at depth 30 and the engine's at depth 48 stay on
`abc bmc3`, the engine's cover at depth 52 and the dispatcher's cover on
smtbmc with yices; none of the other engines ended those within 900 s in
the last timing of them.

`.ci/run` was timed on a clean clone of commit fe7bf4f with an empty HOME
and `CI=true`, held to two cores (`taskset -c 0,1`, so `nproc` gives 2),
while the machine's other six cores ran no build or test. It ended with
exit 0 after 1,797 s (30.0 minutes) with every step passed, against the aim
of 80 minutes and the limit of 120. The first two-core run, before the
BP+OSD decoder joined and before the changes above, took 122.7 minutes,
and the run before this one 41.4 minutes with 82:16 of CPU time. Every
step took less CPU time in this run, and the cause was not looked into
beyond the cache, which each clone builds afresh. The eight-core run was made
just before it on the same machine and commit, and ended with exit 0 after
691 s (11.5 minutes), with the same test total and the same mutant and
coverage figures. The later commits change the test plan, this file and
the BP+OSD testbench (its hex formatter and ITER_LIMIT rule each kept in
one place), and `.ci/run` on eight cores passed again on commit f63abc6,
in 669 s with the same totals. Each step's wall clock and CPU time is given in the following table,
from the step table that `make ci` prints.

| Step | Wall clock, 2 cores | CPU time, 2 cores | Start, 2 cores | Wall clock, 8 cores | CPU time, 8 cores | Result, 2 cores |
|---|---|---|---|---|---|---|
| `test-dv` | 7:42 | 10:01 | 0:00 | 2:04 | 10:08 | passed, 199 runs |
| `formal` | 17:20 | 12:22 | 0:00 | 8:08 | 12:51 | passed, 50 proofs and covers |
| `test-dv_seq` | 4:54 | 2:54 | 7:42 | 3:04 | 3:12 | passed, 271 runs |
| `test-dv_bposd` | 4:26 | 3:08 | 7:42 | 2:34 | 3:35 | passed, 60 runs |
| `mutants` | 14:46 | 20:20 | 15:10 | 6:50 | 22:47 | passed, 88 killed, 1 proved equivalent, 3 waived |
| `test-dv_system` | 3:02 | 2:52 | 12:08 | 2:14 | 3:20 | passed, 17 cases |
| `lint` | 1:10 | 0:52 | 17:20 | 0:44 | 0:59 | passed |
| `test-dv_perf` | 7:22 | 4:38 | 18:30 | 4:04 | 5:14 | passed, 7 runs |
| `test-dv_model` | 2:06 | 1:03 | 25:52 | 1:22 | 1:14 | passed, 6 runs |
| `test-dv_seq_model` | 0:10 | 0:04 | 27:58 | 0:06 | 0:05 | passed, 25 runs |
| `test-dv_bposd_model` | 0:14 | 0:06 | 28:08 | 0:12 | 0:08 | passed, 188 runs |
| `coverage` | 0:08 | 0:02 | 28:22 | 0:06 | 0:02 | passed, the three blocks' figures of section Measured results |
| `make ci` | 29:56 | 58:28 | | 11:28 | 63:40 | 773 passed, 0 failed |

The step times of the run before the cuts, on eight cores at commit
9c7a33b, were mutants 179:56 of CPU time, the decoder's suite 33:11, the
proofs 30:21, the system build and cases 16:26, the perf targets 12:38,
the BP+OSD suite 10:06, lint 8:38 and the sequencer's suite 6:57, 301:27
in all.

A third block joins through lists, with no new rules:

- `LINT_BLOCKS` and the block's `_TOP`, `_LIST`, `_ASAP7_LIST`, `_BUILDS`,
  `_ASAP7` and `_V2005` variables in the top Makefile, and `PARAMS_` of
  each build;
- `TEST_SUITES` for its test folders, each ending in one
  "N passed, N failed" line, and `CI_SHARES` for a share other than 2;
- `TASKS` in `formal/Makefile`;
- rows of the mutant table, with the block's unit prefix in `BLOCK_UNITS`
  and its kind of run in `KINDS` of `dv/mutants/run.py`;
- `COVERAGE_SUITES` in `dv/coverage/Makefile`, with `COVERAGE_RUNS`,
  `coverage-runs` and `coverage-check` in its testbench makefile, and its
  RTL and cover-point prefix in `BLOCK_RTL` and `POINT_PREFIXES` of
  `dv/coverage/coverage.py`.

Tests use fixed seeds. The decoder's top-level harness checks every
segment's frame words bit-exact against the reference model, checks zero
residual syndrome at the end of every experiment, runs the bound
SystemVerilog checkers of `dv/checkers/` in every build, and starts from
random initial state. The sequencer's testbench runs its RTL in lockstep
with a cycle-level model written from its specification and compares every
output port in every cycle, with a readout-fabric model, decoder stand-ins
built on the decoder's model, and the checkers of `dv/seq/checkers/`. The
system testbench connects the sequencer to two decoders at `D = 17`
(Z and X checks) and checks every command cycle, every round into each
decoder, every frame and every result against the models. The sequencer's
testbench runs three builds in `make test`: `D = 17`, `D = 3`, and
`D = 17` with the time count starting 6,000 cycles before its wrap.

The decoder is past 40,000 cells, so `make pnr` lays it out unit by unit at
`D = 17` from one `pnr/config.mk` and one SDC (`pnr/units.sdc`): the
register block, the frame output, the reorder buffer, ingest, the defect
store, the dispatcher and one engine slice (cluster engine with its edge
support, peeler and macros). The top level only connects these units.
The sequencer fits the flow whole (about 87,000 cells and 12 macros), so
`make pnr BLOCK=sequencer` lays out `cq_sequencer` at `D = 17` in one run
from the same config and SDC, with the same checks.
`make pnr BLOCK=bposd` lays out the BP+OSD decoder's seven units at
`CODE = 0` the same way (registers, commit, ingest, window control, OSD
order, OSD eliminate and the engine with its 51 macros). The commit unit
has more port bits than pin slots on its edges, so its pins go on every
track (`PIN_BOUND_UNITS` in `pnr/config.mk`). Each unit's synthesis and
equivalence reference read one copy of the sources, taken when the unit
starts. The units' figures are given in the following table, from
`build/pnr_bposd/summary.rpt` (slacks in ps, 4 flow cores).

| Unit | Cells | Area (um2) | Setup WC | Hold BC | DRC | Equivalence | Minutes |
|---|---|---|---|---|---|---|---|
| `cq_bp_regs` | 1,850 | 232.1 | +435.8 | +16.4 | 0 | proved | 1.3 |
| `cq_bp_commit` | 8,883 | 1,047.7 | +806.6 | +13.2 | 0 | proved, unknown values as don't-care | 2.1 |
| `cq_bp_ingest` | 7,701 | 1,094.1 | +174.5 | +19.4 | 0 | proved | 1.7 |
| `cq_bp_window` | 806 | 81.5 | +442.6 | +13.2 | 0 | proved, unknown values as don't-care | 1.1 |
| `cq_osd_order` | 85,585 | 10,790.1 | +392.0 | +11.6 | 0 | proved, unknown values as don't-care | 8.5 |
| `cq_osd_elim` | 194,271 | 27,259.7 | +670.0 | +19.5 | 0 | proved, unknown values as don't-care | 13.1 |
| `cq_bp_engine` | 156,874 | 30,374.6 | +319.4 | +8.0 | 0 | proved | 11.3 |

## Measured results

### Decoder

The figures below were measured on the current design with the default
seeds. Each names the make target that measured it.

| Target (requirements) | Measured | Make target |
|---|---|---|
| Throughput at p = q = 1%: 40 segments at one round per 400 cycles, `s_syn_tready` never low, at most two windows waiting | at the reset weights (`Ws = Wt = 2`), every round accepted 400 cycles after the previous one over 680 rounds (40 segments), 0 stall cycles, at most 2 windows waiting, largest A_k plus B_(k-1) chain 17,661 cycles against a 30,000-cycle budget | `make perf-throughput` |
| Commit latency at p = q = 0.5%: 99th percentile at most 30,000 cycles | 9,137 cycles over 1,000 segments | `make perf-latency` |
| Accuracy at p = q = 2%: windowed failure rate per segment within 1.25 times whole-experiment decoding | Z checks 1.025, X checks 1.005 (4,000 experiments of 6 segments each, 24,000 segments per check type, fixed seeds) | `make model-test` (`accuracy`) |
| No error of weight 8 or less flips the logical observable | 0 flips over 887 cases of weight 1 to 8 at the top level at each of the weights (2,2), (1,1), (3,3) and (4,4); 0 flips in the model search, which also covers weights (1,4) and (4,1) up to the weighted bound | `make perf-low-weight`, `make model-test` (`lowweight`) |
| 100-round burst at 5% on a 1% background | `s_syn_tready` drops (13,290 stall cycles), all 24 segments bit-exact with their 11 beats, 7 invalid, valid frames resume after the burst; seed 4 likewise (9,218 stall cycles) | `make perf-burst` |
| Zero residual syndrome, in-order commit, every defect resolved once | checked on every experiment and window of every test | `make test` |
| Engine and peeler cycle budgets of the specification, section 9 | every window of the engine tests within both bounds | `make test` (`engine_d17z_budget`) |
| 400 MHz at the ASAP7 slow corner | every unit laid out at 2.5 ns with positive setup slack at WC and hold slack at BC (table below); synthesis of the whole decoder meets 2.5 ns by the layout estimate (+34 ps) and 2.35 ns too (+24 ps), and the worst path with an ideal clock and unbuffered wires has +119.9 ps | `make pnr`, `make synth` |
| RAM on the platform's macros, at most 64 per engine slice and 300 in all | 41 `fakeram7_2048x39` per engine slice, 16 `fakeregfile_128x64` in the defect store, 180 in all; 567,755 um2 and 98,180 cells; no divider or latch | `make synth` |
| Gate level | the synthesized decoder passes the top-level `smoke` test bit-exact, and from unknown state every control output is known from the last reset cycle on | `make gate` |
| 90% line and branch coverage | 99.1% of lines, 98.6% of branches (27 lines excluded, each with a reason in `dv/coverage/exclusions.tsv`); 64 of the 65 cover points of the test plan hit, 1 not hit with its reason | `make coverage` |
| Mutants | 30 mutants, 15 in control logic: 28 killed, 2 waived with reasons in the table | `make mutants` |
| Sequencer mutants | 30 mutants, 15 in control logic: 29 killed, 1 proved equivalent (m61) | `make mutants MUTANT_BLOCK=sequencer` |
| Formal proofs at D = 3 | union-find invariants of every fusion step (from any state that meets them), union by size with ties to the lower defect index, the slot release rules from any ring state and from reset, and the reorder ordering proved unbounded; dispatcher rules from reset bounded at 30 cycles and engine tables at 48 cycles; all 24 proofs and covers pass through both Yosys front ends, which reach the same cover points at the same steps | `make formal` |

The layout figures of `make pnr` per unit are given in the next table.
Slacks are in ps, setup at the slow corner (WC) and hold at the fast
corner (BC). Every net is routed, the router reports no DRC violation, and
the equivalence checker proves each routed netlist equal to its RTL.

| Unit | Area um2 | Cells | Macros | Setup WC | Hold BC | Setup BC | Hold WC |
|---|---|---|---|---|---|---|---|
| `cq_apb_regs` | 114.6 | 971 | 0 | 473.8 | 14.8 | 723.0 | 11.1 |
| `cq_frame_out` | 70.7 | 691 | 0 | 771.6 | 10.1 | 868.4 | 38.5 |
| `cq_commit_reorder` | 1,659.0 | 12,638 | 0 | 567.4 | 20.1 | 762.8 | 52.8 |
| `cq_syn_ingest` | 476.3 | 3,587 | 0 | 754.3 | 14.5 | 848.1 | 20.9 |
| `cq_defect_store` | 5,045.4 | 5,453 | 16 | 429.5 | 25.4 | 1,076.7 | 69.4 |
| `cq_dispatcher` | 2,450.4 | 19,056 | 0 | 703.1 | 9.5 | 1,239.4 | 26.8 |
| `cq_cluster_engine` (one slice) | 143,264.8 | 41,464 | 41 | 243.5 | 15.6 | 1,030.3 | 30.3 |

### Sequencer

The sequencer's figures are given in the following table, measured on the
current design with the default seeds. Each names the make target that
measured it.

| Target (sequencer plan) | Measured | Make target |
|---|---|---|
| Stream at p = q = 1%: 680 syndrome rounds and the final round at one round per 400 cycles into both decoders, `s_meas_tready` never low, zero late commands, zero slips, every round bit-exact | both bases: 681 rounds into each decoder bit-exact with the sequencer model and the injected noise, CNT_LATE 0, CNT_SLIP 0, `s_meas_tready` never low, peak FIFO occupancy 2, the corrected logical equal to the injected error's | `make perf-seq-stream` |
| Burst: the decoders' 5% burst backpressure absorbed with zero slips, peak FIFO occupancy reported | 100 rounds at 5% on a 1% background, 408 rounds: basis Z peak FIFO occupancy X 49, Z 33, decoder stall cycles Z 17,803 and X 40,695; basis X peak X 36, Z 2, stall cycles X 20,108; CNT_SLIP 0, CNT_LATE 0 and every round delivered in both | `make perf-seq-burst` |
| Conditional command: a result beat at t conditions a command released at t + 8 | commands released from t + 6 see the result, and a command released at t + 5 is dropped as unknown | `make test` (`dv/seq` `lat_cond`) |
| Branch on a result: first command of the taken path by t + 16 | t + 11 | `make test` (`dv/seq` `lat_branch`) |
| Round formation: last result beat at t, both `m_syn_*_tvalid` by t + 8 | t + 6, also at most 6 cycles over 1,299 rounds of the stream runs | `make test` (`dv/seq` `lat_round`), `make perf-seq-stream` |
| Result: the later last status beat at t, `m_result_tvalid` by t + 16 | t + 4 | `make test` (`dv/seq` `lat_result`), `make perf-seq-stream` |
| Feed-forward: BRANCH on the decoded logical after n segments | the first command of the path 8 to 10 cycles after the deciding decoder's status beat, both bases | `make test` (`dv/system` `feed_forward`) |
| 400 MHz at the ASAP7 slow corner | laid out whole at 2.5 ns with +125.2 ps of setup slack at WC and +10.0 ps of hold slack at BC (table below); synthesis at full size meets 2.5 ns by the layout estimate (+11.0 ps), and the worst path with an ideal clock misses by 47.5 ps, in the core's tag to anchor path (known issues) | `make pnr BLOCK=sequencer`, `make synth-seq` |
| Arrays above 4,096 bits on macros | 12 macros: program RAM on 2 `fakeram7_2048x39`, map RAM on 2 `fakeregfile_128x64`, the queue and both round FIFOs on 8 `fakeregfile_64x64`; 87,332 cells, 13,224 registers, 20,204.8 um2; no divider or latch | `make synth-seq` |
| Mutants | 30 rows drawn over the sequencer's units, 15 in control logic, on the current RTL: 29 killed, 1 proved equivalent (m61, at `D = 3`, 5 and 17 for both check types) | `make mutants` (in `make ci`), `make -C dv/mutants equiv-m61` |
| Gate level | the synthesized sequencer passes the `noise_z_reset` test bit-exact with its model in lockstep (two experiments of 51 and 22 rounds, both results), and from unknown state every control output is known from the last reset cycle on; all 67 tests of the `D = 17` list of `dv/seq` pass on the netlist | `make gate-seq-smoke`, `make gate-seq-reset`, `make gate-seq-smoke SEQ_GATE_TEST=all` |
| Formal proofs at D = 3 | timed queue at depth 4, unbounded: every command released or dropped once in push order, a drop only of a conditional command, never before its timestamp by the wrapped time order, a flush keeps only the presented command, and the count matches; frame tracker, unbounded: results in experiment order, each with its own experiment's summaries, the summary, raw-logical and result queues within four, and no summary dropped while each decoder ends only started experiments; round slots, bounded at 16 cycles: slots handed over in tag order, once per allocation, holding results only from beats of their own tag; round credit with the former and both round FIFOs at depth 4, unbounded: at most the FIFO depth reserved, every reserved round owed, in the former or in a FIFO, one round or skip per entry, no write into a full FIFO, and words in write order; each passes through both Yosys front ends | `make formal` |
| 90% line and branch coverage | 100.0% of 1,004 lines and 100.0% of 358 branches of `rtl/cq_seq_*.v` and `rtl/cq_sequencer.v` with no exclusion, from the sequencer's testbench and the system cases, and all 98 sequencer cover points of the test plan hit | `make coverage` (in `make ci`) |
| Tests | the sequencer's testbench: 271 runs pass, 0 known failures (67 tests at `D = 17`, 68 at `D = 3`, 68 at `D = 5` and 68 across the time wrap), among them `reset_slots_held` (a reset of one cycle with round slots held), `clear_race`, `time_wrap`, `start_stall` (ten experiments with `m_result_tready` low), `closing_room`, `summary_overrun` (a fifth summary dropped and counted on each type), and `sq02` and `sq05` for the abort alignments of the design review; the system testbench: 17 cases pass, among them short experiments back to back in both bases, one decoder's frames held across four experiments, `m_result_tready` low across eight, aborts at 14 delays, active reset by CPLAY, feed-forward, a shared reset in mid-experiment and a round FIFO at its credit limit | `make test` (`make -C dv/seq test`, `make -C dv/system test`) |

The layout figures of `make pnr BLOCK=sequencer` are given in the next
table, in the units of the decoder's table. Every net is routed, the router
reports no DRC violation, every port has a minimum and a maximum delay,
and the equivalence checker proves the routed netlist equal to the RTL.
The run took 8.1 minutes on three flow cores, with synthesis and the
equivalence check.

| Unit | Area um2 | Cells | Macros | Setup WC | Hold BC | Setup BC | Hold WC |
|---|---|---|---|---|---|---|---|
| `cq_sequencer` (whole) | 21,494.3 | 100,939 | 12 | 125.2 | 10.0 | 514.5 | 47.0 |

The M5 tracks over the open pin strip of each register-file macro are
blocked before detailed routing (`pnr/macro_pin_strip.tcl`), because the
router otherwise dropped a via there, within spacing of the macro's own
power bars.

### BP+OSD decoder

The BP+OSD decoder's figures are given in the following table, measured at
`CODE = 0` (the [[144,12,12]] code) with the default seeds unless a row
says otherwise. Each names the make target that measured it.

| Target (BP+OSD plan) | Measured | Make target |
|---|---|---|
| Stream at p = q = 1%: 40 windows at one round per 400 cycles, iteration limit at its maximum (34), OSD on, `s_syn_tready` never low, every window bit-exact; back-to-back experiments of four rounds or more likewise | Z checks: 40 paced windows (4 ran OSD) and then 87 windows of back-to-back experiments of 4 rounds or more (25 final, 8 ran OSD), every window bit-exact with the model, 0 stall cycles, worst window 1,117 cycles from its start to its status beat; X checks likewise (40 and 86 windows, worst 1,114 cycles) | `make perf-bposd-stream` |
| Latency: every window's status beat within 2,400 cycles of its last round and each window within 1,400 cycles of its start, final and forced-OSD windows included | Z checks: worst 1,114 cycles from the last round and 1,113 from the start over 45 windows (18 final, 8 ran OSD, 4 forced to stop at `E_MAX`); X checks 1,119 and 1,118; at `CODE = 1` four windows found by a search in the model stop at `E_MAX` with every row in use, and the worst window takes 1,060 (Z) and 1,059 (X) cycles from its start | `make perf-bposd-latency` |
| Accuracy in the model at p = q = 1%, 36 rounds: windowed failure rate per experiment within 1.25 times that of whole-experiment BP and OSD-0, at least 100 reference failures | missed: Z checks 1.294 (132 windowed and 102 reference failures in 29,760 experiments), X checks 1.420 (142 and 100 in 34,080 experiments); at `CODE = 1` the ratio is 1.036 and 0.960 | `make -C dv/bposd/model accuracy`, `accuracy-code1` |
| OSD limits: at most one window in 1,000 invalid because of `K_MAX`, `E_MAX` or `R_MAX`, over at least 3,000 windows in the model | Z checks 2.67e-4 (8 K-limit, 0 row-limit, 5 inconsistent of 30,000 windows, 2,818 ran OSD), X checks 3.33e-4 (10, 0 and 6 of 30,000, 2,768 ran OSD) | `make -C dv/bposd/model osd-limits` |
| Every window bit-exact with the model (iterations, convergence, OSD use and reason, every committed bit, the carry, segment order) and zero residual syndrome of every valid experiment | checked on every window of every test; 60 runs pass in `make test` (30 tests in each of the builds `c0z` and `c1x`, both codes and both check types), no listed known failure | `make test` (`make -C dv/bposd test`) |
| Cycle budget of the specification, section 6.2 | every step of every window within its bound, checked by the window checker in every test | `make test` |
| 90% line and branch coverage | 98.6% of 833 lines and 98.0% of 299 branches of `rtl/cq_bp_*.v`, `rtl/cq_osd_*.v` and `rtl/cq_bposd.v`, no exclusion; 17 of the 18 cover points hit, 1 not hit with its reason (known issues) | `make coverage` (in `make ci`) |
| Mutants | 30 rows drawn over the units, 15 in control logic: 29 killed (m97, drawn in place of m83 whose line went in a timing fix, among them), 1 waived (m68, whose new text equals the old state value); 2 rows written by hand, m98 (the OSD fold of a final window, `^` to `\|`) and m99 (the ITER_LIMIT field read as seven bits), both killed in `c0z`, by `osd_final_fold` and `register_access` | `make mutants` (in `make ci`) |
| Formal proofs at `CODE = 1` | elimination at `K_MAX = 2`, `R_MAX = 3`, unbounded: `consistent` exactly when the system has a solution, each solution column once, a pivot column below the candidate count, the solution satisfying the original system, and the step bounds; syndrome ring and window control at `W = 2`, `C = 1`, unbounded: ring count, no acceptance into a full ring, frees of held rounds only, C or R at a time, one final window per closing round, window start only after the previous commit and with its last round held, segment order; each through both Yosys front ends | `make formal` |
| 400 MHz at the ASAP7 slow corner | synthesis at full size meets 2.5 ns by the layout estimate (+31.0 ps); with an ideal clock and wires by area the worst path fails by 142.1 ps, in the eliminate unit's pending-row mask (`pending_reg`), after three rounds of path fixes; laid out unit by unit at `CODE = 0`, every unit met: every net routed, 0 router DRC, worst setup slack at the slow corner +174.5 ps (ingest), worst hold slack at the fast corner +8.0 ps (engine), every routed netlist proved equal to its RTL (known issues) | `make synth-bposd`, `make pnr BLOCK=bposd` |
| Posterior and check-state RAMs on 1R1W macros, no behavioural memory above 4,096 bits | 51 `fakeregfile_64x64`, all in the engine (27 for the posterior RAM, 24 for the check-state RAM); flops by unit: engine 13,696, eliminate 35,904, order 10,326, ingest 1,863, commit 900, registers 333, window control 59; 413,154 cells, 63,081 registers, 66,594.6 um2; no divider or latch | `make synth-bposd` |

## Known issues

Each item is a missed target, a weakness found by a test or by reasoning,
or a step not yet built.

- The synthesis target of +150 ps of worst slack by the layout estimate at
  2.5 ns is not shown directly. The estimate sizes the logic to the clock,
  so at 2.5 ns it reports +34 ps, which only says that the clock is met.
  The same design synthesized for 2.35 ns still meets by the estimate
  (+24 ps), and the worst path with an ideal clock and unbuffered wires has
  +119.9 ps at 2.5 ns, in the peeler's walk (`peel_addr_reg` to
  `rmw_addr_reg`). The routed engine slice has +243.5 ps at the slow
  corner (`make synth`, `make pnr`). This stays listed after two rounds of
  path fixes in this design (the peeler and edge-support request
  registers, then the registered counter events).
- `make pnr` lays out each unit at full size, but not the assembled
  decoder. Every unit takes 30% of the period on each side of its ports
  (750 ps input and output delay), and timing between units is not
  checked beyond that budget. One extraction corner serves both timing
  corners, hold is repaired to a 10 ps margin with 20 ps of hold
  uncertainty, and no separate DRC or LVS deck is run on the GDS. The
  sequencer is laid out whole with the same port budgets, and its hold
  slack at BC (+10.0 ps) ends at the 10 ps repair margin, with nothing to
  spare (`make pnr BLOCK=sequencer`).
- The gate-level run covers the synthesized netlists, not the routed ones,
  with one top-level test of each block (`smoke` for the decoder,
  `noise_z_reset` for the sequencer) and the reset from unknown state
  (`make gate`). The test builds use the synthesis tool's own cell models
  and start from random two-state values, and only the reset runs are
  four-state. The sequencer's netlist of `make synth-seq` is not proved
  equal to its RTL. Its routed netlist is proved by
  `make pnr BLOCK=sequencer`, but it does not run at gate level.
- After the 5% burst, the first valid windows commit up to 48,488 cycles
  after their last needed round (`make perf-burst`). The 30,000-cycle
  figure is the requirements' target at 0.5%, where the 99th percentile is
  9,137 cycles.
- With unequal weights a minimum-weight decoder can fail on an error of
  weight 8 or less. Decoder Specification, section 4.3, gives an eight-fault
  instance at `Ws = 1`, `Wt = 4` that flips the observable in windowed and
  whole-experiment decoding alike. The weight-8 rule is met and tested at
  the four equal settings.
- The cycle bounds of the Decoder Specification, section 9, taken at the
  maxima of its count table, add up to more than the 30,000-cycle chain
  budget, so the throughput claim rests on the measured run, not on the
  bound. In 133 of the 850 peeled engine-test windows at `D = 17` the RTL
  made up to 25 more grow requests than the model counts frontier visits,
  with the same results (`make -C dv engine-budget`).
- The throughput target is claimed at `Ws = Wt = 2`, the reset value of
  WEIGHTS, which accepts any pair from 1 to 4 at run time. The target's
  40-segment stream at 1% was run at nine weight pairs with seeds 41 and 7
  (`make perf-throughput-weights`, not part of `make test`). Every run was
  bit-exact with at most 2 windows waiting, and the target held on both
  seeds at `Ws = Wt = 1`, `Ws = Wt = 2`, `Ws = Wt = 4` and
  `Ws = 2, Wt = 4`. At a weight ratio of 4 the stream stalls `s_syn`.
  `s_syn_tready` is held low for 73,157 and 48,660 cycles at `Ws = 1, Wt = 4` and for 18,364
  and 22,668 cycles at `Ws = 4, Wt = 1`, the largest A_k plus B_(k-1) chain
  reaches 62,142 cycles, and 33 to 39 of the 40 segments commit more than
  30,000 cycles after their needed round. At `Ws = 1, Wt = 3` seed 41
  stalls for 2,631 cycles and seed 7 not at all, with largest chains of
  37,829 and 32,261 cycles. `Ws = 3, Wt = 1` never stalls, but its largest
  chains are 33,394 and 30,347 cycles. At `Ws = 4, Wt = 2` the chain is
  29,652 cycles on seed 41 and 30,754 on seed 7.
- Three same-table paths are kept by reasoning: the peeler's walk update
  (toggle read data through a tag compare into that table's write data),
  the defect test's tag compare that holds back the next state-table read,
  and the cluster parent walk (cluster read data as the next cluster
  address). None runs into another RAM's address.
- The dispatcher proof from reset is bounded at 30 cycles. A seam released
  at the commit of the next core is first reached in step 36 of the
  dispatcher harness (a cover run by hand at depth 48), and a bounded
  proof run at depth 36 went past 420 s, the limit of one proof then.
  That release is made by the slot table, whose release rules are proved
  unbounded from reset (`slots_reset.sby`) under the slot harness's rules
  for ingest and in-order commits. The other dispatcher rules are checked
  past 30 cycles only in simulation. Tags are proved only to the bounded
  depth of the engine proof.
- Mutants m30 and m32 are waived by reasoning, not proved equivalent.
- Sequencer mutant m61 is not killed by the sequencer tests. It sets the
  parity bits outside the observable to one, and there are D(D - 1) of
  them, an even number, so the logical value does not change.
  `make -C dv/mutants equiv-m61` proves the parity unit with m61 equal to
  the original at `D = 3`, 5 and 17 for both check types, and
  `make mutants` runs that proof for the row.
- One cover point of the decoder's test plan is not hit, with its reason
  in `dv/coverage/cover_reasons.tsv`: the internal-error reason, which
  cannot be caused from the ports.
- The module headers give their derived widths as header parameters,
  because Verilog-2005 has no local parameter there. They repeat the
  formulas of `rtl/cq_defs.vh` under other names, and some headers use
  literal widths for fixed fields. An instance must not override them.
- The sequencer proofs run at small builds under harness rules, not on the
  assembled sequencer. The core is in none of them: its credit, START,
  push and allocation rules are assumptions written from the Sequencer
  Specification. The round-slot proof is bounded at 16 cycles, because pdr
  did not converge within the time of one proof, and it uses two
  feedlines, deadlines below eight cycles and no latest-result table. The
  queue proof reads each timestamp from the head slot when the head is
  taken. That every queued command is released, and in which cycle, is
  checked only in simulation (`a_release_cycle`, `a_no_early_wait`).
- At depth 4 a round FIFO holds at most one word in its RAM, so the credit
  proof hardly reaches the FIFO's RAM read path. In a scratch copy, a FIFO
  whose read ignores the word in flight passed the proof at depth 4 and
  failed it at depth 8 (step 17), but at depth 8 pdr did not finish in
  5 minutes, nor a 20-cycle bounded run in 400 s, so `make formal` runs
  depth 4. In simulation the FIFO checker asserts the order of every word.
- The sequencer's synthesis meets 2.5 ns with little margin: +11.0 ps by
  the layout estimate, and with an ideal clock the core's path from
  `tag_reg` to `anchor_reg` misses by 47.5 ps (`make synth-seq`). Before
  the removal of the unreachable fetch arms the same figure was +20.3 ps,
  on the command-time add, and it moves by tens of ps with unrelated
  edits of the core. No path fails after layout (+125.2 ps at WC), so
  none was changed.
- The summary queues hold four entries, and a START waits while four
  experiments are unjoined. `s_frame_*_tready` looks at the count at the
  start of a cycle and the summary is pushed a cycle after its status beat,
  so a decoder that ends more experiments than were started (one experiment
  ended twice, say) can push a fifth summary. That summary is dropped,
  ERRORS OVERRUN is set and CNT_OVERRUN counts it (Sequencer Specification,
  section 7.2, and the test `summary_overrun` of `dv/seq`). The results
  that follow carry the summaries left in the queue, which belong to other
  experiments, until the queues again hold one summary per started
  experiment or the block is reset. A `cq_decoder` never ends an
  experiment twice.
- An ERRORS write-1-to-clear takes effect when the events of its write
  cycle reach the register block, so UNEXPECTED, DUPLICATE and `irq` can
  read back set for up to four cycles after the write (Sequencer Interface
  Specification, section 5.4). An interrupt handler that reads ERRORS at
  once can see them again.
- At `D = 3` and 5 the core reads only the QID bits that the patch needs
  and the map RAM keeps only the index bits it needs, so a QID or an index
  with higher bits set names a real qubit instead of none. The interface
  asks software to write those bits as zero, and nothing checks it.
- A program time left behind `now` for more than 2^47 cycles by an idle
  core is handled by a flag that is covered by reasoning only, because no
  simulation runs that long.
- The simulator's own build of the sequencer's testbench runs at `D = 17`
  only.
- Active reset by CPLAY on the previous round's result works only with
  rounds longer than the spread of the readout latency. The latest-result
  table keeps one result per qubit, so a condition on a round is known only
  between its result's arrival and the arrival of the next round's result
  for the same ancilla. With a latency of 200 to 800 cycles and 400-cycle
  rounds, 2,206 of 2,304 such CPLAYs were dropped as feedback late, as the
  model predicts, so the system case `active_reset` uses 1,200-cycle rounds.
- The sequencer's gate-level targets (`make synth-seq`,
  `make gate-seq-smoke`, with the default test and with all tests, and
  `make gate-seq-reset`) ran on the current RTL, and the decoder's
  (`make gate-smoke`, `make gate-reset`) did not. The gate-level build has
  no bound checkers, and `make gate-seq-reset` checks the outputs for
  unknown values from the last reset cycle on, so the first cycle of a
  reset is checked at gate level only in the two-state runs of the bench.
- The proofs' and the mutant runs' time limits (`PROOF_TIME`, and the
  mutant build and test limits) count wall-clock seconds, so a heavily
  loaded machine can fail a proof or a mutant row on time even though its
  CPU time is well inside the limit. The two-core time of `.ci/run` was
  measured once, on a machine whose other cores were mostly idle.
- The BP+OSD decoder misses its accuracy target in the model at `CODE = 0`:
  the windowed failure rate is 1.294 (Z checks) and 1.420 (X checks) times
  that of whole-experiment decoding, against 1.25
  (`make -C dv/bposd/model accuracy`). The first bin function, in powers of
  two, gave 2.36 and 2.94, because quiet variables and the variables next to
  an unexplained defect shared one bin and the candidates ran out in the
  earliest rounds. Uniform bins of 8 were the second attempt. Most of the
  remaining gap is windows invalid by the K limit or inconsistent, and the
  windowing itself. `CODE = 1` meets the target.
- The BP+OSD decoder is laid out unit by unit (`make pnr BLOCK=bposd`),
  not assembled, with the same 750 ps port budgets as the decoder's units,
  so paths between units are not checked beyond that budget; the ingest
  and order units have paths from input to output that take both budgets.
  The engine's hold slack at the fast corner (+8.0 ps) is below the 10 ps
  repair margin, though not negative. Four units (commit, window control,
  order, eliminate) are proved equal to their RTL with unknown values of
  the reference taken as don't-care; the first three such findings of each
  were read and are default values of multiplexers that their enables
  cover, and the rest were not read. The full-size synthesis
  (`make synth-bposd`) still reports the worst ideal-clock path failing by
  142.1 ps in the eliminate unit's pending-row mask after three rounds of
  fixes (the layout estimate meets by 31.0 ps), where the laid-out
  eliminate unit meets with +670.0 ps. No gate-level run of the BP+OSD
  decoder has been made. The ASAP7 RAM view's read-row register fans out
  to every read-data bit of a one-row RAM, which starts the engine's
  tightest paths. The view belongs to the released blocks and was left
  unchanged. The earlier equivalence failure of the register block came
  from a merge between its synthesis and its reference, which now read one
  copy of the sources.
- The elimination proof runs at `K_MAX = 2` and `R_MAX = 3`. At 4 and 6,
  and at 3 and 4, pdr did not decide within 15 minutes, and 3 by 3 and 2 by
  4 took 8 to 10 minutes under load, beyond the time of one proof in CI.
  No port shows pivot rows, so "pivot columns reduced" is proved only
  through the solution properties. The ring proof holds safety only, with
  stand-ins for the engine, OSD and commit units, and the ring's detector
  data is checked in simulation only.
- At `CODE = 1` the windows that stop the OSD scan at `E_MAX` with every
  row in use come from a search in the model (`osd_row_limit`, and the
  forced windows of `make perf-bposd-latency`), which starts from a
  constructed pattern and keeps each toggled error that does not lower
  the rows in use; they end with 62 or 63 candidates, one or two below
  `K_MAX`. No limit-1 window was found. No window combines the largest
  iteration limit with an OSD scan to `E_MAX`, which is the worst case of
  the cycle budget. At `CODE = 1` windows are 1,200 cycles apart but may
  take 1,400, so the 2,400-cycle latency holds there only while windows
  average at most 1,200 cycles.
- `make test` runs the BP+OSD testbench in the builds `c0z` and `c1x`,
  which cover both codes and both check types between them; `c0x` and
  `c1z` run with `make -C dv/bposd test-all`, which passed on the current
  RTL and tests in all four builds (120 runs, each build run on its own
  with `TEST_BUILDS`). The unit
  testbenches of the engine (`dv/bposd/engine`) and of the OSD units
  (`dv/bposd/osd`) and the register test are not in `make test`, for their
  build time. The testbench counts a logical flip of a valid experiment
  whose frames match the model as a decoder failure, not a test failure.
- One-line faults tried in scratch copies of the BP+OSD commit and
  register units left seven that the default tests of `c0z` and `c1z`
  do not see. In the commit unit, `sol_b_index_reg < N` read as `<=`
  drops carry bit 0 when the OSD solution of a window that is not final
  holds the measurement error of check 0 in its round `C - 1`. In the
  register unit, they are a SCALE write with bits above 2:0 set being
  refused, a CNT_CLEAR write without bit 0 clearing the counters, a write
  of one to an ERRORS bit in the cycle after its event clearing it, a
  CNT_CLEAR write counting a round accepted in the cycle before it,
  `pslverr` raised on an access during reset, and counters cut to 16 bits.
  Each register fault was shown by a stimulus written in a scratch copy
  of the testbench, which failed on its fault and passed on this RTL.
  The commit fault's stimulus was only reasoned out, not run, and none of
  these is a test yet.
- One BP+OSD cover point is not hit: a solution stream that ends 1 to 8
  cycles before its commit starts. The window control starts the stream
  only with its commit, which the commit interface allows, so it cannot
  be reached with this RTL; `osd_commit_held` holds the segment ahead past
  the window's step bounds and checks that no stream ends while the commit
  waits.
- The lattice-surgery merge decoder, which the requirements list among the
  blocks needed, is not built yet. The blocks are added one at a time, and
  that one comes after the BP+OSD decoder.

Tool versions and the tool that runs each step are in `tools/README.rst`.

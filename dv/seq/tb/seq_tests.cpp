// ============================================================================
// seq_tests.cpp : named sequencer tests and the command line
// ============================================================================
#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "seq_bench.h"

namespace {

using namespace seqasm;

// ============================================================================
// Helpers
// ============================================================================
constexpr uint32_t kPeriod = 400;   // one round per microsecond at 400 MHz
constexpr uint32_t kTimeout = 1000;

void prepare(SeqBench& bench, const FeedMap& map = FeedMap::standard(), uint32_t timeout = kTimeout) {
  bench.reset(8);
  bench.load_map(map);
  bench.write(seqreg::ROUND_TIMEOUT, timeout);
  bench.write(seqreg::IRQ_ENABLE, seqreg::ERR_ALL);
  bench.run_apb();
}

int plan(SeqBench& bench, int basis, int mode, int rounds, double p = 0.0, double q = 0.0) {
  return bench.fabric.add_experiment(basis, mode, rounds, p, q, bench.rng().next());
}

bool execute(SeqBench& bench, const Program& program, int results, uint64_t limit) {
  bench.load_program(program);
  bench.run_program(program.base());
  bench.run_apb();
  return bench.finish_program(results, limit);
}

bool conclude(SeqBench& bench) {
  if (!bench.stopped()) {
    bench.closing_reads();
    bench.check_rounds_and_logicals();
  }
  return bench.ok();
}

// One experiment from address 0x100 after a reset, checked in full
bool run_after_reset(SeqBench& bench, int basis, int mode, int rounds, uint32_t lead) {
  bench.write(seqreg::ROUND_TIMEOUT, kTimeout);
  plan(bench, basis, mode, rounds, 0.01, 0.01);
  Program second(0x100);
  second.experiment(basis, mode, rounds, lead, kPeriod);
  second.add(halt());
  execute(bench, second, 1, 40000);
  return conclude(bench);
}

uint32_t reg(SeqBench& bench, uint32_t addr) { return bench.read_now(addr); }

// Fails unless the counter satisfies the test's own expectation
void expect_count(SeqBench& bench, uint32_t addr, const std::string& name, bool (*rule)(uint32_t), const char* rule_text) {
  if (bench.stopped()) return;
  uint32_t value = reg(bench, addr);
  if (!rule(value)) bench.fail(name + " is " + std::to_string(value) + ", expected " + rule_text);
  else if (bench.options().verbose) bench.note(name + " " + std::to_string(value));
}
bool is_zero(uint32_t value) { return value == 0; }
bool is_nonzero(uint32_t value) { return value != 0; }

void expect_errors(SeqBench& bench, uint32_t set, uint32_t clear) {
  if (bench.stopped()) return;
  uint32_t errors = reg(bench, seqreg::ERRORS);
  for (int b = 0; b <= seqreg::ERR_OVERRUN; ++b) {
    if (((set >> b) & 1u) && !((errors >> b) & 1u)) bench.fail("ERRORS bit " + std::to_string(b) + " clear, expected set");
    if (((clear >> b) & 1u) && ((errors >> b) & 1u)) bench.fail("ERRORS bit " + std::to_string(b) + " set, expected clear");
  }
}

// Feedline and slot of a qubit in the standard map
int feedline_of(int qid) {
  if (qid >= kQidZ) return 18 + (qid - kQidZ) / kFeedSlots;
  if (qid >= kQidX) return (qid - kQidX) / kFeedSlots;
  return 36 + qid / kFeedSlots;
}

// Result value a planned noiseless experiment gives for an ancilla in round 0
int ancilla_value(const PlannedExperiment& exp, int qid) {
  if (qid >= kQidZ) return exp.basis == 1 ? exp.reference[qid - kQidZ] : 0;
  return exp.basis == 0 ? exp.reference[qid - kQidX] : 0;
}

std::string plus(int64_t value) { return (value >= 0 ? "+" : "") + std::to_string(value); }

// Cycle since reset of a command's stamp field, within 2^28 cycles of reset
int64_t stamp_cycle(uint64_t word) { return static_cast<int64_t>(((word & 0xfffffff) - kTimeReset) & 0xfffffff); }

// ============================================================================
// Instructions
// ============================================================================
bool test_nop(const Options& options, uint64_t seed) {
  SeqBench bench(options, "nop", seed);
  prepare(bench);
  plan(bench, 0, 0, 2);
  Program program;
  for (int i = 0; i < 5; ++i) program.add(nop());
  program.add(start(100, 0, 0));
  program.add(nop());
  program.add(meas(0, false));
  program.add(nop());
  program.add(wait(kPeriod));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(nop() | 0x0fffffffffffffffull);  // fields of a NOP are ignored
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 20000);
  return conclude(bench);
}

bool test_start(const Options& options, uint64_t seed) {
  SeqBench bench(options, "start", seed);
  prepare(bench);
  Program program;
  const uint32_t leads[] = {0, 1, 37, 1500, 0xffff};
  for (int i = 0; i < 5; ++i) {
    int basis = i & 1, mode = (i >> 1) & 1;
    int rounds = i % 3;
    plan(bench, basis, mode, rounds);
    program.experiment(basis, mode, rounds, leads[i], kPeriod);
  }
  program.add(halt());
  execute(bench, program, 5, 200000);
  return conclude(bench);
}

bool test_play(const Options& options, uint64_t seed) {
  SeqBench bench(options, "play", seed);
  prepare(bench);
  plan(bench, 0, 0, 1);
  Program program;
  program.add(play(5, 1, 2, 3));  // outside an experiment
  program.add(start(200, 0, 0));
  for (int i = 0; i < 40; ++i) {
    uint64_t r = bench.rng().next();
    program.add(play(static_cast<uint32_t>(r % 300), static_cast<uint32_t>(r >> 16) & 0x3ff,
                     static_cast<uint32_t>(r >> 26) & 0xff, static_cast<uint32_t>(r >> 34) & 0xff));
  }
  program.add(play(0xffff, 0x3ff, 0xff, 0xff));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 200000);
  return conclude(bench);
}

// A CPLAY on a round-0 ancilla of a noiseless experiment, after its result is in
bool cplay_case(const Options& options, uint64_t seed, const char* name, int which) {
  SeqBench bench(options, name, seed);
  prepare(bench);
  int index = plan(bench, 0, 0, 1);
  const PlannedExperiment& exp = bench.fabric.experiments()[index];
  Program program;
  program.add(start(100, 0, 0));
  program.add(meas(0, false));
  std::vector<int> qids = {kQidX + 3 % kStabs, kQidX + 77 % kStabs, kQidZ + 5 % kStabs, kQidZ + 140 % kStabs};
  if (which == 2) {
    // Unknown: released before the result can have arrived
    for (int qid : qids) program.add(cplay(20, 0x10, 1, 2, qid, 0, 0));
    program.add(wait(1500));
    // QIDs past the last qubit are never known, also after the readout
    for (int qid : {kQubits, 600, 1023}) program.add(cplay(0, 0x11, 1, 2, qid, 0, 0));
    program.add(wait(10));
  } else {
    program.add(wait(1500));
    for (int qid : qids) {
      bool value = ancilla_value(exp, qid);
      program.add(cplay(0, qid & 0x3ff, 1, 2, qid, 0, which == 0 ? value : !value));
    }
  }
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 50000);
  uint32_t issued = 0;
  for (const CommandRecord& command : bench.commands()) issued += (command.word >> 62) == 0;
  if (!bench.stopped()) {
    uint32_t want = which == 0 ? 4 : 0;
    if (issued != want) bench.fail("plays issued " + std::to_string(issued) + ", expected " + std::to_string(want));
    if (which == 1) expect_count(bench, seqreg::CNT_COND_FALSE, "CNT_COND_FALSE", is_nonzero, "nonzero");
    if (which == 2) expect_count(bench, seqreg::CNT_FEEDBACK, "CNT_FEEDBACK", is_nonzero, "nonzero");
  }
  return conclude(bench);
}
bool test_cplay_true(const Options& o, uint64_t s) { return cplay_case(o, s, "cplay_true", 0); }
bool test_cplay_false(const Options& o, uint64_t s) { return cplay_case(o, s, "cplay_false", 1); }
bool test_cplay_unknown(const Options& o, uint64_t s) { return cplay_case(o, s, "cplay_unknown", 2); }

bool test_meas(const Options& options, uint64_t seed) {
  SeqBench bench(options, "meas", seed);
  prepare(bench);
  Program program;
  for (int e = 0; e < 3; ++e) {
    int rounds = 2 + e;
    plan(bench, e & 1, 0, rounds);
    program.add(start(150, e & 1, 0));
    for (int r = 0; r < rounds; ++r) {
      uint64_t x = bench.rng().next();
      program.add(meas(static_cast<uint32_t>(x % 200), false, static_cast<uint32_t>(x >> 20) & 0x3ff,
                       static_cast<uint32_t>(x >> 30) & 0xff, static_cast<uint32_t>(x >> 40) & 0xff));
      program.add(wait(kPeriod));
    }
    program.add(meas(3, true, 0x155, 0xaa, 0x55));
    program.add(end());
  }
  program.add(halt());
  execute(bench, program, 3, 100000);
  return conclude(bench);
}

bool test_wait(const Options& options, uint64_t seed) {
  SeqBench bench(options, "wait", seed);
  prepare(bench);
  plan(bench, 0, 0, 3);
  Program program;
  program.add(start(50, 0, 0));
  program.add(wait(0));
  program.add(meas(0, false));
  program.add(wait(1));
  program.add(play(0, 1, 1, 1));
  program.add(wait(5000));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(wait(123));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 100000);
  return conclude(bench);
}

bool test_retime(const Options& options, uint64_t seed) {
  SeqBench bench(options, "retime", seed);
  prepare(bench);
  plan(bench, 1, 0, 2);
  Program program;
  program.add(retime(300));
  program.add(play(0, 2, 2, 2));
  program.add(start(0, 1, 0));
  program.add(meas(0, false));
  program.add(retime(900));
  program.add(play(0, 3, 3, 3));
  program.add(meas(10, false));
  program.add(retime(0));  // PT now behind the queued commands
  program.add(play(0, 4, 4, 4));
  program.add(wait(kPeriod));
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 50000);
  return conclude(bench);
}

bool test_loop_nested(const Options& options, uint64_t seed) {
  SeqBench bench(options, "loop_nested", seed);
  prepare(bench);
  plan(bench, 0, 1, 3 * 2 + 1);
  Program program;
  program.add(start(100, 0, 1));
  program.add(loop(3));
  program.add(play(0, 7, 7, 7));
  program.add(loop(2));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(endloop());
  program.add(endloop());
  program.add(loop(1));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(endloop());
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 100000);
  return conclude(bench);
}

bool test_branch_always(const Options& options, uint64_t seed) {
  SeqBench bench(options, "branch_always", seed);
  prepare(bench);
  plan(bench, 0, 0, 1);
  Program program;
  program.add(start(100, 0, 0));
  program.add_to(branch(0), "over");
  program.add(illegal(13));
  program.add(play(0, 0x3f0, 0, 0));
  program.label("over");
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(loop(2));
  program.add_to(branch(0), "inside");
  program.add(play(0, 0x3f1, 0, 0));
  program.label("inside");
  program.add(play(0, 0x3f2, 0, 0));
  program.add(endloop());
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 50000);
  return conclude(bench);
}

// Branches on round-0 ancillas whose values the plan fixes, taken and not
bool test_branch_bit(const Options& options, uint64_t seed) {
  SeqBench bench(options, "branch_bit", seed);
  prepare(bench);
  int index = plan(bench, 0, 0, 2);
  const PlannedExperiment& exp = bench.fabric.experiments()[index];
  int qid = kQidX + 9 % kStabs;
  bool value = ancilla_value(exp, qid);
  Program program;
  program.add(start(100, 0, 0));
  program.add(meas(0, false));
  program.add_to(branch_bit(0, qid, 0, value), "taken");
  program.add(play(0, 0x100, 0, 0));
  program.label("taken");
  program.add(play(0, 0x101, 0, 0));
  program.add(meas(kPeriod, false));
  program.add_to(branch_bit(0, qid, 1, !value), "skipped");
  program.add(play(0, 0x102, 0, 0));
  program.label("skipped");
  program.add(wait(2 * kPeriod));
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 50000);
  int played_100 = 0, played_102 = 0;
  for (const CommandRecord& command : bench.commands()) {
    int target = (command.word >> 52) & 0x3ff;
    played_100 += target == 0x100 && (command.word >> 62) == 0;
    played_102 += target == 0x102 && (command.word >> 62) == 0;
  }
  if (!bench.stopped() && (played_100 != 0 || played_102 != 1))
    bench.fail("branch paths: target 0x100 played " + std::to_string(played_100) + " times (0 expected), 0x102 " +
               std::to_string(played_102) + " times (1 expected)");
  return conclude(bench);
}

// Branches on the logical of the experiment just closed, with both polarities
bool test_branch_logical(const Options& options, uint64_t seed) {
  SeqBench bench(options, "branch_logical", seed);
  prepare(bench);
  Program program;
  for (int e = 0; e < 2; ++e) {
    int basis = e;
    plan(bench, basis, 0, 2 * kD, 0.01, 0.01);
    program.experiment(basis, 0, 2 * kD, 200, kPeriod);
    program.add_to(branch_logical(0, basis, 0, false), "even" + std::to_string(e));
    program.add(play(0, 0x200, 0, 0));
    program.add_to(branch(0), "joined" + std::to_string(e));
    program.label("even" + std::to_string(e));
    program.add(play(0, 0x201, 0, 0));
    program.label("joined" + std::to_string(e));
    program.add_to(branch_logical(0, basis == 0 ? kTypeX : kTypeZ, 1, true), "odd" + std::to_string(e));
    program.add(play(0, 0x202, 0, 0));
    program.label("odd" + std::to_string(e));
  }
  program.add(halt());
  execute(bench, program, 2, 200000);
  return conclude(bench);
}

bool test_end(const Options& options, uint64_t seed) {
  SeqBench bench(options, "end", seed);
  prepare(bench);
  Program program;
  for (int e = 0; e < 3; ++e) {
    plan(bench, 0, 0, e);
    program.add(start(100, 0, 0));
    for (int r = 0; r < e; ++r) program.add(meas(0, false));
    program.add(meas(0, true));
    program.add(end());
    program.add(play(0, 1, 1, 1));
  }
  program.add(halt());
  execute(bench, program, 3, 60000);
  return conclude(bench);
}

bool test_irq(const Options& options, uint64_t seed) {
  SeqBench bench(options, "irq", seed);
  prepare(bench);
  bench.write(seqreg::IRQ_ENABLE, 1u << seqreg::ERR_PROGRAM_IRQ);
  plan(bench, 0, 0, 1);
  Program program;
  program.add(start(100, 0, 0));
  program.add(meas(0, false));
  program.add(irq());
  program.add(meas(kPeriod, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 20000);
  expect_errors(bench, 1u << seqreg::ERR_PROGRAM_IRQ, 0);
  bench.write(seqreg::ERRORS, 1u << seqreg::ERR_PROGRAM_IRQ);
  bench.run_apb();
  expect_errors(bench, 0, 1u << seqreg::ERR_PROGRAM_IRQ);
  return conclude(bench);
}

// CNT_CLEAR and an ERRORS clear in mid-run, with late commands counting
// around them, then both again once idle; TIME_HI after a TIME_LO read
bool test_counters(const Options& options, uint64_t seed) {
  SeqBench bench(options, "counters", seed);
  prepare(bench);
  plan(bench, 0, 0, 8);
  Program program;
  program.add(start(100, 0, 0));
  program.add(loop(8));
  program.add(play(0, 1, 1, 1));
  program.add(play(0, 2, 2, 2));  // one late per round
  program.add(meas(4, false));
  program.add(wait(kPeriod));
  program.add(endloop());
  program.add(meas(4, true));
  program.add(end());
  program.add(halt());
  bench.load_program(program);
  // The clears come 20 cycles after the fifth late command, which follows
  // the fourth trigger by 397 cycles
  int triggers = 0;
  bench.fabric.on_trigger = [&](int, int, uint64_t t) {
    if (++triggers != 4) return;
    bench.at(t + 396 + 20, [&] {
      bench.write(seqreg::CNT_CLEAR, 1);
      bench.write(seqreg::ERRORS, 1u << seqreg::ERR_LATE);
    });
  };
  bench.run_program(0);
  bench.run_apb();
  bench.finish_program(1, 30000);
  expect_count(bench, seqreg::CNT_LATE, "CNT_LATE", is_nonzero, "nonzero");
  bench.write(seqreg::CNT_CLEAR, 1);
  bench.write(seqreg::ERRORS, seqreg::ERR_ALL);
  bench.run_apb();
  expect_count(bench, seqreg::CNT_COMMANDS, "CNT_COMMANDS", is_zero, "0 after the clear");
  expect_count(bench, seqreg::PEAK_FIFO, "PEAK_FIFO", is_zero, "0 after the clear");
  expect_errors(bench, 0, seqreg::ERR_ALL);
  bench.read(seqreg::TIME_LO, nullptr);
  bench.read(seqreg::TIME_HI, nullptr);
  return conclude(bench);
}

// CNT_CLEAR, and then an ERRORS clear of LATE, swept from three cycles before
// to seven after a late command's acceptance, one offset per round. Each
// clear is followed by reads of CNT_LATE and ERRORS once the model has
// settled, and irq is compared throughout.
bool test_clear_race(const Options& options, uint64_t seed) {
  SeqBench bench(options, "clear_race", seed);
  prepare(bench);
  const int offsets = 11, rounds = 2 * offsets + 2;
  plan(bench, 0, 0, rounds);
  Program program;
  program.add(start(100, 0, 0));
  program.add(loop(rounds));
  program.add(play(0, 1, 1, 1));
  program.add(play(0, 2, 2, 2));
  program.add(meas(4, false));
  program.add(wait(kPeriod));
  program.add(endloop());
  program.add(meas(4, true));
  program.add(end());
  program.add(halt());
  bench.load_program(program);
  int triggers = 0;
  bench.fabric.on_trigger = [&](int, int, uint64_t t) {
    int step = triggers++;
    if (step >= 2 * offsets) return;
    int delta = step % offsets - 3;
    uint32_t addr = step < offsets ? seqreg::CNT_CLEAR : seqreg::ERRORS;
    uint32_t data = step < offsets ? 1u : 1u << seqreg::ERR_LATE;
    bench.at(t + 396 + delta, [&bench, addr, data] { bench.write(addr, data); });
    bench.at(t + 396 + delta + 60, [&bench] {
      bench.read(seqreg::CNT_LATE, nullptr);
      bench.read(seqreg::ERRORS, nullptr);
    });
  };
  bench.run_program(0);
  bench.run_apb();
  bench.finish_program(1, 40000);
  return conclude(bench);
}

bool test_halt(const Options& options, uint64_t seed) {
  SeqBench bench(options, "halt", seed);
  prepare(bench);
  plan(bench, 0, 0, 1);
  plan(bench, 1, 1, 1);
  Program program;
  program.experiment(0, 0, 1, 100, kPeriod);
  program.add(halt());
  uint32_t second = program.here();
  program.experiment(1, 1, 1, 100, kPeriod);
  program.add(halt());
  execute(bench, program, 1, 30000);
  if (!bench.stopped()) {
    bench.run_program(second);
    bench.run_apb();
    bench.finish_program(2, 30000);
  }
  return conclude(bench);
}

// ============================================================================
// Error cases
// ============================================================================
bool test_err_late(const Options& options, uint64_t seed) {
  SeqBench bench(options, "err_late", seed);
  prepare(bench);
  plan(bench, 0, 0, 3);
  Program program;
  program.add(start(100, 0, 0));
  program.add(play(50, 1, 1, 1));
  program.add(play(50, 2, 2, 2));  // same cycle, goes out one late
  program.add(meas(50, false));    // late trigger
  program.add(wait(kPeriod));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  bench.load_program(program);
  // A stall of the command port on the second round as well
  bench.cmd_ready.hold_low(bench.now() + 900, bench.now() + 1100);
  bench.run_program(0);
  bench.run_apb();
  bench.finish_program(1, 30000);
  expect_count(bench, seqreg::CNT_LATE, "CNT_LATE", is_nonzero, "nonzero");
  expect_errors(bench, 1u << seqreg::ERR_LATE, 0);
  return conclude(bench);
}

bool test_err_slip(const Options& options, uint64_t seed) {
  SeqBench bench(options, "err_slip", seed);
  prepare(bench);
  bench.fabric.set_latency(800, 800);
  plan(bench, 0, 0, 8);
  Program program;
  program.add(start(100, 0, 0));
  program.add(loop(8));
  program.add(meas(0, false));
  program.add(wait(20));  // faster than four slots can turn over
  program.add(endloop());
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 40000);
  expect_count(bench, seqreg::CNT_SLIP, "CNT_SLIP", is_nonzero, "nonzero");
  return conclude(bench);
}

bool test_err_unexpected(const Options& options, uint64_t seed) {
  SeqBench bench(options, "err_unexpected", seed);
  FeedMap map = FeedMap::standard();
  // Indexes out of range for their role on the two last feedlines, within
  // the index bits that a small build stores
  const int top = kIndexMask, middle = (kStabs + kIndexMask) / 2 + 1;
  const uint16_t ancilla_fields[] = {
      static_cast<uint16_t>(1u << 9 | kStabs), static_cast<uint16_t>(1u << 9 | (kD == 17 ? 200 : middle)),
      static_cast<uint16_t>(1u << 9 | top), static_cast<uint16_t>(2u << 9 | kStabs),
      static_cast<uint16_t>(2u << 9 | (kD == 17 ? 300 : top))};
  const uint16_t data_fields[] = {static_cast<uint16_t>(3u << 9 | kData),
                                  static_cast<uint16_t>(3u << 9 | (kD == 17 ? 300 : (kData + top) / 2 + 1)),
                                  static_cast<uint16_t>(3u << 9 | top)};
  for (int i = 0; i < 5; ++i) map.slot[78][i] = ancilla_fields[i];
  for (int i = 0; i < 3; ++i) map.slot[79][i] = data_fields[i];
  prepare(bench, map);
  // A beat on each, with the tag of the trigger just accepted
  int last_tag = -1, last_kind = 0;
  uint64_t last_trigger = 0;
  bench.fabric.on_trigger = [&](int tag, int kind, uint64_t t) {
    last_tag = tag;
    last_kind = kind;
    last_trigger = t;
  };
  bench.fabric.faults.stale = 0.5;
  plan(bench, 0, 0, 6);
  Program program;
  program.experiment(0, 0, 6, 100, kPeriod);
  program.add(halt());
  // Beats the collector cannot place: a feedline past the last, an unused
  // feedline, a data slot in a syndrome readout and a tag never issued
  bench.override_inputs = [&](SeqInputs& in) {
    uint64_t t = bench.now();
    if (in.s_meas_tvalid) return;
    if (last_tag >= 0 && t == last_trigger + 20) {
      uint32_t feedline = last_kind == 2 ? 79 : 78, mask = last_kind == 2 ? 0x07 : 0x1f;
      in.s_meas_tdata = static_cast<uint32_t>(last_tag) << 24 | feedline << 16 | mask << 8 | 0x15;
    } else if (t == 3000 || t == 3001) in.s_meas_tdata = 0x00500000u | 0x0301u | (bench.rng().next() & 0xff000000u);
    else if (t == 3004) in.s_meas_tdata = 0x004e0000u | 0x0f0fu;
    else if (t == 3100) in.s_meas_tdata = 0x00240000u | 0xff00u;
    else if (t == 3200) in.s_meas_tdata = 0xee120000u | 0xff00u;
    else return;
    in.s_meas_tvalid = true;
  };
  execute(bench, program, 1, 40000);
  expect_count(bench, seqreg::CNT_UNEXPECTED, "CNT_UNEXPECTED", is_nonzero, "nonzero");
  return conclude(bench);
}

bool test_err_duplicate(const Options& options, uint64_t seed) {
  SeqBench bench(options, "err_duplicate", seed);
  prepare(bench);
  bench.fabric.faults.duplicate = 1.0;
  plan(bench, 1, 0, 6);
  Program program;
  program.experiment(1, 0, 6, 100, kPeriod);
  program.add(halt());
  execute(bench, program, 1, 40000);
  expect_count(bench, seqreg::CNT_DUPLICATE, "CNT_DUPLICATE", is_nonzero, "nonzero");
  return conclude(bench);
}

bool test_err_incomplete(const Options& options, uint64_t seed) {
  SeqBench bench(options, "err_incomplete", seed);
  prepare(bench);
  bench.fabric.faults.drop = 0.5;
  plan(bench, 0, 1, 8, 0.01, 0.01);
  plan(bench, 1, 0, 8, 0.01, 0.01);
  Program program;
  program.experiment(0, 1, 8, 100, kPeriod);
  program.experiment(1, 0, 8, 100, kPeriod);
  program.add(halt());
  execute(bench, program, 2, 60000);
  expect_count(bench, seqreg::CNT_INCOMPLETE, "CNT_INCOMPLETE", is_nonzero, "nonzero");
  return conclude(bench);
}

bool test_err_order(const Options& options, uint64_t seed) {
  SeqBench bench(options, "err_order", seed);
  prepare(bench);
  bench.decoder_z.corrupt_index(0, 1);
  bench.decoder_x.corrupt_index(1, 0);
  plan(bench, 0, 0, 2 * kD + 3, 0.005, 0.005);
  plan(bench, 1, 0, kD, 0.005, 0.005);
  plan(bench, 0, 0, 4, 0.005, 0.005);
  Program program;
  program.experiment(0, 0, 2 * kD + 3, 100, kPeriod);
  program.experiment(1, 0, kD, 100, kPeriod);
  program.experiment(0, 0, 4, 100, kPeriod);
  program.add(halt());
  execute(bench, program, 3, 200000);
  expect_count(bench, seqreg::CNT_ORDER, "CNT_ORDER", is_nonzero, "nonzero");
  return conclude(bench);
}

bool test_err_invalid(const Options& options, uint64_t seed) {
  SeqBench bench(options, "err_invalid", seed);
  prepare(bench);
  bench.decoder_x.mark_invalid(0, 0);
  bench.decoder_z.mark_invalid(1, 1);
  plan(bench, 1, 0, 2 * kD, 0.005, 0.005);
  plan(bench, 0, 1, 2 * kD, 0.005, 0.005);
  Program program;
  program.experiment(1, 0, 2 * kD, 100, kPeriod);
  program.experiment(0, 1, 2 * kD, 100, kPeriod);
  program.add(halt());
  execute(bench, program, 2, 200000);
  expect_count(bench, seqreg::CNT_INVALID, "CNT_INVALID", is_nonzero, "nonzero");
  return conclude(bench);
}

// Five experiment ends back to back on both streams with none started. The
// ready looks at the count before the previous status beat's push, so the
// fifth beat is taken and its summary meets a full queue on each type. A
// sixth end then waits on the full queue until the reset.
bool test_summary_overrun(const Options& options, uint64_t seed) {
  SeqBench bench(options, "summary_overrun", seed);
  prepare(bench);
  constexpr int kEnds = 5;
  const uint64_t from = bench.now() + 20;
  constexpr uint32_t kStatus = 1u << 17 | 1u << 18;  // segment 0, valid, last of its experiment
  constexpr uint32_t kOverrun = 1u << seqreg::ERR_OVERRUN;
  int sent[2] = {0, 0};
  int64_t low_from[2] = {-1, -1};
  bool ready_now[2] = {true, true};
  bool irq_now = false;

  bench.override_inputs = [&](SeqInputs& in) {
    if (bench.now() < from) return;
    in.s_frame_z_tvalid = sent[0] <= kEnds;
    in.s_frame_z_tdata = kStatus;
    in.s_frame_z_tlast = true;
    in.s_frame_x_tvalid = sent[1] <= kEnds;
    in.s_frame_x_tdata = kStatus;
    in.s_frame_x_tlast = true;
  };
  bench.monitors.push_back([&](const SeqInputs& in, const SeqOutputs& out, uint64_t t) {
    if (in.s_frame_z_tvalid && out.s_frame_z_tready) ++sent[0];
    if (in.s_frame_x_tvalid && out.s_frame_x_tready) ++sent[1];
    ready_now[0] = out.s_frame_z_tready;
    ready_now[1] = out.s_frame_x_tready;
    if (t >= from && !out.s_frame_z_tready && low_from[0] < 0) low_from[0] = static_cast<int64_t>(t);
    if (t >= from && !out.s_frame_x_tready && low_from[1] < 0) low_from[1] = static_cast<int64_t>(t);
    irq_now = out.irq;
  });
  bench.run_cycles(60);

  // five taken, ready low from the cycle after the fifth, and the sixth waits
  const int64_t want_low = static_cast<int64_t>(from) + kEnds;
  for (int type : {0, 1}) {
    const std::string name = type ? "s_frame_x" : "s_frame_z";
    if (sent[type] != kEnds)
      bench.fail(name + ": " + std::to_string(sent[type]) + " status beats taken, expected 5");
    if (low_from[type] != want_low)
      bench.fail(name + "_tready low from " + std::to_string(low_from[type]) + ", expected " + std::to_string(want_low));
    if (ready_now[type]) bench.fail(name + "_tready high again with four summaries and nothing to join");
  }
  if (!irq_now) bench.fail("irq low with OVERRUN set and enabled");
  expect_errors(bench, kOverrun, seqreg::ERR_ALL & ~kOverrun);
  expect_count(bench, seqreg::CNT_OVERRUN, "CNT_OVERRUN", [](uint32_t v) { return v == 2; }, "2, one per type");
  expect_count(bench, seqreg::CNT_RESULTS, "CNT_RESULTS", is_zero, "0");
  if (!bench.stopped() && reg(bench, seqreg::SNAP_Z_EXP) != (1u << 16 | (kEnds - 1)))
    bench.fail("SNAP_Z_EXP does not hold experiment 4, the fifth end");

  // the bit clears and irq falls; the counter keeps its count
  bench.write(seqreg::ERRORS, kOverrun);
  bench.run_apb();
  bench.run_cycles(10);
  if (irq_now) bench.fail("irq high after OVERRUN was cleared");
  expect_errors(bench, 0, seqreg::ERR_ALL);
  expect_count(bench, seqreg::CNT_OVERRUN, "CNT_OVERRUN", [](uint32_t v) { return v == 2; }, "2 after the ERRORS write");

  // A reset empties the queues, and an experiment then runs normally.
  bench.override_inputs = nullptr;
  bench.monitors.clear();
  prepare(bench);
  plan(bench, 0, 0, 3, 0.005, 0.005);
  Program program;
  program.experiment(0, 0, 3, 100, kPeriod);
  program.add(halt());
  execute(bench, program, 1, 60000);
  expect_count(bench, seqreg::CNT_OVERRUN, "CNT_OVERRUN", is_zero, "0 after the reset");
  return conclude(bench);
}

// Round deadlines with ROUND_TIMEOUT 0 and 1, which act as 2: every round
// closes before its results arrive and is formed with fill values
bool test_timeout_floor(const Options& options, uint64_t seed) {
  SeqBench bench(options, "timeout_floor", seed);
  prepare(bench);
  Program program;
  program.experiment(1, 0, 3, 100, kPeriod);
  program.add(halt());
  bench.load_program(program);
  for (uint32_t timeout : {0u, 1u}) {
    if (bench.stopped()) break;
    int index = plan(bench, 1, 0, 3);
    bench.fabric.experiments()[index].disturbed = true;
    bench.write(seqreg::ROUND_TIMEOUT, timeout);
    bench.run_program(0);
    bench.run_apb();
    bench.finish_program(static_cast<int>(timeout) + 1, 30000);
  }
  expect_count(bench, seqreg::CNT_INCOMPLETE, "CNT_INCOMPLETE", [](uint32_t v) { return v == 8; }, "8, every round");
  return conclude(bench);
}

// Segments with fewer data words than ten, not flagged, and with more,
// flagged out of order
bool test_frame_words(const Options& options, uint64_t seed) {
  SeqBench bench(options, "frame_words", seed);
  prepare(bench);
  bench.decoder_z.resize_segment(0, 0, std::min(6, kFrameWords - 1));
  bench.decoder_x.resize_segment(0, 1, 0);
  bench.decoder_x.resize_segment(1, 0, kFrameWords + 2);
  Program program;
  for (int e = 0; e < 2; ++e) {
    plan(bench, e, 0, 2 * kD, 0.01, 0.01);
    program.experiment(e, 0, 2 * kD, 100, kPeriod);
  }
  program.add(halt());
  execute(bench, program, 2, 200000);
  if (!bench.stopped() && bench.results().size() == 2) {
    uint64_t first = bench.results()[0].word, second = bench.results()[1].word;
    if (!seqreg::result_valid(first)) bench.fail("short segments marked the result invalid");
    if (seqreg::result_valid(second) || !((second >> 24) & 1))
      bench.fail("a segment with two data words too many is not an X-check order error");
  }
  return conclude(bench);
}

// A BRANCH on a QID past the last qubit waits until the abort
bool test_branch_unknown(const Options& options, uint64_t seed) {
  SeqBench bench(options, "branch_unknown", seed);
  prepare(bench);
  int index = plan(bench, 0, 0, 1);
  Program program;
  program.add(start(100, 0, 0));
  program.add(meas(0, false));
  program.add_to(branch_bit(0, 700, 0, 0), "taken");
  program.add(play(0, 0x3e0, 0, 0));
  program.label("taken");
  program.add(play(0, 0x3e1, 0, 0));
  program.add(meas(kPeriod, true));
  program.add(end());
  program.add(halt());
  bench.load_program(program);
  bench.run_program(0);
  bench.run_apb();
  bench.run_cycles(4000);
  bench.expect(seqreg::STATUS, seqreg::STATUS_RUNNING, seqreg::STATUS_RUNNING, "STATUS while the branch waits");
  bench.abort();
  bench.run_apb();
  bench.fabric.experiments()[index].disturbed = true;
  bench.fabric.abandon_experiment();
  bench.finish_program(1, 20000);
  for (const CommandRecord& command : bench.commands())
    if ((command.word >> 62) == 0) bench.fail("a play of a path went out while the branch waited");
  return conclude(bench);
}

// One faulting program per case; each run halts with its cause
bool test_prog_errors(const Options& options, uint64_t seed) {
  SeqBench bench(options, "prog_errors", seed);
  prepare(bench);
  struct Case {
    const char* name;
    uint32_t cause;
    std::vector<uint64_t> words;
    bool opens;  // the fault leaves an experiment open
  };
  std::vector<Case> cases = {
      {"opcode 13", seqreg::PERR_ILLEGAL, {nop(), illegal(13)}, false},
      {"opcode 14", seqreg::PERR_ILLEGAL, {start(100, 0, 0), meas(0, false), illegal(14)}, true},
      {"opcode 15", seqreg::PERR_ILLEGAL, {illegal(15)}, false},
      {"condition 3", seqreg::PERR_ILLEGAL, {start(100, 1, 0), branch_illegal(0)}, true},
      {"START inside", seqreg::PERR_ILLEGAL, {start(100, 0, 1), meas(0, false), start(0, 0, 0)}, true},
      {"MEAS outside", seqreg::PERR_ILLEGAL, {play(0, 1, 1, 1), meas(0, false)}, false},
      {"END outside", seqreg::PERR_ILLEGAL, {end()}, false},
      {"MEAS after final", seqreg::PERR_ILLEGAL, {start(100, 0, 0), meas(0, true), meas(0, false)}, true},
      {"HALT inside", seqreg::PERR_ILLEGAL, {start(100, 0, 0), meas(0, false), halt()}, true},
      {"LOOP three deep", seqreg::PERR_LOOP, {loop(2), loop(2), loop(2)}, false},
      {"ENDLOOP none open", seqreg::PERR_LOOP, {start(100, 0, 0), endloop()}, true},
      {"END without final", seqreg::PERR_NO_FINAL, {start(100, 1, 1), meas(0, false), wait(kPeriod), end()}, true},
  };
  int results = 0;
  for (const Case& c : cases) {
    if (bench.stopped()) break;
    Program program(0x200);
    for (uint64_t word : c.words) program.add(word);
    program.add(halt());
    bool started = false;
    int syndrome = 0;
    for (uint64_t word : c.words) {
      started |= (word >> 60) == OP_START;
      syndrome += (word >> 60) == OP_MEAS && !(word & 1);
    }
    if (started) {
      plan(bench, 0, 0, syndrome);
      ++results;
    }
    bench.load_program(program);
    bench.run_program(program.base());
    bench.run_apb();
    bench.finish_program(results, 20000);
    if (started) bench.fabric.abandon_experiment();
    uint32_t error = reg(bench, seqreg::PROG_ERROR);
    if (!bench.stopped() && ((error >> 12) & 3) != c.cause)
      bench.fail(std::string(c.name) + ": PROG_ERROR cause " + std::to_string((error >> 12) & 3) + ", expected " +
                 std::to_string(c.cause));
    uint32_t status = reg(bench, seqreg::STATUS);
    if (!bench.stopped() && !(status & seqreg::STATUS_HALTED))
      bench.fail(std::string(c.name) + ": STATUS does not show the error halt");
    expect_errors(bench, 1u << seqreg::ERR_PROGRAM, 0);
    bench.write(seqreg::ERRORS, seqreg::ERR_ALL);
    bench.run_apb();
  }
  return conclude(bench);
}

// Every refused access of the register map
bool test_pslverr(const Options& options, uint64_t seed) {
  SeqBench bench(options, "pslverr", seed);
  prepare(bench);
  // The fifth MEAS waits for a slot, which keeps the core running for more
  // than 2000 cycles after the run starts
  plan(bench, 0, 0, 8);
  Program program;
  program.experiment(0, 0, 8, 2000, kPeriod);
  program.add(halt());
  bench.load_program(program);

  // Idle: the RAM windows answer
  bench.write(seqreg::PROG_ADDR, 0x300);
  bench.write(seqreg::PROG_WDATA_LO, 0x0badcafe);
  bench.write(seqreg::PROG_WDATA_HI, 0xc0000000);  // an illegal word, never run
  bench.write(seqreg::PROG_ADDR, 0);
  bench.read(seqreg::PROG_RDATA_LO, nullptr, 0);
  bench.read(seqreg::PROG_RDATA_HI, nullptr, 0);
  bench.write(seqreg::MAP_ADDR, 3);
  bench.read(seqreg::MAP_RDATA0, nullptr, 0);
  bench.read(seqreg::MAP_RDATA2, nullptr, 0);
  // MAP_ADDR at the feedline count and past it
  bench.write(seqreg::MAP_ADDR, kFeedlines);
  bench.write(seqreg::MAP_WDATA0, 0x12345678);
  bench.write(seqreg::MAP_WDATA2, 0xabcdef, 1);
  bench.write(seqreg::MAP_ADDR, 127);
  bench.write(seqreg::MAP_WDATA2, 0xabcdef, 1);
  bench.read(seqreg::MAP_ADDR, nullptr, 0);
  // Unmapped addresses, reads and writes
  const uint32_t unmapped[] = {0x038, 0x03C, 0x078, 0x07C, 0x094, 0x098, 0x09C, 0x0BC, 0x0FC,
                               0x12C, 0x13C, 0x16C, 0x200, 0x7FC, 0xFFC};
  for (uint32_t addr : unmapped) {
    bench.read(addr, nullptr, 1);
    bench.write(addr, 0xffffffffu, 1);
  }
  // Unaligned addresses, among them a run written to CTRL plus one
  const uint32_t unaligned[] = {0x001, 0x00A, 0x00F, 0x042, 0x0B3, 0x16A, 0xFFF};
  for (uint32_t addr : unaligned) bench.read(addr, nullptr, 1);
  bench.write(0x009, seqreg::CTRL_RUN, 1);
  bench.write(0x01E, 7, 1);
  bench.write(0x0A2, 3, 1);
  bench.write(0x08B, 0x12345678, 1);
  bench.write(seqreg::MAP_ADDR, 0);
  bench.run_apb();

  // Running with an open experiment
  bench.run_program(0);
  bench.run_apb();
  bench.run_cycles(1500);
  bench.expect(seqreg::STATUS, seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN,
               seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN, "STATUS while running");
  bench.write(seqreg::PROG_ADDR, 0x300);
  bench.write(seqreg::PROG_WDATA_LO, 0x1);
  bench.write(seqreg::PROG_WDATA_HI, 0x2, 1);  // refused: 0x300 keeps its word
  bench.read(seqreg::PROG_RDATA_LO, nullptr, 1);
  bench.read(seqreg::PROG_RDATA_HI, nullptr, 1);
  bench.read(seqreg::PROG_ADDR, nullptr, 0);
  bench.write(seqreg::MAP_ADDR, 5);
  bench.write(seqreg::MAP_WDATA2, 0x1, 1);
  bench.read(seqreg::MAP_RDATA0, nullptr, 1);
  bench.read(seqreg::MAP_RDATA1, nullptr, 1);
  bench.read(seqreg::MAP_RDATA2, nullptr, 1);
  bench.read(seqreg::MAP_ADDR, nullptr, 0);
  bench.write(seqreg::ID, 0, 0);  // read-only: ignored without error
  bench.run_apb();
  bench.finish_program(1, 30000);

  // Stopped again: the map window reads the entry unchanged
  bench.write(seqreg::MAP_ADDR, 5);
  bench.read(seqreg::MAP_RDATA0, nullptr, 0);
  bench.write(seqreg::PROG_ADDR, 0x300);
  bench.read(seqreg::PROG_RDATA_LO, nullptr, 0);
  bench.run_apb();

  // Core halted while its experiment waits for the final readout: the
  // program window answers and the map window refuses
  bench.fabric.set_latency(800, 800);
  plan(bench, 0, 0, 1);
  Program late(0x380);
  late.experiment(0, 0, 1, 10, 100);
  late.add(halt());
  bench.load_program(late);
  bench.run_program(late.base());
  bench.run_apb();
  bench.run_cycles(300);
  bench.expect(seqreg::STATUS, seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN, seqreg::STATUS_OPEN,
               "STATUS halted with the experiment open");
  bench.write(seqreg::PROG_ADDR, 0x3f0);
  bench.write(seqreg::PROG_WDATA_LO, 0x11111111);
  bench.write(seqreg::PROG_WDATA_HI, 0x22222222, 0);
  bench.write(seqreg::PROG_ADDR, 0x3f0);
  bench.read(seqreg::PROG_RDATA_LO, nullptr, 0);
  bench.read(seqreg::PROG_RDATA_HI, nullptr, 0);
  bench.write(seqreg::MAP_ADDR, 6);
  bench.write(seqreg::MAP_WDATA2, 0x1, 1);
  bench.read(seqreg::MAP_RDATA0, nullptr, 1);
  bench.read(seqreg::MAP_RDATA2, nullptr, 1);
  bench.run_apb();
  bench.finish_program(2, 30000);
  return conclude(bench);
}

// STATUS occupancy fields in known states: commands waiting for their
// stamps, a command held on the port, and rounds held by stalled decoders
bool test_status_fields(const Options& options, uint64_t seed) {
  SeqBench bench(options, "status_fields", seed);
  prepare(bench);
  Program program;
  program.add(retime(3000));
  for (int i = 0; i < 10; ++i) program.add(play(10 * i, 0x40 + i, 0, 0));
  program.add(halt());
  bench.load_program(program);
  bench.run_program(0);
  bench.run_apb();
  uint64_t run = bench.last_access_cycle();
  bench.run_cycles(100);
  bench.read(seqreg::STATUS, nullptr);  // ten commands waiting, none presented
  bench.run_apb();
  bench.cmd_ready.hold_low(run + 2900, run + 3300);
  bench.run_until([&] { return bench.now() >= run + 3100; }, 10000, "command hold");
  bench.read(seqreg::STATUS, nullptr);  // head presented and held
  bench.run_apb();
  bench.run_cycles(600);
  bench.read(seqreg::STATUS, nullptr);  // queue empty
  bench.run_apb();

  // Rounds held in both FIFOs
  plan(bench, 0, 0, 6);
  Program second(0x40);
  second.experiment(0, 0, 6, 50, kPeriod);
  second.add(halt());
  bench.decoder_x.ready.hold_low(bench.now(), bench.now() + 4000);
  bench.decoder_z.ready.hold_low(bench.now(), bench.now() + 3000);
  bench.load_program(second);
  bench.run_program(second.base());
  bench.run_apb();
  bench.run_cycles(2800);
  bench.read(seqreg::STATUS, nullptr);
  bench.read(seqreg::PEAK_FIFO, nullptr);
  bench.run_apb();
  bench.finish_program(1, 40000);
  return conclude(bench);
}

// STATUS and the map window read in every cycle of short experiments, one
// pass on even and one on odd cycles, across START, the close and the halt,
// and STATUS across an abort and its closing entry
bool test_status_edges(const Options& options, uint64_t seed) {
  SeqBench bench(options, "status_edges", seed);
  prepare(bench);
  bench.fabric.set_latency(200, 200);
  Program program;
  program.experiment(0, 0, 1, 30, 100);
  program.add(halt());
  uint32_t long_run = program.here();
  program.experiment(1, 0, 8, 30, 100);
  program.add(halt());
  bench.load_program(program);
  int results = 0;
  const uint32_t watched[] = {seqreg::STATUS, seqreg::MAP_RDATA0};
  for (int pass = 0; pass < 4 && !bench.stopped(); ++pass) {
    plan(bench, 0, 0, 1);
    bench.run_program(0);
    bench.run_apb();
    bench.run_cycles(pass & 1);
    for (int k = 0; k < 600; ++k) bench.read(watched[pass >> 1], nullptr, -1);
    bench.run_apb(4000);
    bench.finish_program(++results, 20000);
  }
  for (int pass = 0; pass < 2 && !bench.stopped(); ++pass) {
    plan(bench, 1, 0, 8);
    bench.run_program(long_run);
    bench.run_apb();
    bench.run_cycles(400 + pass);
    bench.abort();
    for (int k = 0; k < 600; ++k) bench.read(seqreg::STATUS, nullptr);
    bench.run_apb(4000);
    bench.fabric.abandon_experiment();
    bench.finish_program(++results, 20000);
  }
  return conclude(bench);
}

// ============================================================================
// Abort in mid-experiment
// ============================================================================
bool test_abort(const Options& options, uint64_t seed) {
  SeqBench bench(options, "abort", seed);
  prepare(bench);
  plan(bench, 0, 0, 30, 0.01, 0.01);
  plan(bench, 1, 1, 5, 0.01, 0.01);
  Program program;
  program.experiment(0, 0, 30, 100, kPeriod);
  program.add(halt());
  uint32_t second = program.here();
  program.experiment(1, 1, 5, 100, kPeriod);
  program.add(halt());
  bench.load_program(program);
  bench.run_program(0);
  bench.run_apb();
  bench.run_cycles(2000 + bench.rng().below(4000));
  bench.abort();
  bench.run_apb();
  bench.fabric.abandon_experiment();
  bench.wait_stopped(20000);
  bench.run_program(second);
  bench.run_apb();
  bench.finish_program(2, 40000);
  if (!bench.stopped() && bench.results().size() == 2 && !seqreg::result_aborted(bench.results()[0].word))
    bench.fail("first result not marked aborted");
  // An abort with nothing running
  bench.abort();
  bench.run_apb();
  bench.run_cycles(100);
  return conclude(bench);
}

// ============================================================================
// Noise in both bases and both ancilla modes
// ============================================================================
bool noise_case(const Options& options, uint64_t seed, const char* name, int basis, int mode) {
  SeqBench bench(options, name, seed);
  prepare(bench);
  const int rounds = 3 * kD;
  plan(bench, basis, mode, rounds, 0.01, 0.01);
  plan(bench, basis, mode, kD + 5, 0.01, 0.01);
  Program program;
  program.experiment(basis, mode, rounds, 200, kPeriod);
  program.experiment(basis, mode, kD + 5, 200, kPeriod);
  program.add(halt());
  execute(bench, program, 2, 200000);
  expect_count(bench, seqreg::CNT_INCOMPLETE, "CNT_INCOMPLETE", is_zero, "0");
  expect_count(bench, seqreg::CNT_LATE, "CNT_LATE", is_zero, "0");
  expect_count(bench, seqreg::CNT_SLIP, "CNT_SLIP", is_zero, "0");
  return conclude(bench);
}
bool test_noise_z_reset(const Options& o, uint64_t s) { return noise_case(o, s, "noise_z_reset", 0, 0); }
bool test_noise_z_noreset(const Options& o, uint64_t s) { return noise_case(o, s, "noise_z_noreset", 0, 1); }
bool test_noise_x_reset(const Options& o, uint64_t s) { return noise_case(o, s, "noise_x_reset", 1, 0); }
bool test_noise_x_noreset(const Options& o, uint64_t s) { return noise_case(o, s, "noise_x_noreset", 1, 1); }

// ============================================================================
// Streams and flow control
// ============================================================================
bool test_short_experiment(const Options& options, uint64_t seed) {
  SeqBench bench(options, "short_experiment", seed);
  prepare(bench);
  plan(bench, 0, 0, 5, 0.01, 0.01);
  plan(bench, 1, 1, 1, 0.01, 0.01);
  Program program;
  program.experiment(0, 0, 5, 100, kPeriod);
  program.experiment(1, 1, 1, 100, kPeriod);
  program.add(halt());
  execute(bench, program, 2, 40000);
  return conclude(bench);
}

bool test_back_to_back(const Options& options, uint64_t seed) {
  SeqBench bench(options, "back_to_back", seed);
  prepare(bench, FeedMap::shuffled(bench.rng()));
  Program program;
  for (int e = 0; e < 6; ++e) {
    int basis = bench.rng().below(2), mode = bench.rng().below(2);
    int rounds = 1 + bench.rng().below(kD + 4);
    plan(bench, basis, mode, rounds, 0.01, 0.01);
    program.add(start(20, basis, mode));
    if (rounds) {
      program.add(loop(rounds));
      program.add(meas(0, false));
      program.add(wait(kPeriod));
      program.add(endloop());
    }
    program.add(meas(0, true));
    program.add(end());
  }
  program.add(halt());
  execute(bench, program, 6, 300000);
  return conclude(bench);
}

bool test_cmd_stall(const Options& options, uint64_t seed) {
  SeqBench bench(options, "cmd_stall", seed);
  prepare(bench);
  bench.cmd_ready.set(ReadyGen::Bursty, 0.8, 60);
  Program program;
  for (int e = 0; e < 3; ++e) {
    plan(bench, e & 1, 0, 10, 0.01, 0.01);
    program.add(start(100, e & 1, 0));
    program.add(loop(10));
    program.add(play(0, 1, 2, 3));
    program.add(play(5, 4, 5, 6));
    program.add(meas(10, false));
    program.add(wait(kPeriod));
    program.add(endloop());
    program.add(meas(10, true));
    program.add(end());
  }
  program.add(halt());
  execute(bench, program, 3, 100000);
  return conclude(bench);
}

bool test_result_stall(const Options& options, uint64_t seed) {
  SeqBench bench(options, "result_stall", seed);
  prepare(bench);
  bench.result_ready.set(ReadyGen::Bursty, 0.3, 3000);
  Program program;
  for (int e = 0; e < 8; ++e) {
    plan(bench, e & 1, (e >> 1) & 1, 3, 0.01, 0.01);
    program.experiment(e & 1, (e >> 1) & 1, 3, 20, kPeriod);
  }
  program.add(halt());
  execute(bench, program, 8, 200000);
  return conclude(bench);
}

bool test_syn_stall(const Options& options, uint64_t seed) {
  SeqBench bench(options, "syn_stall", seed);
  prepare(bench, FeedMap::shuffled(bench.rng()));
  bench.decoder_x.ready.set(ReadyGen::Bursty, 0.95, 400);
  bench.decoder_z.ready.set(ReadyGen::Random, 0.5);
  plan(bench, 0, 0, 2 * kD, 0.01, 0.01);
  plan(bench, 1, 1, kD, 0.01, 0.01);
  Program program;
  program.experiment(0, 0, 2 * kD, 100, 200);
  program.experiment(1, 1, kD, 100, 200);
  program.add(halt());
  execute(bench, program, 2, 200000);
  return conclude(bench);
}

// A MEAS held for credit by a full round FIFO while the core runs ahead. The
// X-check decoder takes nothing until the trigger of round 61 has gone out,
// so the MEAS of round 63 waits for credit, and is released 200 cycles later,
// well before that round's stamp.
bool test_credit_fifo(const Options& options, uint64_t seed) {
  SeqBench bench(options, "credit_fifo", seed);
  prepare(bench);
  const int rounds = 72;
  bench.fabric.set_latency(250, 250);
  plan(bench, 0, 0, rounds, 0.005, 0.005);
  bench.decoder_x.ready.hold_low(0, UINT64_MAX / 2);
  int triggers = 0;
  bool sampled = false;
  uint32_t held_status = 0;
  bench.fabric.on_trigger = [&](int, int, uint64_t t) {
    if (++triggers != 62) return;
    bench.decoder_x.ready.clear_holds();
    bench.decoder_x.ready.hold_low(0, t + 200);
    bench.at(t + 100, [&] {
      bench.read(seqreg::STATUS, [&](uint32_t data, bool, uint64_t) {
        held_status = data;
        sampled = true;
      });
    });
  };
  Program program;
  program.experiment(0, 0, rounds, 1500, kPeriod);
  program.add(halt());
  execute(bench, program, 1, 100000);
  if (!bench.stopped()) {
    int queued = (held_status >> 8) & 0x7f, fifo_x = (held_status >> 16) & 0x7f;
    if (!sampled)
      bench.fail("STATUS not sampled during the decoder stall");
    else if (queued != 3 || fifo_x < 60)
      bench.fail("during the stall the queue holds " + std::to_string(queued) + " commands (3 expected, the MEAS " +
                 "held) and FIFO X " + std::to_string(fifo_x) + " rounds (60 or more expected)");
  }
  expect_count(bench, seqreg::CNT_SLIP, "CNT_SLIP", is_zero, "0");
  expect_count(bench, seqreg::CNT_LATE, "CNT_LATE", is_zero, "0");
  expect_count(bench, seqreg::CNT_INCOMPLETE, "CNT_INCOMPLETE", is_zero, "0");
  return conclude(bench);
}

// Active reset: after each syndrome readout a CPLAY on every ancilla of that
// round, issued where the ancilla read 1
bool test_cplay_reset(const Options& options, uint64_t seed) {
  SeqBench bench(options, "cplay_reset", seed);
  FeedMap map = FeedMap::standard();
  prepare(bench, map);
  const int rounds = 3, period = 600, first = 160;
  bench.fabric.set_latency(100, 100);
  plan(bench, 0, 0, rounds, 0.01, 0.01);
  std::map<int, std::map<int, bool>> value;  // tag, QID
  bench.fabric.on_beat = [&](uint32_t beat, uint64_t) {
    int feedline = (beat >> 16) & 0x7f, tag = beat >> 24;
    for (int i = 0; i < kFeedSlots; ++i)
      if ((beat >> (8 + i)) & 1) value[tag][FeedMap::qid_of(map.slot[feedline][i])] = (beat >> i) & 1;
  };
  Program program;
  program.add(start(100, 0, 0));
  for (int r = 0; r < rounds; ++r) {
    program.add(meas(0, false));
    for (int i = 0; i < 2 * kStabs; ++i)
      program.add(cplay(first + i, (kQidX + i) & 0x3ff, 0x40 + r, 0, kQidX + i, 0, 1));
    program.add(wait(period));
  }
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 100000);
  if (!bench.stopped()) {
    int issued = 0, ones = 0, wrong = 0;
    for (const CommandRecord& command : bench.commands()) {
      int wave = (command.word >> 44) & 0xff, target = (command.word >> 52) & 0x3ff;
      if ((command.word >> 62) != 0 || wave < 0x40 || wave >= 0x40 + rounds) continue;
      ++issued;
      wrong += !value[wave - 0x40][target];
    }
    for (int r = 0; r < rounds; ++r)
      for (int i = 0; i < 2 * kStabs; ++i) ones += value[r][kQidX + i];
    if (issued != ones || wrong != 0)
      bench.fail("active reset issued " + std::to_string(issued) + " plays, " + std::to_string(wrong) +
                 " on an ancilla that read 0; " + std::to_string(ones) + " ancillas read 1");
    else if (options.verbose)
      bench.note(std::to_string(issued) + " of " + std::to_string(rounds * 2 * kStabs) + " resets issued");
  }
  expect_count(bench, seqreg::CNT_FEEDBACK, "CNT_FEEDBACK", is_zero, "0");
  expect_count(bench, seqreg::CNT_LATE, "CNT_LATE", is_zero, "0");
  expect_count(bench, seqreg::CNT_SLIP, "CNT_SLIP", is_zero, "0");
  return conclude(bench);
}

bool test_tag_lap(const Options& options, uint64_t seed) {
  SeqBench bench(options, "tag_lap", seed);
  prepare(bench, FeedMap::shuffled(bench.rng()));
  bench.fabric.set_latency(200, 500);
  Program program;
  for (int e = 0; e < 3; ++e) {
    plan(bench, e & 1, e == 1, 95, 0.005, 0.005);
    program.experiment(e & 1, e == 1, 95, 50, 250);
  }
  program.add(halt());
  execute(bench, program, 3, 400000);
  return conclude(bench);
}

bool test_reset_mid_experiment(const Options& options, uint64_t seed) {
  SeqBench bench(options, "reset_mid_experiment", seed);
  prepare(bench);
  plan(bench, 0, 1, 20, 0.01, 0.01);
  Program program;
  program.experiment(0, 1, 20, 100, kPeriod);
  program.add(halt());
  bench.load_program(program);
  bench.run_program(0);
  bench.run_apb();
  bench.run_cycles(3000 + bench.rng().below(3000));
  bench.reset(4);
  // The RAMs keep their contents through reset
  return run_after_reset(bench, 1, 0, 6, 100);
}

// One-cycle reset after a finished program
bool test_short_reset(const Options& options, uint64_t seed) {
  SeqBench bench(options, "short_reset", seed);
  prepare(bench);
  plan(bench, 0, 1, 6, 0.01, 0.01);
  Program program;
  program.experiment(0, 1, 6, 100, kPeriod);
  program.add(halt());
  bench.load_program(program);
  bench.run_program(0);
  bench.run_apb();
  bench.finish_program(1, 40000);
  bench.run_cycles(1000);
  bench.reset(1);
  return run_after_reset(bench, 1, 0, 6, 100);
}

// One-cycle reset while round slots wait on slow readouts. The deadline is
// set well past the fabric's latency, so a slot is freed only by its results.
bool test_reset_slots_held(const Options& options, uint64_t seed) {
  SeqBench bench(options, "reset_slots_held", seed);
  const uint32_t slow_timeout = 4000;
  const int wanted_held = 3;
  prepare(bench, FeedMap::standard(), slow_timeout);
  bench.fabric.set_latency(1950, 2050);
  plan(bench, 0, 0, 6, 0.01, 0.01);

  // Triggers accepted and not yet answered, by tag
  std::map<int, uint64_t> waiting;
  bench.fabric.on_trigger = [&](int tag, int, uint64_t cycle) { waiting[tag] = cycle; };
  bench.fabric.on_readout_done = [&](int tag, int, uint64_t) { waiting.erase(tag); };
  auto held = [&] {
    int count = 0;
    for (const auto& entry : waiting) count += bench.now() < entry.second + slow_timeout;
    return count;
  };

  Program program;
  program.add(start(20, 0, 0));
  program.add(loop(6));
  program.add(meas(0, false));
  program.add(wait(100));
  program.add(endloop());
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  bench.load_program(program);
  bench.run_program(0);
  bench.run_apb();
  bench.run_until([&] { return held() >= 4; }, 2000, "four triggers waiting on the fabric");
  bench.run_cycles(300);

  if (!bench.stopped()) {
    int at_reset = held();
    if (at_reset < wanted_held)
      bench.fail(std::to_string(at_reset) + " round slots held at the reset, expected " +
                 std::to_string(wanted_held) + " or more");
    else if (options.verbose)
      bench.note(std::to_string(at_reset) + " round slots held at the reset");
  }
  bench.reset(1);

  bench.fabric.set_latency(200, 800);
  return run_after_reset(bench, 0, 0, 6, 20);
}

// Abort while a command waits on m_cmd_tready, released 0 to 5 cycles after
// the abort's access cycle, so the acceptance meets the flush
bool test_abort_held_command(const Options& options, uint64_t seed) {
  bool ok = true;
  for (int delay = 0; delay < 6; ++delay) {
    SeqBench bench(options, "abort_held_command", seed + delay);
    prepare(bench);
    plan(bench, 0, 0, 30, 0.01, 0.01);
    Program program;
    program.experiment(0, 0, 30, 100, kPeriod);
    program.add(halt());
    bench.load_program(program);
    bench.run_program(0);
    bench.run_apb();
    bench.run_cycles(2000);
    int64_t abort_cycle = -1;
    bool hold = true;
    bench.override_inputs = [&](SeqInputs& in) {
      if (hold && (abort_cycle < 0 || static_cast<int64_t>(bench.now()) < abort_cycle + delay)) {
        in.m_cmd_tready = false;
      } else if (hold) {
        in.m_cmd_tready = true;
        hold = false;
      }
    };
    bool presented = false;
    bench.monitors.push_back([&](const SeqInputs& in, const SeqOutputs& out, uint64_t t) {
      if (abort_cycle < 0 && in.psel && in.penable && in.pwrite && in.paddr == seqreg::CTRL &&
          (in.pwdata & seqreg::CTRL_ABORT) && out.pready)
        abort_cycle = static_cast<int64_t>(t);
      if (out.m_cmd_tvalid && !in.m_cmd_tready) presented = true;
    });
    for (int cycle = 0; cycle < 20000 && !presented; ++cycle) bench.run_cycles(1);
    if (!presented) bench.fail("no command held on m_cmd");
    bench.run_cycles(2);
    bench.abort();
    bench.run_apb();
    bench.fabric.abandon_experiment();
    bench.wait_stopped(20000);
    bench.run_cycles(500);
    ok &= conclude(bench);
  }
  return ok;
}

// A transfer offered on every input port in the first cycle after reset
bool test_first_cycle(const Options& options, uint64_t seed) {
  SeqBench bench(options, "first_cycle", seed);
  prepare(bench);
  plan(bench, 0, 0, 2);
  Program program;
  program.experiment(0, 0, 2, 100, kPeriod);
  program.add(halt());
  bench.load_program(program);
  bench.read(seqreg::TIME_LO, [&bench](uint32_t data, bool, uint64_t cycle) {
    uint32_t first = static_cast<uint32_t>(kTimeReset);
    if (cycle != 0 || data != first)
      bench.fail("first access after reset at cycle " + std::to_string(cycle) + " read TIME_LO " +
                 std::to_string(data) + ", expected " + std::to_string(first) + " at cycle 0");
  });
  bench.reset(5, true);
  bench.override_inputs = [&bench](SeqInputs& in) {
    if (bench.now() != 0) return;
    in.s_meas_tvalid = true;
    in.s_meas_tdata = 0x00120000u | 0xff00u | 0x5a;
    in.s_frame_x_tvalid = in.s_frame_z_tvalid = true;
    in.s_frame_x_tdata = 0x00060000u;
    in.s_frame_z_tdata = 0x1;
    in.s_frame_x_tlast = false;
    in.s_frame_z_tlast = false;
    in.m_cmd_tready = in.m_syn_x_tready = in.m_syn_z_tready = in.m_result_tready = true;
  };
  bench.monitors.push_back([&bench](const SeqInputs&, const SeqOutputs& out, uint64_t t) {
    if (t == 0 && !(out.s_meas_tready && out.s_frame_x_tready && out.s_frame_z_tready))
      bench.fail("s_meas_tready or s_frame_*_tready low in the first cycle after reset");
  });
  bench.run_apb();
  bench.run_program(0);
  bench.run_apb();
  bench.finish_program(1, 30000);
  return conclude(bench);
}

// ============================================================================
// Review findings
// ============================================================================
// SR-01: a slipped MEAS and a stalled command port, each longer than the
// timeout less the readout latency, with results at the fabric's maximum
bool test_sr01(const Options& options, uint64_t seed) {
  SeqBench bench(options, "sr01", seed);
  prepare(bench);
  bench.fabric.set_latency(800, 800);
  const int rounds = 12;
  plan(bench, 0, 0, rounds, 0.01, 0.01);
  // Command port low for 300 cycles across the second trigger on the period
  int triggers = 0;
  bench.fabric.on_trigger = [&](int, int, uint64_t t) {
    if (++triggers == 7) bench.cmd_ready.hold_low(t + 300, t + 700);
  };
  Program program;
  program.add(start(100, 0, 0));
  program.add(loop(6));
  program.add(meas(0, false));  // six at one stamp: the fifth waits a whole latency for a slot
  program.add(endloop());
  program.add(wait(3000));
  program.add(loop(rounds - 6));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(endloop());
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 60000);
  expect_count(bench, seqreg::CNT_SLIP, "CNT_SLIP", [](uint32_t v) { return v > kTimeout - 800; }, "above 200");
  expect_count(bench, seqreg::CNT_INCOMPLETE, "CNT_INCOMPLETE", is_zero, "0");
  return conclude(bench);
}

// SR-02: CPLAY and BRANCH on results that arrive after the release cycle,
// right after reset and after a tag lap, 16-round experiments back to back
bool test_sr02(const Options& options, uint64_t seed) {
  SeqBench bench(options, "sr02", seed);
  prepare(bench);
  const int experiments = 17;  // 17 triggers each, so the tags lap
  Program program;
  for (int e = 0; e < experiments; ++e) {
    plan(bench, e & 1, 0, 16);
    program.add(start(30, e & 1, 0));
    program.add(loop(16));
    program.add(meas(0, false));
    program.add(cplay(2, 0x30, 1, 1, kQidZ + 7 % kStabs, 0, 0));
    program.add(cplay(4, 0x31, 1, 1, kQidX + 7 % kStabs, 0, 1));
    program.add(wait(kPeriod));
    program.add(endloop());
    program.add(meas(0, true));
    program.add(cplay(2, 0x32, 1, 1, 5, 0, 0));
    program.add_to(branch_bit(0, kQidZ + 7 % kStabs, 1, 0), "next" + std::to_string(e));
    program.add(play(0, 0x34, 0, 0));
    program.label("next" + std::to_string(e));
    program.add(play(0, 0x33, 0, 0));
    program.add(end());
  }
  program.add(halt());
  // Program and map are loaded before a second reset, which they survive,
  // so the run starts in the first cycles after reset
  bench.load_program(program);
  bench.reset(4);
  bench.run_program(0);
  bench.run_apb();
  bench.finish_program(experiments, 2000000);
  expect_count(bench, seqreg::CNT_FEEDBACK, "CNT_FEEDBACK", [](uint32_t v) { return v == 17 * 33; }, "561, every CPLAY");
  expect_count(bench, seqreg::CNT_COND_FALSE, "CNT_COND_FALSE", is_zero, "0");
  return conclude(bench);
}

// SR-03: short experiments back to back, one decoder's frames held back by
// several experiments and the result port held low across more than four
bool test_sr03(const Options& options, uint64_t seed) {
  SeqBench bench(options, "sr03", seed);
  prepare(bench);
  bench.decoder_x.delay_experiments = 3;
  const int experiments = 10;
  Program program;
  for (int e = 0; e < experiments; ++e) {
    plan(bench, e & 1, 0, 2, 0.01, 0.01);
    program.experiment(e & 1, 0, 2, 20, kPeriod);
  }
  program.add(halt());
  bench.result_ready.hold_low(0, 14000);
  execute(bench, program, experiments, 400000);
  for (size_t k = 0; k < bench.results().size(); ++k)
    if (seqreg::result_experiment(bench.results()[k].word) != k) {
      bench.fail("result " + std::to_string(k) + " carries experiment " +
                 std::to_string(seqreg::result_experiment(bench.results()[k].word)));
      break;
    }
  return conclude(bench);
}

// SR-04: back-to-back experiments with a short lead while the core is far ahead
bool test_sr04(const Options& options, uint64_t seed) {
  SeqBench bench(options, "sr04", seed);
  prepare(bench);
  Program program;
  program.add(retime(20000));
  for (int e = 0; e < 5; ++e) {
    plan(bench, e & 1, e >> 2, 4, 0.01, 0.01);
    program.experiment(e & 1, e >> 2, 4, 5, kPeriod);
  }
  program.add(halt());
  execute(bench, program, 5, 200000);
  expect_count(bench, seqreg::CNT_LATE, "CNT_LATE", is_zero, "0");
  expect_count(bench, seqreg::CNT_SLIP, "CNT_SLIP", is_zero, "0");
  return conclude(bench);
}

// SR-05: both bases, random round-0 outcomes of the opposite type; that
// decoder sees no defect in round 0
bool test_sr05(const Options& options, uint64_t seed) {
  SeqBench bench(options, "sr05", seed);
  prepare(bench);
  Program program;
  for (int e = 0; e < 4; ++e) {
    plan(bench, e & 1, e >> 1, kD, 0.01, 0.01);
    program.experiment(e & 1, e >> 1, kD, 100, kPeriod);
  }
  program.add(halt());
  execute(bench, program, 4, 200000);
  for (int e = 0; e < 4 && !bench.stopped(); ++e) {
    const DecoderStandIn& other = (e & 1) == 0 ? bench.decoder_x : bench.decoder_z;
    if (e >= static_cast<int>(other.experiments().size()) || other.experiments()[e].empty()) {
      bench.fail("experiment " + std::to_string(e) + " missing at the opposite decoder");
      continue;
    }
    if (other.experiments()[e][0].word != Round{})
      bench.fail("experiment " + std::to_string(e) + ": round 0 of the opposite type has defects");
  }
  return conclude(bench);
}

// ============================================================================
// Latency targets
// ============================================================================
// Conditional command: the qubit's beat goes first in its readout, and CPLAYs
// are stamped at swept distances from it; the earliest one issued is the
// measured figure
bool test_lat_cond(const Options& options, uint64_t seed) {
  SeqBench bench(options, "lat_cond", seed);
  prepare(bench);
  const int latency = 300, trials = 24, qid = kQidZ + 20 % kStabs;
  bench.fabric.set_latency(latency, latency);
  bench.fabric.first_feedline = feedline_of(qid);
  plan(bench, 0, 0, trials);
  std::vector<uint64_t> beat_cycle;
  int feedline = feedline_of(qid);
  bench.fabric.on_beat = [&](uint32_t beat, uint64_t cycle) {
    if (static_cast<int>((beat >> 16) & 0x7f) == feedline) beat_cycle.push_back(cycle);
  };
  Program program;
  program.add(start(100, 0, 0));
  for (int k = 0; k < trials; ++k) {
    program.add(meas(0, false));
    program.add(cplay(latency + k, 0x200 + k, 0, 0, qid, 0, 0));
    program.add(wait(1200));
  }
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 200000);
  if (bench.stopped()) return conclude(bench);

  // Each CPLAY's stamp is its trigger's stamp plus its offset
  std::vector<int64_t> trigger_stamp;
  std::vector<int64_t> released(trials, -1);
  for (const CommandRecord& command : bench.commands()) {
    int kind = static_cast<int>(command.word >> 62);
    int target = static_cast<int>((command.word >> 52) & 0x3ff);
    if (kind == 1) trigger_stamp.push_back(stamp_cycle(command.word));
    if (kind == 0 && target >= 0x200 && target < 0x200 + trials) released[target - 0x200] = command.presented;
  }
  int64_t earliest = INT64_MAX, latest_dropped = INT64_MIN;
  int compared = 0;
  for (int k = 0; k < trials && k < static_cast<int>(trigger_stamp.size()) && k < static_cast<int>(beat_cycle.size()); ++k) {
    int64_t release = released[k] >= 0 ? released[k] : trigger_stamp[k] + latency + k;
    int64_t distance = release - static_cast<int64_t>(beat_cycle[k]);
    if (released[k] >= 0) earliest = std::min(earliest, distance);
    else latest_dropped = std::max(latest_dropped, distance);
    ++compared;
  }
  if (compared != trials) bench.fail("only " + std::to_string(compared) + " trials measured");
  bench.note("conditional command: earliest release issued t" + plus(earliest) + ", latest dropped t" +
             plus(latest_dropped) + " (target t+8)");
  if (earliest == INT64_MAX || earliest > 8 || latest_dropped >= 8)
    bench.fail("conditional command target t+8 missed");
  return conclude(bench);
}

// Branch on a result: first command of the taken path
bool test_lat_branch(const Options& options, uint64_t seed) {
  SeqBench bench(options, "lat_branch", seed);
  prepare(bench);
  const int trials = 8, qid = kQidZ + 60 % kStabs;
  bench.fabric.set_latency(300, 300);  // readouts in trigger order
  plan(bench, 0, 0, trials);
  std::vector<uint64_t> beat_cycle;
  int feedline = feedline_of(qid);
  bench.fabric.on_beat = [&](uint32_t beat, uint64_t cycle) {
    if (static_cast<int>((beat >> 16) & 0x7f) == feedline) beat_cycle.push_back(cycle);
  };
  Program program;
  program.add(start(100, 0, 0));
  for (int k = 0; k < trials; ++k) {
    program.add(meas(0, false));
    program.add_to(branch_bit(0, qid, 0, 0), "taken" + std::to_string(k));
    program.add(play(0, 0x3ff, 0, 0));
    program.label("taken" + std::to_string(k));
    program.add(play(0, 0x300 + k, 0, 0));
    program.add(wait(100));
  }
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 100000);
  if (bench.stopped()) return conclude(bench);
  int64_t worst = INT64_MIN;
  for (const CommandRecord& command : bench.commands()) {
    int target = static_cast<int>((command.word >> 52) & 0x3ff);
    int k = target - 0x300;
    if ((command.word >> 62) == 0 && k >= 0 && k < trials && k < static_cast<int>(beat_cycle.size()))
      worst = std::max(worst, static_cast<int64_t>(command.presented) - static_cast<int64_t>(beat_cycle[k]));
  }
  bench.note("branch on a result: taken path released by t" + plus(worst) + " (target t+16)");
  if (worst == INT64_MIN || worst > 16) bench.fail("branch target t+16 missed");
  return conclude(bench);
}

// Round formation: last beat of a readout to both syndrome valids
bool test_lat_round(const Options& options, uint64_t seed) {
  SeqBench bench(options, "lat_round", seed);
  prepare(bench);
  plan(bench, 0, 0, 10, 0.01, 0.01);
  plan(bench, 1, 1, 10, 0.01, 0.01);
  bench.fabric.set_latency(400, 400);  // readouts finish in tag order
  std::vector<uint64_t> done;
  std::vector<uint64_t> first_x, first_z;
  bench.fabric.on_readout_done = [&](int, int, uint64_t cycle) { done.push_back(cycle); };
  bool held_x = false, held_z = false;
  bench.monitors.push_back([&](const SeqInputs& in, const SeqOutputs& out, uint64_t t) {
    if (out.m_syn_x_tvalid && !held_x) first_x.push_back(t);
    if (out.m_syn_z_tvalid && !held_z) first_z.push_back(t);
    held_x = out.m_syn_x_tvalid && !in.m_syn_x_tready;
    held_z = out.m_syn_z_tvalid && !in.m_syn_z_tready;
  });
  Program program;
  program.experiment(0, 0, 10, 100, kPeriod);
  program.experiment(1, 1, 10, 100, kPeriod);
  program.add(halt());
  execute(bench, program, 2, 100000);
  if (bench.stopped()) return conclude(bench);
  int64_t worst = INT64_MIN;
  size_t n = std::min(done.size(), std::min(first_x.size(), first_z.size()));
  for (size_t k = 0; k < n; ++k)
    worst = std::max(worst, static_cast<int64_t>(std::max(first_x[k], first_z[k])) - static_cast<int64_t>(done[k]));
  bench.note("round formation: both m_syn valids by t" + plus(worst) + " over " + std::to_string(n) +
             " rounds (target t+8)");
  if (n != 22 || worst > 8) bench.fail("round formation target t+8 missed or rounds missing");
  return conclude(bench);
}

// Result: the later last status beat of an experiment to m_result_tvalid
bool test_lat_result(const Options& options, uint64_t seed) {
  SeqBench bench(options, "lat_result", seed);
  prepare(bench);
  const int experiments = 4;
  std::vector<uint64_t> last_x, last_z;
  bench.decoder_x.on_status = [&](int, bool last, uint64_t cycle) { if (last) last_x.push_back(cycle); };
  bench.decoder_z.on_status = [&](int, bool last, uint64_t cycle) { if (last) last_z.push_back(cycle); };
  bench.decoder_x.delay = 150;
  bench.decoder_z.delay = 90;
  Program program;
  for (int e = 0; e < experiments; ++e) {
    plan(bench, e & 1, 0, kD, 0.01, 0.01);
    program.experiment(e & 1, 0, kD, 100, kPeriod);
  }
  program.add(halt());
  execute(bench, program, experiments, 200000);
  if (bench.stopped()) return conclude(bench);
  int64_t worst = INT64_MIN;
  size_t n = std::min(bench.results().size(), std::min(last_x.size(), last_z.size()));
  for (size_t k = 0; k < n; ++k)
    worst = std::max(worst, static_cast<int64_t>(bench.results()[k].first_valid) -
                                static_cast<int64_t>(std::max(last_x[k], last_z[k])));
  bench.note("result: m_result_tvalid by t" + plus(worst) + " over " + std::to_string(n) +
             " experiments (target t+16)");
  if (n != experiments || worst > 16) bench.fail("result target t+16 missed or results missing");
  return conclude(bench);
}

// ============================================================================
// Field bits a small build drops
// ============================================================================
// Every map index and every condition QID carries the bit above those the
// build keeps. The map must read back without it and place every result as
// the standard map does, and CPLAYs after the readout must be issued where
// the ancilla read as their polarity.
bool test_small_fields(const Options& options, uint64_t seed) {
  SeqBench bench(options, "small_fields", seed);
  FeedMap map = FeedMap::standard();
  for (auto& feedline : map.slot)
    for (uint16_t& field : feedline)
      if (field >> 9) field = static_cast<uint16_t>(field | (kIndexMask + 1));
  prepare(bench, map);
  bench.fabric.set_map(FeedMap::standard());
  for (int f = 0; f < kFeedlines; f += 9) {
    bench.write(seqreg::MAP_ADDR, f);
    for (uint32_t addr : {seqreg::MAP_RDATA0, seqreg::MAP_RDATA1, seqreg::MAP_RDATA2}) bench.read(addr, nullptr, 0);
  }
  bench.run_apb();

  int index = plan(bench, 1, 0, 2);
  const PlannedExperiment& exp = bench.fabric.experiments()[index];
  std::vector<int> qids;
  for (int s = 0; s < kStabs; s += std::max(1, kStabs / 4)) qids.push_back(kQidZ + s);
  Program program;
  program.add(start(100, 1, 0));
  program.add(meas(0, false));
  program.add(wait(1500));
  for (int qid : qids) program.add(cplay(0, qid & 0x3ff, 1, 2, qid | (kQidMask + 1), 0, ancilla_value(exp, qid)));
  program.add(meas(0, false));
  program.add(wait(kPeriod));
  program.add(meas(0, true));
  program.add(end());
  program.add(halt());
  execute(bench, program, 1, 50000);
  uint32_t issued = 0;
  for (const CommandRecord& command : bench.commands()) issued += (command.word >> 62) == 0;
  if (!bench.stopped() && issued != qids.size())
    bench.fail("plays issued " + std::to_string(issued) + ", expected " + std::to_string(qids.size()));
  expect_count(bench, seqreg::CNT_UNEXPECTED, "CNT_UNEXPECTED", is_zero, "0");
  expect_count(bench, seqreg::CNT_INCOMPLETE, "CNT_INCOMPLETE", is_zero, "0");
  return conclude(bench);
}

// ============================================================================
// START stall
// ============================================================================
// Ten short experiments with m_result_tready low: four results fill the
// result FIFO, four more experiments fill both summary queues, and the START
// of the ninth waits until the results drain.
bool test_start_stall(const Options& options, uint64_t seed) {
  SeqBench bench(options, "start_stall", seed);
  prepare(bench);
  const int experiments = 10, held = 8;
  Program program;
  std::vector<uint32_t> end_address;
  for (int e = 0; e < experiments; ++e) {
    plan(bench, e & 1, (e >> 1) & 1, 2, 0.01, 0.01);
    program.add(start(20, e & 1, (e >> 1) & 1));
    for (int r = 0; r < 2; ++r) {
      program.add(meas(4, false));
      program.add(wait(kPeriod));
    }
    program.add(meas(4, true));
    end_address.push_back(program.add(end()));
  }
  program.add(halt());

  // While m_result_tready is low, results 0 to 3 join into the result FIFO
  // and the summaries of experiments 4 to 7 stay queued, so a type's queue
  // is full from the second cycle after its eighth last status beat
  const uint64_t release = 30000;
  bench.result_ready.hold_low(0, release);
  std::vector<uint64_t> status_cycle[2];
  bench.decoder_z.on_status = [&](int, bool last, uint64_t t) { if (last) status_cycle[0].push_back(t); };
  bench.decoder_x.on_status = [&](int, bool last, uint64_t t) { if (last) status_cycle[1].push_back(t); };
  int low_cycles[2] = {0, 0}, wrong_ready[2] = {0, 0};
  uint64_t first_accept = 0;
  bench.monitors.push_back([&](const SeqInputs& in, const SeqOutputs& out, uint64_t t) {
    if (out.m_result_tvalid && in.m_result_tready && first_accept == 0) first_accept = t;
    if (t >= release) return;
    for (int type = 0; type < 2; ++type) {
      int finished = 0;
      for (uint64_t c : status_cycle[type]) finished += c + 2 <= t;
      bool full = finished >= held;
      bool ready = type == 0 ? out.s_frame_z_tready : out.s_frame_x_tready;
      low_cycles[type] += !ready;
      wrong_ready[type] += ready == full;
    }
  });

  bench.load_program(program);
  bench.run_program(0);
  bench.run_apb();
  bench.run_until([&] { return bench.now() >= release - 2000; }, release, "the START stall");
  uint32_t started = reg(bench, seqreg::EXPERIMENTS);
  uint32_t status = reg(bench, seqreg::STATUS);
  uint32_t pc = reg(bench, seqreg::PC);
  if (!bench.stopped()) {
    if (started != static_cast<uint32_t>(held))
      bench.fail("EXPERIMENTS " + std::to_string(started) + " during the stall, expected " + std::to_string(held));
    if ((status & (seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN)) != seqreg::STATUS_RUNNING)
      bench.fail("STATUS " + std::to_string(status) + " during the stall, expected running with no experiment open");
    if (pc != end_address[held - 1])
      bench.fail("PC " + std::to_string(pc) + " during the stall, expected the END of experiment 7 at " +
                 std::to_string(end_address[held - 1]));
    for (const ResultRecord& result : bench.results())
      if (result.accepted != 0) bench.fail("a result was accepted while m_result_tready was low");
    for (int type = 0; type < 2; ++type) {
      const char* port = type == 0 ? "s_frame_z_tready" : "s_frame_x_tready";
      if (low_cycles[type] == 0) bench.fail(std::string(port) + " never low with four summaries held");
      if (wrong_ready[type] > 0)
        bench.fail(std::string(port) + " disagrees with the summary queue in " + std::to_string(wrong_ready[type]) +
                   " cycles");
    }
  }

  bench.finish_program(experiments, 100000);
  for (size_t k = 0; k < bench.results().size(); ++k) {
    uint64_t word = bench.results()[k].word;
    if (seqreg::result_experiment(word) != k || seqreg::result_aborted(word) || seqreg::result_rounds(word) != 3) {
      bench.fail("result " + std::to_string(k) + " carries experiment " +
                 std::to_string(seqreg::result_experiment(word)) + " with " +
                 std::to_string(seqreg::result_rounds(word)) + " rounds");
      break;
    }
  }
  if (!bench.stopped() && bench.results().size() > 4 && bench.results()[4].first_valid > first_accept + 8)
    bench.fail("the fifth result did not follow the drain");
  if (options.verbose)
    bench.note("s_frame_z_tready low " + std::to_string(low_cycles[0]) + " cycles, s_frame_x_tready low " +
               std::to_string(low_cycles[1]) + " cycles during the stall");
  return conclude(bench);
}

// ============================================================================
// Abort alignments
// ============================================================================
// Pushes the abort so that it takes effect in cycle b: setup in b - 2,
// access in b - 1. The monitor confirms the access cycle.
struct AbortAt {
  int64_t access = -1;
  void watch(SeqBench& bench) {
    bench.monitors.push_back([this](const SeqInputs& in, const SeqOutputs& out, uint64_t t) {
      if (access < 0 && in.psel && in.penable && in.pwrite && in.paddr == seqreg::CTRL &&
          (in.pwdata & seqreg::CTRL_ABORT) && out.pready)
        access = static_cast<int64_t>(t);
    });
  }
  void schedule(SeqBench& bench, uint64_t b) {
    bench.at(b - 2, [&bench] { bench.abort(); });
  }
};

// SQ-02: the final MEAS has executed and its trigger is queued when the
// abort takes effect in B. With the trigger's cycle S the cases are
// B = S - 1 (never presented, discarded), B = S (accepted in B, completes),
// B = S with m_cmd_tready low (presented in B, goes out later, discarded) and
// B = S + 1 with m_cmd_tready low (presented before B, discarded). A
// discarded final slot closes the experiment with the last words repeated.
bool test_sq02(const Options& options, uint64_t seed) {
  struct Case {
    const char* name;
    int b;           // B - S
    int hold;        // m_cmd_tready low from S for this many cycles
    bool discarded;
  };
  const Case cases[] = {
      {"B = S - 1", -1, 0, true},
      {"B = S", 0, 0, false},
      {"B = S, held", 0, 4, true},
      {"B = S + 1, held", 1, 4, true},
  };
  bool ok = true;
  int index = 0;
  for (const Case& c : cases) {
    SeqBench bench(options, "sq02", seed + index++);
    prepare(bench);
    int planned = plan(bench, index & 1, 0, 2, 0.01, 0.01);
    Program program;
    program.experiment(index & 1, 0, 2, 100, kPeriod);
    program.add(halt());
    bench.load_program(program);

    AbortAt abort;
    abort.watch(bench);
    uint64_t final_stamp = 0;
    int triggers = 0;
    bench.fabric.on_trigger = [&](int, int, uint64_t t) {
      if (++triggers != 2) return;
      final_stamp = t + kPeriod;
      abort.schedule(bench, final_stamp + c.b);
      if (c.hold > 0) bench.cmd_ready.hold_low(final_stamp, final_stamp + c.hold);
    };
    bench.run_program(0);
    bench.run_apb();
    bench.run_until([&] { return abort.access >= 0; }, 20000, "the abort");
    if (c.discarded) {
      bench.fabric.experiments()[planned].disturbed = true;
      if (c.hold == 0) bench.fabric.abandon_experiment();
    }
    bench.finish_program(1, 20000);

    std::string label = std::string(c.name) + ": ";
    if (!bench.stopped()) {
      if (abort.access != static_cast<int64_t>(final_stamp + c.b) - 1)
        bench.fail(label + "abort access in cycle " + std::to_string(abort.access) + ", expected " +
                   std::to_string(final_stamp + c.b - 1));
      int finals = 0;
      for (const CommandRecord& command : bench.commands()) {
        if ((command.word >> 62) != 2) continue;
        ++finals;
        if (command.presented != final_stamp || command.accepted != final_stamp + c.hold)
          bench.fail(label + "final trigger presented " + std::to_string(command.presented) + " accepted " +
                     std::to_string(command.accepted) + ", expected " + std::to_string(final_stamp) + " and " +
                     std::to_string(final_stamp + c.hold));
      }
      if (finals != (c.b < 0 ? 0 : 1)) bench.fail(label + std::to_string(finals) + " final triggers went out");
      if (bench.results().size() == 1) {
        uint64_t word = bench.results()[0].word;
        if (seqreg::result_aborted(word) != c.discarded || seqreg::result_rounds(word) != 3 ||
            (c.discarded && seqreg::result_raw(word)))
          bench.fail(label + "result aborted " + std::to_string(seqreg::result_aborted(word)) + " raw " +
                     std::to_string(seqreg::result_raw(word)) + " rounds " +
                     std::to_string(seqreg::result_rounds(word)));
      }
      for (const DecoderStandIn* decoder : {&bench.decoder_z, &bench.decoder_x}) {
        const auto& got = decoder->experiments()[0];
        bool closing_ok = got.size() == 3 && got[2].tuser && got[2].tlast;
        if (closing_ok && c.discarded) closing_ok = got[2].word == got[1].word;
        if (!closing_ok) bench.fail(label + "closing round does not repeat the last syndrome round");
      }
      uint32_t unexpected = reg(bench, seqreg::CNT_UNEXPECTED);
      uint32_t want = c.discarded && c.hold > 0 ? kData : 0;
      if (unexpected != want)
        bench.fail(label + "CNT_UNEXPECTED " + std::to_string(unexpected) + ", expected " + std::to_string(want));
    }
    ok &= conclude(bench);
  }
  return ok;
}

// SQ-05: plays at cycles S and S + 1 while the abort takes effect in B. A
// play presented in B stays on m_cmd until accepted, and every command not
// presented by B is discarded.
bool test_sq05(const Options& options, uint64_t seed) {
  struct Case {
    const char* name;
    int b;      // B - S
    int hold;   // m_cmd_tready low from S for this many cycles
    int sent;   // plays that go out
  };
  const Case cases[] = {
      {"B = S - 1", -1, 0, 0},
      {"B = S", 0, 0, 1},
      {"B = S, held", 0, 3, 1},
      {"B = S + 2, held", 2, 6, 1},
      {"B = S + 1", 1, 0, 2},
  };
  bool ok = true;
  int index = 0;
  for (const Case& c : cases) {
    SeqBench bench(options, "sq05", seed + index++);
    prepare(bench);
    int planned = plan(bench, 0, 0, 4, 0.01, 0.01);
    Program program;
    program.add(start(100, 0, 0));
    program.add(meas(4, false));
    program.add(play(204, 0x3c0, 1, 2));
    program.add(play(205, 0x3c1, 3, 4));
    program.add(play(206 + 500, 0x3c2, 5, 6));
    program.add(wait(kPeriod));
    program.add(loop(3));
    program.add(meas(4, false));
    program.add(wait(kPeriod));
    program.add(endloop());
    program.add(meas(4, true));
    program.add(end());
    program.add(halt());
    bench.load_program(program);

    AbortAt abort;
    abort.watch(bench);
    uint64_t first_play = 0;
    bool scheduled = false;
    bench.fabric.on_trigger = [&](int, int, uint64_t t) {
      if (scheduled) return;
      scheduled = true;
      first_play = t + 200;
      abort.schedule(bench, first_play + c.b);
      if (c.hold > 0) bench.cmd_ready.hold_low(first_play, first_play + c.hold);
    };
    int after_b = 0;
    bench.monitors.push_back([&](const SeqInputs&, const SeqOutputs& out, uint64_t t) {
      if (abort.access >= 0 && static_cast<int64_t>(t) > abort.access + 1 && out.m_cmd_tvalid) ++after_b;
    });
    bench.run_program(0);
    bench.run_apb();
    bench.run_until([&] { return abort.access >= 0; }, 20000, "the abort");
    bench.fabric.experiments()[planned].disturbed = true;
    bench.fabric.abandon_experiment();
    bench.finish_program(1, 20000);

    std::string label = std::string(c.name) + ": ";
    if (!bench.stopped()) {
      if (abort.access != static_cast<int64_t>(first_play + c.b) - 1)
        bench.fail(label + "abort access in cycle " + std::to_string(abort.access) + ", expected " +
                   std::to_string(first_play + c.b - 1));
      std::vector<CommandRecord> plays;
      for (const CommandRecord& command : bench.commands())
        if ((command.word >> 62) == 0) plays.push_back(command);
      if (static_cast<int>(plays.size()) != c.sent)
        bench.fail(label + std::to_string(plays.size()) + " plays went out, expected " + std::to_string(c.sent));
      for (size_t k = 0; k < plays.size() && k < 2; ++k) {
        uint64_t stamp = first_play + k;
        uint64_t accepted = std::max<uint64_t>(stamp, first_play + c.hold + k);
        if (((plays[k].word >> 52) & 0x3ff) != 0x3c0 + k || plays[k].presented != stamp ||
            plays[k].accepted != accepted)
          bench.fail(label + "play " + std::to_string(k) + " presented " + std::to_string(plays[k].presented) +
                     " accepted " + std::to_string(plays[k].accepted) + ", expected " + std::to_string(stamp) +
                     " and " + std::to_string(accepted));
      }
      // Only the play presented in B may stay valid after B
      int allowed = std::max(0, c.hold - c.b);
      if (after_b > allowed)
        bench.fail(label + "m_cmd_tvalid high in " + std::to_string(after_b) + " cycles after B, expected " +
                   std::to_string(allowed));
    }
    ok &= conclude(bench);
  }
  return ok;
}

// ============================================================================
// Room for a closing beat
// ============================================================================
// The X-check decoder takes nothing while experiment A fills FIFO X with 63
// rounds and is aborted, so its closing beat makes 64. The START of B must
// wait until one beat leaves, and B's own abort then fills the last entry.
bool test_closing_room(const Options& options, uint64_t seed) {
  SeqBench bench(options, "closing_room", seed);
  prepare(bench);
  const uint64_t forever = UINT64_MAX / 2;
  bench.decoder_x.ready.hold_low(0, forever);
  int first = plan(bench, 0, 0, 70, 0.005, 0.005);
  int second = plan(bench, 1, 0, 2, 0.005, 0.005);
  Program program;
  program.experiment(0, 0, 70, 100, 50);
  program.add(halt());
  uint32_t later = program.here();
  program.experiment(1, 0, 2, 100, kPeriod);
  program.add(halt());
  bench.load_program(program);

  auto status = [&bench] { return reg(bench, seqreg::STATUS); };
  auto fifo_x = [&status] { return (status() >> 16) & 0x7f; };
  auto wait_idle = [&bench, &status] {
    bench.run_until([&] { bench.run_cycles(100); return (status() & seqreg::STATUS_BUSY) == 0; }, 20000,
                    "the closing round");
  };

  // Experiment A to 63 rounds in FIFO X, then its abort
  bench.run_program(0);
  bench.run_apb();
  bench.run_until([&] { bench.run_cycles(200); return fifo_x() >= 63; }, 60000, "63 rounds in FIFO X");
  uint32_t held = fifo_x();
  bench.abort();
  bench.run_apb();
  bench.fabric.experiments()[first].disturbed = true;
  bench.fabric.abandon_experiment();
  wait_idle();
  uint32_t full = fifo_x();

  // Experiment B waits at its START
  bench.run_program(later);
  bench.run_apb();
  bench.run_cycles(2000);
  uint32_t waiting = reg(bench, seqreg::EXPERIMENTS);

  // One beat leaves FIFO X, B starts and waits for credit, then its abort
  uint64_t gap = bench.now() + 10;
  bench.decoder_x.ready.clear_holds();
  bench.decoder_x.ready.hold_low(0, gap);
  bench.decoder_x.ready.hold_low(gap + 1, forever);
  bench.run_cycles(200);
  uint32_t started = reg(bench, seqreg::EXPERIMENTS);
  bench.abort();
  bench.run_apb();
  bench.fabric.experiments()[second].disturbed = true;
  bench.fabric.abandon_experiment();
  wait_idle();
  uint32_t last = fifo_x();

  bench.decoder_x.ready.clear_holds();
  bench.finish_program(2, 60000);
  if (!bench.stopped()) {
    if (held != 63 || full != 64 || last != 64)
      bench.fail("FIFO X held " + std::to_string(held) + ", " + std::to_string(full) + " and " + std::to_string(last) +
                 " rounds, expected 63, 64 and 64");
    if (waiting != 1 || started != 2)
      bench.fail("EXPERIMENTS " + std::to_string(waiting) + " while B waits and " + std::to_string(started) +
                 " after one beat left, expected 1 and 2");
    if (bench.results().size() == 2) {
      uint64_t a = bench.results()[0].word, b = bench.results()[1].word;
      if (!seqreg::result_aborted(a) || seqreg::result_rounds(a) != 64 || !seqreg::result_aborted(b) ||
          seqreg::result_rounds(b) != 1)
        bench.fail("results carry " + std::to_string(seqreg::result_rounds(a)) + " and " +
                   std::to_string(seqreg::result_rounds(b)) + " rounds, expected 64 and 1, both aborted");
    }
    const auto& rounds = bench.decoder_x.experiments();
    if (rounds.size() < 2 || rounds[0].size() != 64 || rounds[1].size() != 1)
      bench.fail("the X-check decoder did not receive 64 and 1 rounds");
  }
  return conclude(bench);
}

// ============================================================================
// Time wrap
// ============================================================================
// The time reads TIME_RESET in the first cycle after reset and wraps at 2^48,
// 6,000 cycles later in the wrap build. Cycles below count from reset.
constexpr uint64_t kWrap = ((1ull << 48) - kTimeReset) & ((1ull << 48) - 1);

uint64_t block_time(uint64_t cycle) { return (kTimeReset + cycle) & ((1ull << 48) - 1); }

// Every accepted command against its stamp: on time when accepted in the
// cycle its stamp names, late otherwise. Returns the late count.
int check_stamps(SeqBench& bench, const std::string& label, bool ready_high) {
  int late = 0;
  for (const CommandRecord& command : bench.commands()) {
    uint64_t stamp = command.word & 0xfffffff;
    bool on_time = (block_time(command.accepted) & 0xfffffff) == stamp;
    late += !on_time;
    if (ready_high && on_time && command.presented != command.accepted)
      bench.fail(label + "command presented at " + std::to_string(command.presented) + " before its stamp");
  }
  return late;
}

bool wrap_run_ready(SeqBench& bench, uint64_t cycle, const Program& program) {
  bench.load_program(program);
  bench.write(seqreg::START_PC, program.base());
  bench.run_apb();
  if (!bench.run_until([&] { return bench.now() >= cycle - 1; }, 20000, "the run cycle")) return false;
  bench.write(seqreg::CTRL, seqreg::CTRL_RUN);
  bench.run_apb();
  if (bench.last_access_cycle() != cycle) {
    bench.fail("run access in cycle " + std::to_string(bench.last_access_cycle()) + ", expected " +
               std::to_string(cycle));
    return false;
  }
  return true;
}

bool test_time_wrap(const Options& options, uint64_t seed) {
  bool ok = true;

  // Consecutive plays from 40 cycles before the wrap to 40 after, one of
  // them twice at the last cycle before the wrap, then an experiment whose
  // START meets a program time behind the wrap, with CPLAYs on each round
  {
    SeqBench bench(options, "time_wrap", seed);
    prepare(bench);
    bench.fabric.set_latency(200, 300);
    plan(bench, 0, 0, 4, 0.01, 0.01);
    const uint64_t run = 1500, first = run + 3;
    Program program;
    program.add(retime(0));
    program.add(wait(static_cast<uint32_t>(kWrap - 40 - first)));
    for (int k = 0; k < 80; ++k) {
      if (k == 40) continue;
      program.add(play(k, 0x100 + k, k, 0));
      if (k == 39) program.add(play(k, 0x1ff, 0, 1));
    }
    program.add(start(200, 0, 0));
    program.add(loop(4));
    program.add(play(0, 0x200, 0, 0));
    program.add(meas(4, false));
    program.add(cplay(390, 0x210, 0, 0, kQidX + 1 % kStabs, 0, 1));
    program.add(cplay(391, 0x211, 0, 0, kQidZ + 2 % kStabs, 1, 0));
    program.add(wait(kPeriod));
    program.add(endloop());
    program.add(meas(4, true));
    program.add(end());
    program.add(halt());
    std::vector<std::pair<uint64_t, uint32_t>> time_lo;
    std::vector<uint32_t> time_hi;
    for (int64_t at : {-30, 25}) {
      bench.at(kWrap + at, [&bench, &time_lo, &time_hi] {
        bench.read(seqreg::TIME_LO, [&time_lo](uint32_t data, bool, uint64_t t) { time_lo.push_back({t, data}); });
        bench.read(seqreg::TIME_HI, [&time_hi](uint32_t data, bool, uint64_t) { time_hi.push_back(data); });
      });
    }
    if (wrap_run_ready(bench, run, program)) bench.finish_program(1, 40000);
    if (!bench.stopped()) {
      int late = check_stamps(bench, "dense plays: ", true);
      int before = 0, after = 0;
      for (const CommandRecord& command : bench.commands()) {
        before += command.accepted < kWrap && command.accepted + 40 >= kWrap;
        after += command.accepted >= kWrap && command.accepted < kWrap + 40;
      }
      if (late != 1) bench.fail("dense plays: " + std::to_string(late) + " late commands, expected 1");
      if (before != 40 || after != 40)
        bench.fail("dense plays: " + std::to_string(before) + " commands in the 40 cycles before the wrap and " +
                   std::to_string(after) + " after, expected 40 each");
      for (const CommandRecord& command : bench.commands())
        if ((command.word >> 62) != 0 && command.accepted < kWrap)
          bench.fail("a trigger went out before the wrap, so START kept the program time behind it");

      // The CPLAY on this round's readout is decided in every round. The one
      // on the round before finds this round's result in the table, or no
      // readout at all in round 0, so it stays unknown.
      uint32_t issued = 0;
      for (const CommandRecord& command : bench.commands()) {
        int target = static_cast<int>((command.word >> 52) & 0x3ff);
        issued += (command.word >> 62) == 0 && (target == 0x210 || target == 0x211);
      }
      uint32_t dropped_false = reg(bench, seqreg::CNT_COND_FALSE), unknown = reg(bench, seqreg::CNT_FEEDBACK);
      if (issued + dropped_false != 4 || unknown != 4)
        bench.fail("CPLAYs: " + std::to_string(issued) + " issued, " + std::to_string(dropped_false) + " false, " +
                   std::to_string(unknown) + " unknown, expected 4 of each");
      if (time_lo.size() != 2 || time_hi.size() != 2) {
        bench.fail("TIME_LO and TIME_HI not read");
      } else {
        for (int k = 0; k < 2; ++k) {
          uint64_t want = block_time(time_lo[k].first);
          if (time_lo[k].second != static_cast<uint32_t>(want) || time_hi[k] != ((want >> 32) & 0xffff))
            bench.fail("TIME_LO, TIME_HI read " + std::to_string(time_lo[k].second) + ", " +
                       std::to_string(time_hi[k]) + " at cycle " + std::to_string(time_lo[k].first));
        }
      }
    }
    ok &= conclude(bench);
  }

  // Six MEAS at one stamp 300 cycles before the wrap: the fifth waits for a
  // slot past the wrap and counts slip cycles on both sides of it
  {
    SeqBench bench(options, "time_wrap", seed + 1);
    prepare(bench);
    bench.fabric.set_latency(800, 800);
    plan(bench, 1, 0, 6, 0.01, 0.01);
    const uint64_t run = 1500, first = run + 3;
    Program program(0x100);
    program.add(retime(0));
    program.add(wait(static_cast<uint32_t>(kWrap - 300 - first)));
    program.add(start(0, 1, 0));
    program.add(loop(6));
    program.add(meas(0, false));
    program.add(endloop());
    program.add(wait(3000));
    program.add(meas(0, true));
    program.add(end());
    program.add(halt());
    if (wrap_run_ready(bench, run, program)) bench.finish_program(1, 40000);
    if (!bench.stopped()) {
      uint32_t slips = reg(bench, seqreg::CNT_SLIP);
      if (slips < 800) bench.fail("CNT_SLIP " + std::to_string(slips) + ", expected the stall past the wrap");
      if (bench.results().size() == 1 && !seqreg::result_timing(bench.results()[0].word))
        bench.fail("slipped experiment without the timing flag");
    }
    ok &= conclude(bench);
  }

  // Plays at the two cycles before the wrap, its first cycle and the next,
  // held by m_cmd_tready across it, and one on time after the hold
  {
    SeqBench bench(options, "time_wrap", seed + 2);
    prepare(bench);
    const uint64_t run = 1500, first = run + 3;
    Program program(0x200);
    program.add(retime(0));
    program.add(wait(static_cast<uint32_t>(kWrap - 2 - first)));
    for (int k = 0; k < 4; ++k) program.add(play(k, 0x300 + k, 0, 0));
    program.add(play(10, 0x30a, 0, 0));
    program.add(halt());
    bench.cmd_ready.hold_low(kWrap - 2, kWrap + 3);
    if (wrap_run_ready(bench, run, program)) {
      bench.run_until([&] { return bench.now() >= kWrap + 100; }, 20000, "the held plays");
      bench.wait_stopped(20000);
    }
    if (!bench.stopped()) {
      int late = check_stamps(bench, "held plays: ", false);
      if (late != 4 || bench.commands().size() != 5)
        bench.fail("held plays: " + std::to_string(bench.commands().size()) + " commands, " + std::to_string(late) +
                   " late, expected 5 and 4");
      else if (bench.commands()[4].accepted != kWrap + 8)
        bench.fail("held plays: the play after the hold went out at " + std::to_string(bench.commands()[4].accepted));
      uint32_t counted = reg(bench, seqreg::CNT_LATE);
      if (counted != 4) bench.fail("CNT_LATE " + std::to_string(counted) + ", expected 4");
    }
    ok &= conclude(bench);
  }
  return ok;
}

// ============================================================================
// Registry and command line
// ============================================================================
void register_tests() {
  auto& tests = test_registry();
  auto add = [&tests](const char* name, TestFunction function, std::string elsewhere = "") {
    uint64_t seed = 1469598103934665603ull;
    for (const char* c = name; *c; ++c) seed = (seed ^ static_cast<uint8_t>(*c)) * 1099511628211ull;
    tests.push_back({name, function, seed & 0xffffff, elsewhere});
  };
  add("nop", test_nop);
  add("start", test_start);
  add("play", test_play);
  add("cplay_true", test_cplay_true);
  add("cplay_false", test_cplay_false);
  add("cplay_unknown", test_cplay_unknown);
  add("meas", test_meas);
  add("wait", test_wait);
  add("retime", test_retime);
  add("loop_nested", test_loop_nested);
  add("branch_always", test_branch_always);
  add("branch_bit", test_branch_bit);
  add("branch_logical", test_branch_logical);
  add("end", test_end);
  add("irq", test_irq);
  add("halt", test_halt);
  add("counters", test_counters);
  add("clear_race", test_clear_race);
  add("err_late", test_err_late);
  add("err_slip", test_err_slip);
  add("err_unexpected", test_err_unexpected);
  add("err_duplicate", test_err_duplicate);
  add("err_incomplete", test_err_incomplete);
  add("err_order", test_err_order);
  add("err_invalid", test_err_invalid);
  add("summary_overrun", test_summary_overrun);
  add("timeout_floor", test_timeout_floor);
  add("frame_words", test_frame_words);
  add("branch_unknown", test_branch_unknown);
  add("prog_errors", test_prog_errors);
  add("pslverr", test_pslverr);
  add("status_fields", test_status_fields);
  add("status_edges", test_status_edges);
  add("abort", test_abort);
  add("noise_z_reset", test_noise_z_reset);
  add("noise_z_noreset", test_noise_z_noreset);
  add("noise_x_reset", test_noise_x_reset);
  add("noise_x_noreset", test_noise_x_noreset);
  add("short_experiment", test_short_experiment);
  add("back_to_back", test_back_to_back);
  add("cmd_stall", test_cmd_stall);
  add("result_stall", test_result_stall);
  add("syn_stall", test_syn_stall);
  add("credit_fifo", test_credit_fifo);
  add("cplay_reset", test_cplay_reset);
  add("tag_lap", test_tag_lap);
  add("reset_mid_experiment", test_reset_mid_experiment);
  add("short_reset", test_short_reset);
  add("reset_slots_held", test_reset_slots_held);
  add("abort_held_command", test_abort_held_command);
  add("first_cycle", test_first_cycle);
  add("sr01", test_sr01);
  add("sr02", test_sr02);
  add("sr03", test_sr03);
  add("sr04", test_sr04);
  add("sr05", test_sr05);
  add("lat_cond", test_lat_cond);
  add("lat_branch", test_lat_branch);
  add("lat_round", test_lat_round);
  add("lat_result", test_lat_result);
  add("small_fields", test_small_fields, kD == 17 ? "D = 17 keeps every map index and QID bit" : "");
  add("start_stall", test_start_stall);
  add("sq02", test_sq02);
  add("sq05", test_sq05);
  add("closing_room", test_closing_room);
  add("time_wrap", test_time_wrap,
      kWrap >= 3000 && kWrap <= 20000 ? "" : "its time must start 3,000 to 20,000 cycles before the wrap at 2^48");
}

bool starts_with(const std::string& text, const std::string& prefix) {
  return text.compare(0, prefix.size(), prefix) == 0;
}

}  // namespace

int main(int argc, char** argv) {
  register_tests();
  Options options;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    std::string body = starts_with(arg, "+") ? arg.substr(1) : arg;
    if (starts_with(arg, "+verilator+")) options.args.push_back(arg);
    else if (starts_with(body, "test=")) options.test = body.substr(5);
    else if (starts_with(body, "seed=")) {
      options.seed = std::strtoull(body.c_str() + 5, nullptr, 0);
      options.seed_given = true;
    } else if (starts_with(body, "watchdog=")) options.watchdog = std::atol(body.c_str() + 9);
    else if (body == "verbose") options.verbose = 1;
    else if (body == "trace") options.trace = true;
    else if (starts_with(body, "keep_going=")) options.keep_going = std::atoi(body.c_str() + 11);
    else if (body == "list") list = true;
    else {
      std::printf("usage: tb [+test=NAME|all|A,B] [+seed=N] [+watchdog=N] [+verbose] [+trace] [+keep_going=N] [+list]\n");
      return 2;
    }
  }
  if (list) {
    for (const TestEntry& entry : test_registry())
      if (entry.elsewhere.empty()) std::printf("%s\n", entry.name.c_str());
    return 0;
  }
  std::printf("build D=%d TIME_RESET=0x%012" PRIx64 "\n", kD, kTimeReset);

  std::vector<std::string> wanted;
  size_t from = 0;
  while (from <= options.test.size()) {
    size_t comma = options.test.find(',', from);
    if (comma == std::string::npos) comma = options.test.size();
    wanted.push_back(options.test.substr(from, comma - from));
    from = comma + 1;
  }
  int passed = 0, failed = 0;
  for (const TestEntry& entry : test_registry()) {
    bool named = false, all = false;
    for (const std::string& name : wanted) {
      named |= name == entry.name;
      all |= name == "all";
    }
    if (!named && !(all && entry.elsewhere.empty())) continue;
    if (!entry.elsewhere.empty()) {
      std::printf("FAIL %s (not run in this build: %s)\n", entry.name.c_str(), entry.elsewhere.c_str());
      ++failed;
      continue;
    }
    uint64_t seed = options.seed_given ? options.seed : entry.seed;
    auto begin = std::chrono::steady_clock::now();
    bool ok = entry.function(options, seed);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::printf("%s %s (seed %" PRIu64 ", %.1f s)\n", ok ? "PASS" : "FAIL", entry.name.c_str(), seed, seconds);
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  if (passed + failed == 0) {
    std::printf("no test matches %s\n", options.test.c_str());
    failed = 1;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

// ============================================================================
// seq_tests_cover.cpp : directed tests for coverage closure
// ============================================================================
#include <cstdint>
#include <string>
#include <vector>

#include "seq_bench.h"

namespace {

using namespace seqasm;

// ============================================================================
// Helpers
// ============================================================================
constexpr uint32_t kPeriod = 400;
constexpr uint32_t kTimeout = 1000;
constexpr uint32_t kFifoDepth = 64;

void prepare(SeqBench& bench, const FeedMap& map = FeedMap::standard()) {
  bench.reset(8);
  bench.load_map(map);
  bench.write(seqreg::ROUND_TIMEOUT, kTimeout);
  bench.write(seqreg::IRQ_ENABLE, seqreg::ERR_ALL);
  bench.run_apb();
}

bool finish(SeqBench& bench) {
  if (!bench.stopped()) {
    bench.closing_reads();
    bench.check_rounds_and_logicals();
  }
  return bench.ok();
}

void expect_register(SeqBench& bench, uint32_t addr, const std::string& name, uint32_t expected) {
  if (bench.stopped()) return;
  uint32_t value = bench.read_now(addr);
  if (value != expected)
    bench.fail(name + " is " + std::to_string(value) + ", expected " + std::to_string(expected));
}

uint16_t map_slot(int role, int index) { return static_cast<uint16_t>((role << 9) | index); }

// ============================================================================
// Tests
// ============================================================================

// The last feedline names X ancilla 0 and data qubit 0 in two slots each,
// and its beat goes first in every readout. The second slot of a pair is a
// repeat within that beat, and the standard feedline's result repeats the
// first, so every readout drops exactly two results as duplicates. A beat
// after the round has closed would count as unexpected instead.
bool test_duplicate_in_beat(const Options& options, uint64_t seed) {
  SeqBench bench(options, "duplicate_in_beat", seed);
  FeedMap map = FeedMap::standard();
  const int extra = kFeedlines - 1;
  map.slot[extra][0] = map_slot(ROLE_X, 0);
  map.slot[extra][1] = map_slot(ROLE_X, 0);
  map.slot[extra][2] = map_slot(ROLE_DATA, 0);
  map.slot[extra][3] = map_slot(ROLE_DATA, 0);
  prepare(bench, map);
  bench.fabric.first_feedline = extra;

  const int rounds = 5;
  bench.fabric.add_experiment(0, 0, rounds, 0.01, 0.01, bench.rng().next());
  Program program;
  program.experiment(0, 0, rounds, 100, kPeriod);
  program.add(halt());
  bench.load_program(program);
  bench.run_program(program.base());
  bench.run_apb();
  bench.finish_program(1, 40000);

  expect_register(bench, seqreg::CNT_DUPLICATE, "CNT_DUPLICATE", 2 * (rounds + 1));
  expect_register(bench, seqreg::CNT_UNEXPECTED, "CNT_UNEXPECTED", 0);
  expect_register(bench, seqreg::CNT_INCOMPLETE, "CNT_INCOMPLETE", 0);
  return finish(bench);
}

// One run per core state, each ended by an abort. A state with an open
// experiment ends in one aborted result, and the fabric answers only the
// triggers presented before the abort.
bool test_abort_states(const Options& options, uint64_t seed) {
  SeqBench bench(options, "abort_states", seed);
  prepare(bench);
  const uint32_t kUnknownQid = kQubits;  // past the last qubit, so never known
  const uint32_t kQueueField = 0x7fu << 8;
  int results = 0;

  struct Case {
    const char* name;
    std::vector<uint64_t> words;
    int planned_rounds;  // -1: no trigger reaches the fabric
    uint64_t delay;      // cycles from the run write to the abort
    int aborted_results;
    bool second_abort;   // a further abort while the first one's closing entry is pending
    uint32_t status_mask, status_value;  // STATUS just before the abort
  };
  std::vector<Case> cases = {
      {"error halt", {illegal(13)}, -1, 40, 0, false, seqreg::STATUS_HALTED, seqreg::STATUS_HALTED},
      {"halted with the final round pending", {start(100, 0, 0), meas(4, true), end(), halt()}, -1, 40, 1, false,
       seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN, seqreg::STATUS_OPEN},
      {"branch wait outside an experiment", {branch_bit(0, kUnknownQid, 0, 0), halt()}, -1, 100, 0, false,
       seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN, seqreg::STATUS_RUNNING},
      {"branch wait before the first MEAS",
       {start(100, 1, 0), branch_bit(0, kUnknownQid, 0, 0), meas(4, true), end(), halt()}, -1, 100, 1, false,
       seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN, seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN},
      {"branch wait after the final MEAS",
       {start(100, 0, 1), meas(4, true), branch_bit(0, kUnknownQid, 0, 0), end(), halt()}, -1, 50, 1, false,
       seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN, seqreg::STATUS_RUNNING | seqreg::STATUS_OPEN},
      {"queue full", {start(100, 0, 0), loop(70), play(50000, 0x2a, 1, 2), endloop(), meas(4, true), end(), halt()},
       -1, 300, 1, false, kQueueField, 64u << 8},
      {"START with four experiments not joined",
       {start(100, 0, 0), meas(4, true), end(), start(100, 1, 0), meas(4, true), end(), start(100, 0, 1), meas(4, true),
        end(), start(100, 1, 1), meas(4, true), end(), start(100, 0, 0), meas(4, true), end(), halt()},
       -1, 60, 4, false, seqreg::STATUS_RUNNING, seqreg::STATUS_RUNNING},
      {"slot credit",
       {start(100, 1, 1), retime(100), loop(8), meas(4, false), wait(kPeriod), endloop(), meas(4, true), end(), halt()},
       8, 150, 1, false, seqreg::STATUS_RUNNING, seqreg::STATUS_RUNNING},
      {"closing entry pending",
       {start(100, 0, 0), retime(100), meas(4, false), branch_bit(0, kUnknownQid, 0, 0), meas(4, true), end(), halt()},
       1, 300, 1, true, seqreg::STATUS_RUNNING, seqreg::STATUS_RUNNING},
  };

  uint32_t base = 0x100;
  for (const Case& c : cases) {
    if (bench.stopped()) break;
    Program program(base);
    for (uint64_t word : c.words) program.add(word);
    base += 0x40;
    if (c.planned_rounds >= 0) bench.fabric.add_experiment(0, 0, c.planned_rounds, 0.0, 0.0, bench.rng().next());
    bench.load_program(program);
    bench.run_program(program.base());
    bench.run_apb();
    bench.run_cycles(c.delay);
    uint32_t status = bench.read_now(seqreg::STATUS);
    if ((status & c.status_mask) != c.status_value)
      bench.fail(std::string(c.name) + ": STATUS " + std::to_string(status) + " before the abort");
    bench.abort();
    bench.run_apb();
    if (c.second_abort) {
      bench.run_cycles(20);
      bench.abort();
      bench.run_apb();
    }
    if (c.planned_rounds >= 0) bench.fabric.abandon_experiment();
    results += c.aborted_results;
    bench.finish_program(results, 40000);
    if (bench.stopped()) break;
    if (static_cast<int>(bench.results().size()) != results)
      bench.fail(std::string(c.name) + ": " + std::to_string(bench.results().size()) + " results, expected " +
                 std::to_string(results));
    for (const ResultRecord& result : bench.results())
      if (!seqreg::result_aborted(result.word)) bench.fail(std::string(c.name) + ": a result without the aborted flag");
    bench.write(seqreg::ERRORS, seqreg::ERR_ALL);
    bench.run_apb();
  }
  return finish(bench);
}

// Both decoders refuse rounds until the FIFOs have filled. Rounds reserved
// must be at most depth less two for a MEAS to execute, so both FIFOs stop
// one short of their depth and the next MEAS stalls past its trigger's stamp.
bool test_fifo_limit(const Options& options, uint64_t seed) {
  SeqBench bench(options, "fifo_limit", seed);
  prepare(bench);

  const int rounds = kFifoDepth + 2;
  bench.fabric.add_experiment(1, 1, rounds, 0.01, 0.01, bench.rng().next());
  Program program;
  program.experiment(1, 1, rounds, 100, kPeriod);
  program.add(halt());
  uint64_t begin = bench.now();
  uint64_t release = begin + kFifoDepth * kPeriod + 4000;
  bench.decoder_x.ready.hold_low(begin, release);
  bench.decoder_z.ready.hold_low(begin, release);
  bench.load_program(program);
  bench.run_program(program.base());
  bench.run_apb();

  bench.run_cycles(release - 500 - bench.now());
  if (!bench.stopped()) {
    uint32_t status = bench.read_now(seqreg::STATUS);
    uint32_t fifo_x = (status >> 16) & 0x7f, fifo_z = (status >> 24) & 0x7f;
    if (fifo_x != kFifoDepth - 1 || fifo_z != kFifoDepth - 1)
      bench.fail("FIFO occupancy X " + std::to_string(fifo_x) + " Z " + std::to_string(fifo_z) + ", expected " +
                 std::to_string(kFifoDepth - 1) + " each");
  }
  bench.finish_program(1, 80000);

  if (!bench.stopped()) {
    if (bench.read_now(seqreg::CNT_SLIP) == 0) bench.fail("CNT_SLIP is 0, expected slip cycles");
    if (bench.results().size() != 1 || !seqreg::result_timing(bench.results()[0].word))
      bench.fail("the result does not carry the timing flag");
  }
  return finish(bench);
}

// ============================================================================
// Registration
// ============================================================================
// The tests join the list ahead of the main table, with seeds from their
// names by the same rule.
struct Registration {
  Registration() {
    add("duplicate_in_beat", test_duplicate_in_beat);
    add("abort_states", test_abort_states);
    add("fifo_limit", test_fifo_limit);
  }

  static void add(const char* name, TestFunction function) {
    uint64_t seed = 1469598103934665603ull;
    for (const char* c = name; *c; ++c) seed = (seed ^ static_cast<uint8_t>(*c)) * 1099511628211ull;
    test_registry().push_back({name, function, seed & 0xffffff});
  }
};

Registration registration;

}  // namespace

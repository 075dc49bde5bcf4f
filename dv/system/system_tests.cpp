// ============================================================================
// system_tests.cpp : system cases and stream and burst targets
// ============================================================================
#include <algorithm>
#include <chrono>
#include <cstdlib>
#include <cstring>
#include <map>

#include "cq_regs.h"
#include "seq_asm.h"
#include "system_bench.h"

namespace {

// ============================================================================
// Targets and stimulus constants
// ============================================================================
constexpr int kStreamRounds      = 680;
constexpr double kStreamRate     = 0.01;
constexpr int kBurstTotalRounds  = 24 * kD;
constexpr int kBurstRounds       = 100;
constexpr int kBurstFirst        = 8 * kD + kD / 2;
constexpr double kBurstRate      = 0.05;
constexpr double kBackgroundRate = 0.01;
constexpr uint32_t kLead         = 20;
constexpr uint32_t kMeasOffset   = 4;
constexpr uint32_t kResetPeriod    = 1200;
constexpr uint32_t kResetMeasOffset = 300;
constexpr uint32_t kPathFall     = 0x2f0;
constexpr uint32_t kPathTaken    = 0x2f1;
constexpr uint32_t kDecoderOverflow = 0x3;  // decoder ERRORS overflow and bank

struct SeqCounters {
  uint32_t commands = 0, late = 0, feedback = 0, cond_false = 0, slip = 0, unexpected = 0, duplicate = 0;
  uint32_t incomplete = 0, rounds = 0, results = 0, order = 0, invalid = 0, peak_fifo = 0, errors = 0;
  uint32_t stall[2] = {}, dec_errors[2] = {};
  uint32_t snap[2][kFrameWords] = {}, snap_exp[2] = {};
  int peak(int type) const { return type == kTypeX ? peak_fifo & 0x7f : (peak_fifo >> 8) & 0x7f; }
};

SeqCounters read_counters(Bench& bench) {
  SeqCounters c;
  bench.read(APB_SEQ, cqseq::REG_CNT_COMMANDS, &c.commands);
  bench.read(APB_SEQ, cqseq::REG_CNT_LATE, &c.late);
  bench.read(APB_SEQ, cqseq::REG_CNT_FEEDBACK, &c.feedback);
  bench.read(APB_SEQ, cqseq::REG_CNT_COND_FALSE, &c.cond_false);
  bench.read(APB_SEQ, cqseq::REG_CNT_SLIP, &c.slip);
  bench.read(APB_SEQ, cqseq::REG_CNT_UNEXPECTED, &c.unexpected);
  bench.read(APB_SEQ, cqseq::REG_CNT_DUPLICATE, &c.duplicate);
  bench.read(APB_SEQ, cqseq::REG_CNT_INCOMPLETE, &c.incomplete);
  bench.read(APB_SEQ, cqseq::REG_CNT_ROUNDS, &c.rounds);
  bench.read(APB_SEQ, cqseq::REG_CNT_RESULTS, &c.results);
  bench.read(APB_SEQ, cqseq::REG_CNT_ORDER, &c.order);
  bench.read(APB_SEQ, cqseq::REG_CNT_INVALID, &c.invalid);
  bench.read(APB_SEQ, cqseq::REG_PEAK_FIFO, &c.peak_fifo);
  bench.read(APB_SEQ, cqseq::REG_ERRORS, &c.errors);
  for (int w = 0; w < kFrameWords; ++w) {
    bench.read(APB_SEQ, cqseq::REG_SNAP_Z + 4 * w, &c.snap[kTypeZ][w]);
    bench.read(APB_SEQ, cqseq::REG_SNAP_X + 4 * w, &c.snap[kTypeX][w]);
  }
  bench.read(APB_SEQ, cqseq::REG_SNAP_Z_EXP, &c.snap_exp[kTypeZ]);
  bench.read(APB_SEQ, cqseq::REG_SNAP_X_EXP, &c.snap_exp[kTypeX]);
  bench.read(APB_DEC_Z, CQ_REG_CNT_STALL, &c.stall[kTypeZ]);
  bench.read(APB_DEC_X, CQ_REG_CNT_STALL, &c.stall[kTypeX]);
  bench.read(APB_DEC_Z, CQ_REG_ERRORS, &c.dec_errors[kTypeZ]);
  bench.read(APB_DEC_X, CQ_REG_ERRORS, &c.dec_errors[kTypeX]);
  bench.settle();
  return c;
}

// ============================================================================
// Programs
// ============================================================================
void add_experiment(seqasm::Program& program, int basis, int mode, int rounds, uint32_t period) {
  program.add(seqasm::start(kLead, basis, mode));
  if (rounds > 0) {
    program.add(seqasm::loop(rounds));
    program.add(seqasm::meas(kMeasOffset, false));
    program.add(seqasm::wait(period));
    program.add(seqasm::endloop());
  }
  program.add(seqasm::meas(kMeasOffset, true));
  program.add(seqasm::wait(period));
  program.add(seqasm::end());
}

uint64_t seed_of(const Options& options, uint64_t fallback) { return options.seed_given ? options.seed : fallback; }
double rate(double given, double fallback) { return given >= 0.0 ? given : fallback; }

// ============================================================================
// Common run and verdict
// ============================================================================
struct Run {
  Bench& bench;
  std::chrono::steady_clock::time_point begin = std::chrono::steady_clock::now();
  explicit Run(Bench& b) : bench(b) {}

  void setup(const seqasm::Program& program) {
    bench.reset(8);
    bench.load_map();
    bench.load_program(program.words(), program.base());
  }

  bool wait_results(size_t count, uint64_t limit) {
    return bench.run_until([&] { return bench.results().size() >= count && bench.streams_idle(); }, limit);
  }

  double seconds() const {
    return std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  }
};

// Checks shared by every test; true when the test passes
bool verdict(Bench& bench, const SeqCounters& c, int expected_results, bool want_no_failure_logical,
             std::string& summary, uint32_t decoder_errors_allowed = 0, uint32_t incomplete = 0) {
  bench.final_checks(expected_results);
  if (c.late != bench.late_seen())
    bench.fail("CNT_LATE %u, but %llu commands were accepted off their cycle", c.late,
               (unsigned long long)bench.late_seen());
  if (c.commands != bench.commands_seen())
    bench.fail("CNT_COMMANDS %u, but %llu commands were accepted", c.commands, (unsigned long long)bench.commands_seen());
  if (c.results != bench.results().size())
    bench.fail("CNT_RESULTS %u, but %zu results were accepted", c.results, bench.results().size());
  if (c.unexpected || c.duplicate || c.incomplete != incomplete || c.order)
    bench.fail("counters: unexpected %u, duplicate %u, incomplete %u (expected %u), order %u", c.unexpected,
               c.duplicate, c.incomplete, incomplete, c.order);
  bool timing = false, readout = false;
  for (const ResultSeen& result : bench.results()) {
    timing |= (result.word >> 21) & 1u;
    readout |= (result.word >> 22) & 1u;
  }
  if (timing && c.late == 0 && c.slip == 0) bench.fail("a result has the timing flag with no late command or slip");
  if (readout && c.incomplete == 0) bench.fail("a result has the readout flag with no incomplete round");
  for (int t = 0; t < 2; ++t)
    if (c.stall[t] != bench.log(t).stall_cycles)
      bench.fail("CNT_STALL of the %s decoder %u, but s_syn was held in %llu cycles", t ? "X-check" : "Z-check",
                 c.stall[t], (unsigned long long)bench.log(t).stall_cycles);
  // Snapshot of the last experiment whose last segment arrived
  for (int t = 0; t < 2; ++t) {
    const DecoderLog& log = bench.log(t);
    int last = static_cast<int>(log.segments.size()) - 2;
    uint32_t frame[kFrameWords] = {};
    uint32_t exp = 0;
    if (last >= 0) {
      for (const Segment& segment : log.segments[last])
        for (int w = 0; w < kFrameWords && w + 1 < static_cast<int>(segment.words.size()); ++w) frame[w] ^= segment.words[w];
      exp = (static_cast<uint32_t>(last) & 0xffffu) | 1u << 16;
    }
    for (int w = 0; w < kFrameWords; ++w)
      if (c.snap[t][w] != frame[w])
        bench.fail("SNAP_%s word %d 0x%08x, the frames of experiment %d give 0x%08x", t ? "X" : "Z", w, c.snap[t][w],
                   last, frame[w]);
    if (c.snap_exp[t] != exp) bench.fail("SNAP_%s_EXP 0x%x, expected 0x%x", t ? "X" : "Z", c.snap_exp[t], exp);
  }
  for (int t = 0; t < 2; ++t)
    if (c.dec_errors[t] & ~decoder_errors_allowed) bench.fail("ERRORS of the %s decoder 0x%x", t ? "X-check" : "Z-check", c.dec_errors[t]);
  if (want_no_failure_logical && bench.logical_failures())
    bench.fail("%d logical failures in %d valid experiments", bench.logical_failures(), bench.valid_experiments());
  char text[256];
  std::snprintf(text, sizeof(text),
                "%zu results, %d valid and complete, %d logical failures, %llu commands, %u late, %u slip cycles, %d mismatches%s",
                bench.results().size(), bench.valid_experiments(), bench.logical_failures(),
                (unsigned long long)bench.commands_seen(), c.late, c.slip, bench.failures(),
                bench.model_on() ? ", sequencer model in lockstep" : ", sequencer model not in lockstep");
  summary = text;
  return bench.failures() == 0;
}

void print_counters(const char* name, const SeqCounters& c) {
  std::printf("  %s: CNT_COMMANDS %u, CNT_LATE %u, CNT_FEEDBACK %u, CNT_COND_FALSE %u, CNT_SLIP %u, CNT_ROUNDS %u, "
              "CNT_RESULTS %u, CNT_INVALID %u, PEAK_FIFO X %d Z %d, ERRORS 0x%x, decoder CNT_STALL Z %u X %u\n",
              name, c.commands, c.late, c.feedback, c.cond_false, c.slip, c.rounds, c.results, c.invalid, c.peak(kTypeX),
              c.peak(kTypeZ), c.errors, c.stall[kTypeZ], c.stall[kTypeX]);
}

// ============================================================================
// Stream target
// ============================================================================
bool test_stream(const Options& options, int basis, std::string& summary) {
  uint64_t seed = seed_of(options, 11 + basis);
  Bench bench(options, seed);
  Run run(bench);
  int rounds = options.rounds > 0 ? options.rounds : kStreamRounds;
  double p = rate(options.p, kStreamRate), q = rate(options.q, kStreamRate);
  bench.plan.push_back(plan_noisy(basis, 0, rounds, p, q, seed));

  seqasm::Program program;
  add_experiment(program, basis, 0, rounds, kPeriod);
  program.add(seqasm::halt());
  run.setup(program);

  // Cycle each round is first shown to each decoder, and each result
  std::vector<uint64_t> shown[2], accepted[2], result_shown;
  bool showing[2] = {false, false}, result_showing = false;
  auto record_streams = [&](const Wires& w, uint64_t now) {
    for (int t = 0; t < 2; ++t) {
      if (w.syn_valid[t] && !showing[t]) {
        shown[t].push_back(now);
        showing[t] = true;
      }
      if (w.syn_valid[t] && w.syn_ready[t]) {
        accepted[t].push_back(now);
        showing[t] = false;
      }
    }
    if (w.result_valid && !result_showing) result_shown.push_back(now);
    result_showing = w.result_valid && !w.result_ready;
  };

  // Triggers one period apart, tags in order, the last one final
  int triggers = 0;
  uint64_t previous = 0;
  bench.on_cycle = [&](const Wires& w, uint64_t now) {
    record_streams(w, now);
    if (!(w.cmd_valid && w.cmd_ready)) return;
    uint64_t word = w.cmd_data;
    int kind = static_cast<int>(word >> 62), tag = static_cast<int>((word >> 28) & 0xff);
    uint64_t body = (word >> 36) & 0x3ffffffull;
    uint64_t stamp = word & 0xfffffffull;
    bool final_round = triggers == rounds;
    if (kind != (final_round ? 2 : 1) || tag != (triggers & 0xff) || body != ((0x3ffull << 16) | (0x5aull << 8)) ||
        (triggers > 0 && stamp != ((previous + kPeriod) & 0xfffffffull)))
      bench.fail("cycle %llu: trigger %d: m_cmd_tdata 0x%016llx", (unsigned long long)now, triggers,
                 (unsigned long long)word);
    previous = stamp;
    ++triggers;
  };
  bench.start_run(0);
  run.wait_results(1, static_cast<uint64_t>(rounds + 1) * kPeriod * 4 + 200000);
  if (triggers != rounds + 1) bench.fail("%d triggers, expected %d", triggers, rounds + 1);
  SeqCounters c = read_counters(bench);
  print_counters("perf-seq-stream", c);
  if (c.late) bench.fail("CNT_LATE %u, target 0", c.late);
  if (c.slip) bench.fail("CNT_SLIP %u, target 0", c.slip);
  bool pass = verdict(bench, c, 1, true, summary);

  const char* name = basis ? "X" : "Z";
  size_t sent = bench.log(kTypeZ).rounds[0].size();

  // Round formation: rounds taken in tag order, so a round can form once
  // every readout up to its own is complete. Only rounds that find the FIFO
  // empty are measured.
  const std::vector<uint64_t>& done = bench.fabric.done_cycles();
  uint64_t worst_round = 0, complete = 0;
  int measured = 0;
  for (size_t k = 0; k < done.size(); ++k) {
    complete = std::max(complete, done[k]);
    uint64_t both = 0;
    bool empty = true;
    for (int t = 0; t < 2; ++t) {
      if (k >= shown[t].size()) {
        empty = false;
        continue;
      }
      both = std::max(both, shown[t][k]);
      if (k > 0 && accepted[t][k - 1] >= complete) empty = false;
    }
    if (!empty) continue;
    ++measured;
    worst_round = std::max(worst_round, both - complete);
  }
  std::printf("  figure perf-seq-stream basis %s round formation: at most %llu cycles from the last result beat of a "
              "round to both m_syn_*_tvalid, over %d rounds with empty FIFOs, target 8: %s\n",
              name, (unsigned long long)worst_round, measured, worst_round <= 8 && measured > 0 ? "PASS" : "FAIL");
  if (worst_round > 8 || measured == 0) bench.fail("round formation %llu cycles", (unsigned long long)worst_round);

  // Result: from the later last status beat of the two decoders
  uint64_t last_status = 0;
  for (int t = 0; t < 2; ++t)
    if (!bench.log(t).segments[0].empty())
      last_status = std::max(last_status, bench.log(t).segments[0].back().status_cycle);
  if (result_shown.size() == 1) {
    uint64_t latency = result_shown[0] - last_status;
    std::printf("  figure perf-seq-stream basis %s result: m_result_tvalid %llu cycles after the later last status "
                "beat, target 16: %s\n",
                name, (unsigned long long)latency, latency <= 16 ? "PASS" : "FAIL");
    if (latency > 16) bench.fail("result %llu cycles after the last status beat", (unsigned long long)latency);
  } else {
    bench.fail("%zu results shown", result_shown.size());
  }
  pass = bench.failures() == 0;
  std::printf("  figure perf-seq-stream basis %s: %d syndrome rounds and the final round at one round per %d cycles, "
              "p = q = %.3f: %zu rounds into each decoder bit-exact with %s, CNT_LATE %u, CNT_SLIP %u, "
              "s_meas_tready low %llu cycles, logical failures %d of %d valid experiments, %llu cycles in %.1f s: %s\n",
              name, rounds, kPeriod, p, sent, bench.model_on() ? "the sequencer model and the noise" : "the noise",
              c.late, c.slip, (unsigned long long)bench.meas_ready_low(), bench.logical_failures(),
              bench.valid_experiments(), (unsigned long long)bench.now(), run.seconds(), pass ? "PASS" : "FAIL");
  return pass;
}

// ============================================================================
// Burst target
// ============================================================================
bool test_burst(const Options& options, int basis, std::string& summary) {
  uint64_t seed = seed_of(options, 61 + basis);
  Bench bench(options, seed);
  Run run(bench);
  double background = rate(options.p, kBackgroundRate);
  int total = kBurstTotalRounds, last = kBurstFirst + kBurstRounds - 1;

  // Both error types get the burst, each from its own generator
  cq::NoisyExperiment noise[2];
  for (int t = 0; t < 2; ++t) {
    cq::Rng rng(seed * 1000 + 7 + t);
    std::vector<std::vector<uint8_t>> data(total, std::vector<uint8_t>(kData, 0));
    std::vector<std::vector<uint8_t>> meas(total, std::vector<uint8_t>(kStabs, 0));
    for (int r = 0; r < total; ++r) {
      double level = r >= kBurstFirst && r <= last ? kBurstRate : background;
      for (auto& bit : data[r]) bit = rng.chance(level);
      if (r + 1 < total)
        for (auto& bit : meas[r]) bit = rng.chance(level);
    }
    noise[t] = cq::make_experiment_from_errors(bench.geometry(t), data, meas);
  }
  bench.plan.push_back(plan_experiment(basis, 0, noise[kTypeZ], noise[kTypeX], seed));

  seqasm::Program program;
  add_experiment(program, basis, 0, total - 1, kPeriod);
  program.add(seqasm::halt());
  run.setup(program);
  bench.start_run(0);
  run.wait_results(1, static_cast<uint64_t>(total) * kPeriod * 6 + 200000);
  SeqCounters c = read_counters(bench);
  print_counters("perf-seq-burst", c);
  if (c.slip) bench.fail("CNT_SLIP %u, target 0", c.slip);
  if (c.late) bench.fail("CNT_LATE %u", c.late);
  // Windows of the burst overflow the decoders' defect limit and are invalid
  bool pass = verdict(bench, c, 1, false, summary, kDecoderOverflow);

  const char* name = basis ? "X" : "Z";
  bool stalled = bench.log(kTypeZ).stall_cycles + bench.log(kTypeX).stall_cycles > 0;
  std::printf("  figure perf-seq-burst basis %s: %d rounds, rounds %d to %d at p = q = %.3f, the rest at %.3f: "
              "peak FIFO occupancy X %d Z %d (PEAK_FIFO), decoder stall cycles Z %u X %u (CNT_STALL), "
              "CNT_SLIP %u, CNT_LATE %u, %zu and %zu rounds delivered, %llu cycles in %.1f s: %s\n",
              name, total, kBurstFirst, last, kBurstRate, background, c.peak(kTypeX), c.peak(kTypeZ),
              c.stall[kTypeZ], c.stall[kTypeX], c.slip, c.late, bench.log(kTypeZ).rounds[0].size(),
              bench.log(kTypeX).rounds[0].size(), (unsigned long long)bench.now(), run.seconds(),
              pass ? "PASS" : "FAIL");
  int invalid[2] = {0, 0};
  for (int t = 0; t < 2; ++t)
    for (const auto& experiment : bench.log(t).segments)
      for (const Segment& segment : experiment) invalid[t] += !((segment.words.back() >> 17) & 1u);
  std::printf("  perf-seq-burst basis %s: invalid segments Z-check %d of %zu, X-check %d of %zu, result valid %d\n", name,
              invalid[kTypeZ], bench.log(kTypeZ).segments[0].size(), invalid[kTypeX],
              bench.log(kTypeX).segments[0].size(), bench.valid_experiments());
  std::printf("  figure perf-seq-burst basis %s: s_syn_tready %s\n", name,
              stalled ? "held low by the decoders" : "never held low, so the FIFOs were not exercised");
  if (!stalled) {
    bench.fail("the decoders never held s_syn_tready low");
    pass = false;
  }
  return pass;
}

// ============================================================================
// Short experiments back to back
// ============================================================================
// Totals of 1 to 17 rounds end in every position of a segment, and several
// experiments share one segment's worth of rounds.
bool test_short(const Options& options, int basis, std::string& summary) {
  uint64_t seed = seed_of(options, 21 + basis);
  Bench bench(options, seed);
  Run run(bench);
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  seqasm::Program program;
  int count = kD;
  for (int e = 0; e < count; ++e) {
    int mode = e % 2;
    bench.plan.push_back(plan_noisy(basis, mode, e, p, q, seed * 100 + e));
    add_experiment(program, basis, mode, e, kPeriod);
  }
  program.add(seqasm::halt());
  run.setup(program);
  bench.start_run(0);
  run.wait_results(count, 2000000);
  SeqCounters c = read_counters(bench);
  print_counters("short", c);
  return verdict(bench, c, count, true, summary);
}

// ============================================================================
// One decoder's frame path held for several experiments
// ============================================================================
bool test_frame_delay(const Options& options, std::string& summary) {
  uint64_t seed = seed_of(options, 31);
  Bench bench(options, seed);
  Run run(bench);
  seqasm::Program program;
  int count = 9, rounds = 5;
  for (int e = 0; e < count; ++e) {
    bench.plan.push_back(plan_noisy(e % 2, 0, rounds, 0.01, 0.01, seed * 100 + e));
    add_experiment(program, e % 2, 0, rounds, kPeriod);
  }
  program.add(seqasm::halt());
  run.setup(program);

  // Z-check frames held until four experiments have closed on that decoder,
  // the most the core starts before a join
  uint64_t release = 0;
  int closed_at_release = 0;
  bench.hold[kTypeZ] = true;
  bench.on_cycle = [&](const Wires&, uint64_t now) {
    int closed = static_cast<int>(bench.log(kTypeZ).rounds.size()) - 1;
    if (bench.hold[kTypeZ] && release == 0 && closed >= 4) release = now + 3000;
    if (bench.hold[kTypeZ] && release && now >= release) {
      bench.hold[kTypeZ] = false;
      closed_at_release = closed;
    }
  };
  bench.start_run(0);
  run.wait_results(count, 2000000);
  SeqCounters c = read_counters(bench);
  print_counters("frame_delay", c);
  bool pass = verdict(bench, c, count, true, summary);
  std::printf("  frame_delay: Z-check frame path held to cycle %llu, %d experiments closed on that decoder by then\n",
              (unsigned long long)release, closed_at_release);
  if (closed_at_release < 4) bench.fail("the hold spanned %d experiments", closed_at_release);
  return pass && bench.failures() == 0;
}

// ============================================================================
// Results held across more than four experiments
// ============================================================================
bool test_result_hold(const Options& options, std::string& summary) {
  uint64_t seed = seed_of(options, 41);
  Bench bench(options, seed);
  Run run(bench);
  seqasm::Program program;
  int count = 12, rounds = 2;
  for (int e = 0; e < count; ++e) {
    bench.plan.push_back(plan_noisy(e % 2, e % 3 == 0, rounds, 0.01, 0.01, seed * 100 + e));
    add_experiment(program, e % 2, e % 3 == 0, rounds, kPeriod);
  }
  program.add(seqasm::halt());
  run.setup(program);

  // Released once the core has stopped at a START for a while
  uint64_t release = 0;
  int closed_at_release = 0;
  bench.result_ready = false;
  bench.on_cycle = [&](const Wires&, uint64_t now) {
    int closed = static_cast<int>(bench.log(kTypeZ).rounds.size()) - 1;
    if (!bench.result_ready && release == 0 && closed >= 6) release = now + 20000;
    if (!bench.result_ready && release && now >= release) {
      bench.result_ready = true;
      closed_at_release = closed;
    }
  };
  bench.start_run(0);
  run.wait_results(count, 3000000);
  SeqCounters c = read_counters(bench);
  print_counters("result_hold", c);
  bool pass = verdict(bench, c, count, true, summary);
  std::printf("  result_hold: m_result_tready low to cycle %llu, across %d experiments closed on the decoders\n",
              (unsigned long long)release, closed_at_release);
  if (closed_at_release <= 4) bench.fail("the hold spanned %d experiments", closed_at_release);
  return pass && bench.failures() == 0;
}

// ============================================================================
// Abort in mid-experiment
// ============================================================================
bool test_abort(const Options& options, std::string& summary) {
  uint64_t seed = seed_of(options, 51);
  Bench bench(options, seed);
  Run run(bench);
  seqasm::Program program;
  bench.plan.push_back(plan_noisy(1, 0, 60, 0.01, 0.01, seed * 100));
  bench.plan.push_back(plan_noisy(0, 1, 20, 0.01, 0.01, seed * 100 + 1));
  add_experiment(program, 1, 0, 60, kPeriod);
  program.add(seqasm::halt());
  uint32_t second = program.here();
  add_experiment(program, 0, 1, 20, kPeriod);
  program.add(seqasm::halt());
  run.setup(program);
  bench.start_run(0);

  // Abort after 25 answered syndrome rounds
  bench.run_until([&] { return bench.plan[0].answered >= 25; }, 200000);
  for (int c = 0; c < 100; ++c) bench.step();
  uint64_t abort_cycle = bench.now();
  bench.write(APB_SEQ, cqseq::REG_CTRL, 2);
  bench.settle();
  run.wait_results(1, 200000);
  uint32_t status = 1;
  bench.run_until([&] {
    status = bench.read_now(APB_SEQ, cqseq::REG_STATUS);
    return (status & 3u) == 0 && bench.streams_idle();
  }, 100000);
  bench.fabric.abandon();
  int sent_z = static_cast<int>(bench.log(kTypeZ).rounds[0].size());
  int sent_x = static_cast<int>(bench.log(kTypeX).rounds[0].size());

  bench.start_run(second);
  run.wait_results(2, 200000);
  SeqCounters c = read_counters(bench);
  print_counters("abort", c);
  bool pass = verdict(bench, c, 2, true, summary);
  bool aborted = !bench.results().empty() && ((bench.results()[0].word >> 19) & 1u);
  std::printf("  abort: CTRL abort at cycle %llu after %d answered rounds, %d and %d rounds with the closing one into "
              "the Z-check and X-check decoders, result 0 aborted %d\n",
              (unsigned long long)abort_cycle, bench.plan[0].answered, sent_z, sent_x, aborted);
  if (!aborted) bench.fail("result 0 lacks the aborted flag");
  return pass && bench.failures() == 0;
}

// ============================================================================
// Active reset by CPLAY on every ancilla
// ============================================================================
// Before each MEAS, every ancilla whose result in the previous round was 1 is
// reset. The latest-result table keeps one result per qubit, so a condition
// is known only between the arrival of its round and the arrival of the
// next. With the fabric's 200 to 800 cycles that window exists only for
// rounds longer than about 1,140 cycles, so the case uses 1,200 and every
// condition must be known. At 400 cycles (active_reset_400) a condition may
// be unknown, and each play that is issued must still be right. With stall
// set, m_cmd_tready drops at random, which delays releases but not the
// round each condition reads.
bool test_active_reset(const Options& options, std::string& summary, uint32_t period, bool stall) {
  uint64_t seed = seed_of(options, 71);
  Bench bench(options, seed);
  Run run(bench);
  int rounds = options.rounds > 0 ? options.rounds : 8;
  bool all_known = period >= kResetPeriod;
  bench.plan.push_back(plan_noisy(0, 0, rounds, 0.01, 0.01, seed * 100));

  auto add_resets = [](seqasm::Program& program) {
    for (int i = 0; i < kAncillas; ++i) {
      uint32_t qid = i < kStabs ? kQidX + i : kQidZ + (i - kStabs);
      program.add(seqasm::cplay(8 + i, i, 0x33, 0x44, qid, 0, true));
    }
  };
  seqasm::Program program;
  program.add(seqasm::start(kLead, 0, 0));
  program.add(seqasm::meas(kResetMeasOffset, false));
  program.add(seqasm::wait(period));
  program.add(seqasm::loop(rounds - 1));
  add_resets(program);
  program.add(seqasm::meas(kResetMeasOffset, false));
  program.add(seqasm::wait(period));
  program.add(seqasm::endloop());
  add_resets(program);
  program.add(seqasm::meas(kResetMeasOffset, true));
  program.add(seqasm::wait(period));
  program.add(seqasm::end());
  program.add(seqasm::halt());
  run.setup(program);

  // Plays between trigger k and trigger k + 1 act on round k's results
  std::vector<int> plays;
  int triggers = 0, last_target = -1, stall_left = 0;
  cq::Rng stall_rng(seed * 11 + 5);
  bench.on_cycle = [&](const Wires& w, uint64_t now) {
    if (stall) {
      if (--stall_left <= 0) {
        bench.cmd_ready = !bench.cmd_ready || !stall_rng.chance(0.2);
        stall_left = bench.cmd_ready ? 1 + stall_rng.below(200) : 1 + stall_rng.below(40);
      }
    }
    if (!(w.cmd_valid && w.cmd_ready)) return;
    if ((w.cmd_data >> 62) != 0) {
      ++triggers;
      last_target = -1;
      return;
    }
    int target = static_cast<int>((w.cmd_data >> 52) & 0x3ff);
    plays.push_back(target);
    int k = triggers - 1;
    if (k < 0 || k >= rounds || target >= kAncillas || target <= last_target || !bench.plan[0].ancilla[k][target])
      bench.fail("cycle %llu: reset play of ancilla %d after trigger %d", (unsigned long long)now, target, triggers);
    last_target = target;
  };
  bench.start_run(0);
  run.wait_results(1, 2000000);
  bench.on_cycle = nullptr;
  bench.cmd_ready = true;
  SeqCounters c = read_counters(bench);
  print_counters("active_reset", c);

  std::vector<int> expected;
  for (int k = 0; k < rounds; ++k)
    for (int i = 0; i < kAncillas; ++i)
      if (bench.plan[0].ancilla[k][i]) expected.push_back(i);
  uint32_t cplays = static_cast<uint32_t>(rounds * kAncillas);
  if (all_known && plays != expected) {
    size_t n = 0;
    while (n < plays.size() && n < expected.size() && plays[n] == expected[n]) ++n;
    bench.fail("reset plays: %zu issued, %zu expected, first difference at play %zu", plays.size(), expected.size(), n);
  }
  if (all_known && c.feedback) bench.fail("CNT_FEEDBACK %u, every condition should be known", c.feedback);
  if (c.cond_false + c.feedback + plays.size() != cplays)
    bench.fail("CNT_COND_FALSE %u, CNT_FEEDBACK %u and %zu plays, for %u CPLAYs", c.cond_false, c.feedback,
               plays.size(), cplays);
  bool pass = verdict(bench, c, 1, true, summary);
  std::printf("  active_reset: %u CPLAYs after %d rounds of %u cycles, %zu issued of %zu with result 1, %u dropped as "
              "condition false, %u as feedback late (CNT_FEEDBACK), CNT_LATE %u\n",
              cplays, rounds, period, plays.size(), expected.size(), c.cond_false, c.feedback, c.late);
  return pass && bench.failures() == 0;
}

// ============================================================================
// Error line for an odd flip parity
// ============================================================================
// Seven data errors in a line from the observable's side, which the decoder
// completes to that side, so the flip parity of the first segment is odd and
// the corrected logical is still 0.
Experiment plan_chain(int basis, int rounds, uint64_t seed) {
  static const cq::Geometry geo_z(kD, kTypeZ), geo_x(kD, kTypeX);
  std::vector<std::vector<uint8_t>> data(rounds + 1, std::vector<uint8_t>(kData, 0));
  std::vector<std::vector<uint8_t>> meas(rounds + 1, std::vector<uint8_t>(kStabs, 0));
  std::vector<std::vector<uint8_t>> chain = data;
  for (int n = 0; n < 7; ++n) chain[5][basis == 0 ? n * kD + kD / 2 : (kD / 2) * kD + n] = 1;
  cq::NoisyExperiment noise_z = cq::make_experiment_from_errors(geo_z, basis == 0 ? chain : data, meas);
  cq::NoisyExperiment noise_x = cq::make_experiment_from_errors(geo_x, basis == 1 ? chain : data, meas);
  return plan_experiment(basis, 0, noise_z, noise_x, seed);
}

// ============================================================================
// Feed-forward on the decoded logical
// ============================================================================
bool test_feed_forward(const Options& options, std::string& summary) {
  uint64_t seed = seed_of(options, 81);
  Bench bench(options, seed);
  Run run(bench);
  struct Case {
    int basis, segments;
    bool polarity, chain;
  };
  const Case cases[] = {{0, 1, false, false}, {1, 2, true, false}, {0, 2, false, false}, {1, 0, false, false},
                        {0, 1, true, true},   {1, 2, false, true}};
  const int after = 10;

  // A count of n segments branches inside the experiment once the rounds of
  // segment n - 1's window have gone out. A count of 0 branches after END on
  // the whole experiment.
  seqasm::Program program;
  int index = 0;
  for (const Case& cs : cases) {
    int before = cs.segments == 0 ? 2 * kD : (cs.segments % 2 ? cs.segments + 1 : cs.segments + 2) * kD;
    int rounds = cs.segments == 0 ? before : before + after;
    bench.plan.push_back(cs.chain ? plan_chain(cs.basis, rounds, seed * 100 + index)
                                  : plan_noisy(cs.basis, 0, rounds, 0.01, 0.01, seed * 100 + index));
    std::string taken = "taken" + std::to_string(index), next = "next" + std::to_string(index);
    program.add(seqasm::start(kLead, cs.basis, 0));
    program.add(seqasm::loop(before));
    program.add(seqasm::meas(kMeasOffset, false));
    program.add(seqasm::wait(kPeriod));
    program.add(seqasm::endloop());
    if (cs.segments == 0) {
      program.add(seqasm::meas(kMeasOffset, true));
      program.add(seqasm::wait(kPeriod));
      program.add(seqasm::end());
    }
    program.add_to(seqasm::branch_logical(0, cs.basis, cs.segments, cs.polarity), taken);
    for (int path = 0; path < 2; ++path) {
      if (path == 1) program.label(taken);
      program.add(seqasm::retime(4));
      program.add(seqasm::play(0, path ? kPathTaken : kPathFall, 0x21, 0x10 + index));
      if (cs.segments != 0) {
        program.add(seqasm::loop(after));
        program.add(seqasm::meas(kMeasOffset, false));
        program.add(seqasm::wait(kPeriod));
        program.add(seqasm::endloop());
        program.add(seqasm::meas(kMeasOffset, true));
        program.add(seqasm::wait(kPeriod));
        program.add(seqasm::end());
      }
      if (path == 0) program.add_to(seqasm::branch(0), next);
    }
    program.label(next);
    ++index;
  }
  program.add(seqasm::halt());
  run.setup(program);

  // The status beat of segment n - 1 of the basis-type decoder, then the path's play
  struct Seen {
    uint64_t status = 0, play = 0;
    int path = -1;
  };
  std::vector<Seen> seen(index);
  bool play_valid_before = false;
  bench.on_cycle = [&](const Wires& w, uint64_t now) {
    for (int e = 0; e < index; ++e) {
      const DecoderLog& log = bench.log(cases[e].basis);
      if (seen[e].status || static_cast<int>(log.segments.size()) <= e) continue;
      if (cases[e].segments > 0 && static_cast<int>(log.segments[e].size()) >= cases[e].segments)
        seen[e].status = log.segments[e][cases[e].segments - 1].status_cycle;
      if (cases[e].segments == 0 && static_cast<int>(log.segments.size()) > e + 1)
        seen[e].status = log.segments[e].back().status_cycle;
    }
    bool play = w.cmd_valid && (w.cmd_data >> 62) == 0;
    int target = static_cast<int>((w.cmd_data >> 52) & 0x3ff);
    int e = static_cast<int>((w.cmd_data >> 36) & 0xff) - 0x10;
    if (play && !play_valid_before && e >= 0 && e < index && (target == (int)kPathFall || target == (int)kPathTaken)) {
      seen[e].play = now;
      seen[e].path = target == (int)kPathTaken;
    }
    play_valid_before = play;
  };
  bench.start_run(0);
  run.wait_results(index, 3000000);
  SeqCounters c = read_counters(bench);
  print_counters("feed_forward", c);
  bool pass = verdict(bench, c, index, true, summary);

  int odd = 0;
  for (int e = 0; e < index; ++e) {
    const Case& cs = cases[e];
    const DecoderLog& log = bench.log(cs.basis);
    bool parity = false;
    if (static_cast<int>(log.segments.size()) > e)
      for (int n = 0; n < static_cast<int>(log.segments[e].size()) && (cs.segments == 0 || n < cs.segments); ++n)
        parity ^= (log.segments[e][n].words.back() >> 16) & 1u;
    int want = parity == cs.polarity;
    odd += parity;
    if (seen[e].path != want)
      bench.fail("feed-forward %d: path %d, the flips of %d segments give %d", e, seen[e].path, cs.segments, want);
    std::string count = cs.segments ? std::to_string(cs.segments) + " segments" : "the whole experiment (END)";
    std::printf("  figure feed_forward %d: basis %s, BRANCH on the %s decoder after %s, polarity %d, %s path, "
                "first command %llu cycles after the status beat (cycle %llu to %llu)\n",
                e, cs.basis ? "X" : "Z", cs.basis ? "X-check" : "Z-check", count.c_str(), cs.polarity,
                seen[e].path == 1 ? "taken" : "fall-through",
                (unsigned long long)(seen[e].play - seen[e].status), (unsigned long long)seen[e].status,
                (unsigned long long)seen[e].play);
  }
  if (odd == 0) bench.fail("no case decided on an odd flip parity");
  return pass && bench.failures() == 0;
}

// ============================================================================
// Aborts at many points of an experiment
// ============================================================================
// Each attempt runs the same experiment and aborts it after a delay from the
// run write, from before its START to after its END. The next attempt and a
// last whole run must decode bit-exact.
bool test_abort_sweep(const Options& options, std::string& summary) {
  uint64_t seed = seed_of(options, 91);
  Bench bench(options, seed);
  Run run(bench);
  const int rounds = 8;
  const int delays[] = {-1, 1, 6, 40, 450, 900, 1500, 2100, 2700, 3300, 3600, 3700, 3900, 4300};
  const int attempts = sizeof(delays) / sizeof(delays[0]);
  for (int e = 0; e < attempts + 1; ++e) bench.plan.push_back(plan_noisy(0, 1, rounds, 0.01, 0.01, seed * 100 + e));

  seqasm::Program program;
  add_experiment(program, 0, 1, rounds, kPeriod);
  program.add(seqasm::halt());
  run.setup(program);

  uint32_t started = 0;
  auto wait_idle = [&]() {
    return bench.run_until([&] {
      if (bench.now() % 64 != 0) return false;
      uint32_t status = bench.read_now(APB_SEQ, cqseq::REG_STATUS);
      if (status & 3u) return false;
      started = bench.read_now(APB_SEQ, cqseq::REG_EXPERIMENTS);
      return bench.results().size() >= started && bench.streams_idle();
    }, 200000);
  };
  std::string outcome;
  for (int a = 0; a < attempts && bench.failures() == 0; ++a) {
    // A delay of -1 puts the abort in the access right after the run write
    bench.write(APB_SEQ, cqseq::REG_START_PC, 0);
    bench.write(APB_SEQ, cqseq::REG_CTRL, 1);
    if (delays[a] >= 0) bench.settle();
    for (int c = 0; c < delays[a]; ++c) bench.step();
    bench.write(APB_SEQ, cqseq::REG_CTRL, 2);
    bench.settle();
    wait_idle();
    for (uint32_t e = 0; e < started && e < bench.plan.size(); ++e)
      if (!bench.plan[e].final_answered) bench.plan[e].abandoned = true;
    bench.fabric.set_current(static_cast<int>(started));
    char text[32];
    std::snprintf(text, sizeof(text), " %d:%u", delays[a], started);
    outcome += text;
  }
  bench.start_run(0);
  run.wait_results(started + 1, 200000);
  SeqCounters c = read_counters(bench);
  print_counters("abort_sweep", c);
  int aborted = 0;
  for (const ResultSeen& result : bench.results()) aborted += (result.word >> 19) & 1u;
  bool pass = verdict(bench, c, static_cast<int>(started) + 1, true, summary);
  std::printf("  abort_sweep: delay:experiments started after each abort%s; %zu results, %d aborted, the last whole\n",
              outcome.c_str(), bench.results().size(), aborted);
  return pass;
}

// ============================================================================
// Random traffic with backpressure on every stream
// ============================================================================
bool test_soak(const Options& options, std::string& summary, bool irq) {
  uint64_t seed = seed_of(options, 101);
  Bench bench(options, seed);
  Run run(bench);
  cq::Rng rng(seed * 7 + 3);
  int count = 24;
  const uint32_t periods[] = {400, 400, 250, 180};
  uint32_t period = periods[rng.below(4)];
  seqasm::Program program;
  for (int e = 0; e < count; ++e) {
    int basis = rng.below(2), mode = rng.below(2);
    int rounds = rng.chance(0.6) ? rng.below(kD) : rng.below(3 * kD);
    bench.plan.push_back(plan_noisy(basis, mode, rounds, 0.01, 0.01, seed * 100 + e));
    add_experiment(program, basis, mode, rounds, period);
  }
  program.add(seqasm::halt());
  bench.fabric.latency_low = 100 + rng.below(200);
  bench.fabric.latency_high = bench.fabric.latency_low + rng.below(700);
  run.setup(program);
  if (irq) {
    bench.write(APB_SEQ, cqseq::REG_IRQ_ENABLE, 0x3ff);
    bench.settle();
  }

  // Levels held for random spans
  struct Level {
    bool value = true;
    int left = 0;
  };
  Level result, hold[2], command;
  bench.on_cycle = [&](const Wires&, uint64_t) {
    if (--result.left <= 0) {
      result.value = rng.chance(0.6);
      result.left = 1 + rng.below(result.value ? 3000 : 6000);
    }
    for (int t = 0; t < 2; ++t)
      if (--hold[t].left <= 0) {
        hold[t].value = rng.chance(0.3);
        hold[t].left = 1 + rng.below(hold[t].value ? 5000 : 3000);
      }
    if (--command.left <= 0) {
      command.value = !rng.chance(0.3);
      command.left = command.value ? 1 + rng.below(1500) : 1 + rng.below(60);
    }
    bench.result_ready = result.value;
    bench.hold[kTypeZ] = hold[kTypeZ].value;
    bench.hold[kTypeX] = hold[kTypeX].value;
    bench.cmd_ready = command.value;
  };
  bench.start_run(0);
  run.wait_results(count, 4000000);
  bench.on_cycle = nullptr;
  bench.result_ready = true;
  bench.hold[0] = bench.hold[1] = false;
  bench.cmd_ready = true;
  SeqCounters c = read_counters(bench);
  print_counters("soak", c);
  std::printf("  soak: rounds every %u cycles, fabric latency %d to %d cycles, %llu cycles\n", period,
              bench.fabric.latency_low, bench.fabric.latency_high, (unsigned long long)bench.now());
  return verdict(bench, c, count, true, summary);
}

// ============================================================================
// Shared reset in mid-experiment
// ============================================================================
// The second experiment runs from the program RAM as loaded before the
// reset, which reset must keep.
bool test_reset_mid(const Options& options, std::string& summary) {
  uint64_t seed = seed_of(options, 111);
  Bench bench(options, seed);
  Run run(bench);
  seqasm::Program program;
  add_experiment(program, 0, 0, 40, kPeriod);
  program.add(seqasm::halt());
  uint32_t second = program.here();
  add_experiment(program, 1, 1, 20, kPeriod);
  program.add(seqasm::halt());
  bench.plan.push_back(plan_noisy(0, 0, 40, 0.01, 0.01, seed * 100));
  run.setup(program);
  bench.start_run(0);
  bench.run_until([&] { return bench.plan[0].answered >= 15; }, 200000);
  for (int c = 0; c < 150; ++c) bench.step();
  uint64_t reset_cycle = bench.now();
  size_t rounds_before = bench.log(kTypeZ).rounds[0].size();

  bench.restart(6);
  bench.plan.assign(1, plan_noisy(1, 1, 20, 0.01, 0.01, seed * 100 + 1));
  bench.start_run(second);
  run.wait_results(1, 200000);
  SeqCounters c = read_counters(bench);
  print_counters("reset_mid", c);
  std::printf("  reset_mid: reset at cycle %llu after %zu rounds into the Z-check decoder, then a second experiment\n",
              (unsigned long long)reset_cycle, rounds_before);
  return verdict(bench, c, 1, true, summary);
}

// ============================================================================
// Interrupt against ERRORS
// ============================================================================
// Two plays share one timestamp, so the second is late and sets ERRORS bit
// LATE. ERRORS is read in every other cycle and cleared between the two
// experiments. irq must equal the enabled bits of each read, and both must
// follow the event within six cycles.
bool test_irq_timing(const Options& options, std::string& summary) {
  uint64_t seed = seed_of(options, 121);
  Bench bench(options, seed);
  Run run(bench);
  seqasm::Program program;
  for (int e = 0; e < 2; ++e) {
    bench.plan.push_back(plan_noisy(0, 0, 0, 0.01, 0.01, seed * 100 + e));
    program.add(seqasm::start(kLead + e, 0, 0));
    program.add(seqasm::play(10, 1, 0x11, 0));
    program.add(seqasm::play(10, 2, 0x11, 0));
    program.add(seqasm::meas(40, true));
    program.add(seqasm::wait(100));
    program.add(seqasm::end());
  }
  program.add(seqasm::halt());
  run.setup(program);
  bench.write(APB_SEQ, cqseq::REG_IRQ_ENABLE, 1);
  bench.settle();

  struct Sample {
    uint64_t cycle;
    uint32_t errors;
    bool irq;
  };
  std::vector<Sample> samples;
  std::vector<uint64_t> late;
  std::vector<uint64_t> irq_high;
  bool reading = false, cleared = false;
  bench.on_cycle = [&](const Wires& w, uint64_t now) {
    if (w.cmd_valid && w.cmd_ready && (w.cmd_data & 0xfffffffull) != (now & 0xfffffffull)) late.push_back(now);
    if (w.irq[APB_SEQ]) irq_high.push_back(now);
    if (!reading || !bench.apb_idle(APB_SEQ)) return;
    if (!cleared && late.size() == 1 && now > late[0] + 20) {
      bench.write(APB_SEQ, cqseq::REG_ERRORS, 0x3ff);
      cleared = true;
      return;
    }
    bench.read(APB_SEQ, cqseq::REG_ERRORS, nullptr);
  };
  bench.start_run(0);
  reading = true;
  // Reads are taken from the harness's view of each access cycle
  bench.run_until([&] {
    const Wires& w = bench.wires();
    const ApbWires& apb = w.apb[APB_SEQ];
    if (apb.psel && apb.penable && !apb.pwrite && apb.paddr == cqseq::REG_ERRORS && apb.pready)
      samples.push_back({bench.now() - 1, apb.prdata, w.irq[APB_SEQ]});
    return bench.results().size() >= 2;
  }, 200000);
  reading = false;
  run.wait_results(2, 100000);
  SeqCounters c = read_counters(bench);
  int wrong = 0, set = 0;
  for (const Sample& sample : samples) {
    bool want = sample.errors & 1u;
    set += want;
    if (sample.irq != want) {
      if (wrong++ < 4)
        bench.fail("cycle %llu: ERRORS reads 0x%x with IRQ_ENABLE 1, irq %d", (unsigned long long)sample.cycle,
                   sample.errors, sample.irq);
    }
  }
  std::printf("  irq_timing: late commands at");
  for (uint64_t cycle : late) std::printf(" %llu", (unsigned long long)cycle);
  std::printf(", %zu ERRORS reads, %d with LATE set, %d with irq unequal to the enabled bits\n", samples.size(), set,
              wrong);
  if (late.size() != 2) bench.fail("%zu late commands, expected 2", late.size());

  // The bit and irq follow the event within six cycles
  for (uint64_t cycle : late) {
    uint64_t by = cycle + kEventSlack;
    auto first_irq = std::lower_bound(irq_high.begin(), irq_high.end(), cycle);
    if (first_irq == irq_high.end() || *first_irq > by)
      bench.fail("late command accepted at cycle %llu, irq still low at cycle %llu", (unsigned long long)cycle,
                 (unsigned long long)by);
    else
      std::printf("  irq_timing: late command at cycle %llu, irq from cycle %llu\n", (unsigned long long)cycle,
                  (unsigned long long)*first_irq);
    for (const Sample& sample : samples)
      if (sample.cycle >= by && sample.cycle <= by + 1 && !(sample.errors & 1u))
        bench.fail("late command accepted at cycle %llu, ERRORS reads 0x%x at cycle %llu", (unsigned long long)cycle,
                   sample.errors, (unsigned long long)sample.cycle);
  }
  if (set == 0) bench.fail("no ERRORS read saw LATE set");
  return verdict(bench, c, 2, true, summary);
}

// ============================================================================
// Results left out by the fabric
// ============================================================================
// One result in about a tenth of the readouts never arrives, so its round
// closes at the deadline with fill values. The rounds each decoder must get
// are recomputed from the results that were sent.
bool test_readout_faults(const Options& options, std::string& summary) {
  uint64_t seed = seed_of(options, 131);
  Bench bench(options, seed);
  Run run(bench);
  cq::Rng rng(seed * 5 + 1);
  int count = 10;
  seqasm::Program program;
  for (int e = 0; e < count; ++e) {
    int rounds = 2 + rng.below(30);
    bench.plan.push_back(plan_noisy(e % 2, (e / 2) % 2, rounds, 0.01, 0.01, seed * 100 + e));
    add_experiment(program, e % 2, (e / 2) % 2, rounds, kPeriod);
  }
  program.add(seqasm::halt());
  bench.fabric.drop = 0.1;
  run.setup(program);
  bench.start_run(0);
  run.wait_results(count, 2000000);
  SeqCounters c = read_counters(bench);
  print_counters("readout_faults", c);
  int flagged = 0;
  for (const ResultSeen& result : bench.results()) flagged += (result.word >> 22) & 1u;
  std::printf("  readout_faults: %llu results left out, %d of %d results with the readout flag\n",
              (unsigned long long)bench.fabric.dropped(), flagged, count);
  if (bench.fabric.dropped() == 0) bench.fail("no result was left out");
  return verdict(bench, c, count, true, summary, 0, static_cast<uint32_t>(bench.fabric.dropped()));
}

// ============================================================================
// Round FIFO filled to its credit limit
// ============================================================================
// The Z-check frame path is held long enough for that decoder's ring to fill
// and hold s_syn_tready low, so the Z round FIFO fills until MEAS runs out of
// credit. Commands then slip and go out late, and nothing may be lost. With
// abort set, the run is aborted once the FIFO holds 62 rounds, and the
// closing beat must still find its entry.
bool test_fifo_full(const Options& options, std::string& summary, bool abort) {
  uint64_t seed = seed_of(options, 141);
  Bench bench(options, seed);
  Run run(bench);
  int rounds = options.rounds > 0 ? options.rounds : 300;
  bench.plan.push_back(plan_noisy(0, 0, rounds, 0.01, 0.01, seed * 100));
  bench.plan.push_back(plan_noisy(1, 1, 30, 0.01, 0.01, seed * 100 + 1));
  seqasm::Program program;
  add_experiment(program, 0, 0, rounds, kPeriod);
  program.add(seqasm::halt());
  uint32_t second = program.here();
  add_experiment(program, 1, 1, 30, kPeriod);
  program.add(seqasm::halt());
  run.setup(program);
  bench.hold_from[kTypeZ] = 2000;
  bench.hold_until[kTypeZ] = 2000 + 100000;
  bench.start_run(0);
  uint64_t abort_cycle = 0;
  int occupancy = 0;
  if (abort) {
    bench.run_until([&] {
      if (bench.now() % 64 != 0) return false;
      occupancy = (bench.read_now(APB_SEQ, cqseq::REG_STATUS) >> 24) & 0x7f;
      return occupancy >= 62;
    }, 200000);
    abort_cycle = bench.now();
    bench.write(APB_SEQ, cqseq::REG_CTRL, 2);
    bench.settle();
    run.wait_results(1, 400000);
    uint32_t status = 1;
    bench.run_until([&] {
      if (bench.now() % 64 != 0) return false;
      status = bench.read_now(APB_SEQ, cqseq::REG_STATUS);
      return (status & 3u) == 0 && bench.streams_idle();
    }, 100000);
    bench.fabric.abandon();
    bench.start_run(second);
    run.wait_results(2, 400000);
    std::printf("  fifo_full: abort at cycle %llu with FIFO Z occupancy %d, %zu rounds with the closing one into the "
                "Z-check decoder\n",
                (unsigned long long)abort_cycle, occupancy, bench.log(kTypeZ).rounds[0].size());
  } else {
    run.wait_results(1, static_cast<uint64_t>(rounds) * kPeriod * 4 + 400000);
  }
  SeqCounters c = read_counters(bench);
  print_counters("fifo_full", c);
  bool timing = !bench.results().empty() && ((bench.results()[0].word >> 21) & 1u);
  std::printf("  fifo_full: Z-check frames held for 100000 cycles, PEAK_FIFO Z %d, CNT_SLIP %u, CNT_LATE %u, decoder "
              "CNT_STALL Z %u, result timing flag %d\n",
              c.peak(kTypeZ), c.slip, c.late, c.stall[kTypeZ], timing);
  if (c.peak(kTypeZ) < 62) bench.fail("PEAK_FIFO Z %d, the hold should fill the FIFO to its credit", c.peak(kTypeZ));
  if (!abort && c.slip == 0) bench.fail("no slip, so MEAS never ran out of credit");
  if (!abort && !timing) bench.fail("the result lacks the timing flag");
  if (abort && !((bench.results()[0].word >> 19) & 1u)) bench.fail("result 0 lacks the aborted flag");
  return verdict(bench, c, abort ? 2 : 1, true, summary);
}

// ============================================================================
// Test table
// ============================================================================
using TestFn = std::function<bool(const Options&, std::string&)>;

const std::map<std::string, TestFn>& tests() {
  static const std::map<std::string, TestFn> table = {
      {"stream_z", [](const Options& o, std::string& s) { return test_stream(o, 0, s); }},
      {"stream_x", [](const Options& o, std::string& s) { return test_stream(o, 1, s); }},
      {"burst_z", [](const Options& o, std::string& s) { return test_burst(o, 0, s); }},
      {"burst_x", [](const Options& o, std::string& s) { return test_burst(o, 1, s); }},
      {"short_z", [](const Options& o, std::string& s) { return test_short(o, 0, s); }},
      {"short_x", [](const Options& o, std::string& s) { return test_short(o, 1, s); }},
      {"frame_delay", test_frame_delay},
      {"result_hold", test_result_hold},
      {"abort", test_abort},
      {"active_reset", [](const Options& o, std::string& s) { return test_active_reset(o, s, kResetPeriod, false); }},
      {"active_reset_400", [](const Options& o, std::string& s) { return test_active_reset(o, s, kPeriod, false); }},
      {"active_reset_stall", [](const Options& o, std::string& s) { return test_active_reset(o, s, kResetPeriod, true); }},
      {"feed_forward", test_feed_forward},
      {"abort_sweep", test_abort_sweep},
      {"soak", [](const Options& o, std::string& s) { return test_soak(o, s, false); }},
      {"soak_irq", [](const Options& o, std::string& s) { return test_soak(o, s, true); }},
      {"reset_mid", test_reset_mid},
      {"irq_timing", test_irq_timing},
      {"readout_faults", test_readout_faults},
      {"fifo_full", [](const Options& o, std::string& s) { return test_fifo_full(o, s, false); }},
      {"fifo_full_abort", [](const Options& o, std::string& s) { return test_fifo_full(o, s, true); }},
  };
  return table;
}

}  // namespace

// ============================================================================
// Entry
// ============================================================================
int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    options.args.push_back(arg);
    auto value = [&](const char* key) -> const char* {
      size_t n = std::strlen(key);
      return arg.compare(0, n, key) == 0 ? arg.c_str() + n : nullptr;
    };
    if (const char* v = value("+test=")) options.test = v;
    if (const char* v = value("+seed=")) {
      options.seed = std::strtoull(v, nullptr, 0);
      options.seed_given = true;
    }
    if (const char* v = value("+p=")) options.p = std::atof(v);
    if (const char* v = value("+q=")) options.q = std::atof(v);
    if (const char* v = value("+rounds=")) options.rounds = std::atoi(v);
    if (const char* v = value("+model=")) options.model = std::atoi(v) != 0;
    if (const char* v = value("+verbose=")) options.verbose = std::atoi(v);
    if (const char* v = value("+selfcheck=")) options.selfcheck = std::atoi(v) != 0;
    if (const char* v = value("+trace=")) {
      char* end = nullptr;
      options.trace_from = std::strtoull(v, &end, 0);
      options.trace_to = *end == ':' ? std::strtoull(end + 1, nullptr, 0) : options.trace_from;
    }
    if (arg == "+list") {
      for (const auto& entry : tests()) std::printf("%s\n", entry.first.c_str());
      return 0;
    }
  }

  auto found = tests().find(options.test);
  if (found == tests().end()) {
    std::printf("FAIL %s: no such test\n0 passed, 1 failed\n", options.test.c_str());
    return 1;
  }
  std::string summary;
  auto begin = std::chrono::steady_clock::now();
  bool pass = found->second(options, summary);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("%s %s: %s, %.1f s\n", pass ? "PASS" : "FAIL", options.test.c_str(), summary.c_str(), seconds);
  std::printf("%d passed, %d failed\n", pass ? 1 : 0, pass ? 0 : 1);
  return pass ? 0 : 1;
}

// ============================================================================
// tb_engine.cpp : cluster engine slice against the window model
// ============================================================================
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vcq_cluster_engine.h"
#include "Vcq_cluster_engine__Dpi.h"
#include "bits.h"
#include "cq_model.h"
#include "verilated.h"

#ifndef CQ_D
#define CQ_D 17
#endif
#ifndef CQ_CHECK_TYPE
#define CQ_CHECK_TYPE 0
#endif
#ifndef CQ_MAX_DEFECTS
#define CQ_MAX_DEFECTS 1024
#endif

namespace {

// ============================================================================
// Peel events from the bound peeler checker
// ============================================================================
struct PeelEvents {
  std::vector<uint64_t> starts, dones;
  const uint64_t* cycle = nullptr;
};
PeelEvents peel_events;

}  // namespace

void cq_dv_peel_event(int kind) {
  if (!peel_events.cycle) return;
  (kind == 0 ? peel_events.starts : peel_events.dones).push_back(*peel_events.cycle);
}

void cq_dv_engine_event(int, int) {}

namespace {

// ============================================================================
// Cycle budget per window
// ============================================================================
// Coefficients of the cycle budget of the Decoder Specification, section 9,
// applied to the model's counts of each window. The engine part leaves out
// the load cycles that wait for def_valid.
struct Budget {
  const char* part;
  double fixed, defects, growth_rounds, frontier_visits, newly_full, cluster_nodes;
};
const Budget kBudgets[] = {
    // part     fixed  defects  growth  visits  full  nodes
    {"engine",  100,   4,       6,      6,      12,   0},
    {"peeler",  100,   2,       0,      0,      0,    9},
};
const Budget& kEngineBudget = kBudgets[0];
const Budget& kPeelerBudget = kBudgets[1];

double budget_of(const Budget& budget, const cq::WindowCounts& counts) {
  return budget.fixed + budget.defects * counts.defects + budget.growth_rounds * counts.growth_rounds +
         budget.frontier_visits * counts.frontier_visits + budget.newly_full * counts.newly_full +
         budget.cluster_nodes * counts.cluster_nodes;
}

// ============================================================================
// Jobs
// ============================================================================
struct Job {
  std::string kind;
  cq::WindowDesc desc;
  std::vector<cq::Defect> defects;
  cq::WindowResult expect;
  uint16_t seq = 0, index = 0;
  bool last = false;
};

struct Options {
  std::string test = "all";
  uint64_t seed = 1;
  bool seed_given = false;
  int windows = 0;
  int verbose = 0;
  bool window_counts = false;
  long watchdog = 4000000;
  std::vector<std::string> args;
};

struct KindStats {
  int windows = 0;
  double cycles = 0, defects = 0, growth = 0, visits = 0, newly_full = 0, nodes = 0;
  long max_cycles = 0;
  int peeled = 0;
  double engine_cycles = 0, peel_cycles = 0, engine_ratio = 0, peel_ratio = 0;
};

// ============================================================================
// Engine harness
// ============================================================================
class EngineBench {
 public:
  EngineBench(const Options& options, uint64_t seed)
      : options_(options), geometry_(CQ_D, CQ_CHECK_TYPE), decoder_(geometry_, CQ_MAX_DEFECTS),
        rng_(seed * 0x2545f4914f6cdd1dull + 5), context_(new VerilatedContext) {
    std::vector<const char*> argv;
    argv.push_back("tb_engine");
    for (const std::string& arg : options_.args) argv.push_back(arg.c_str());
    context_->commandArgs(static_cast<int>(argv.size()), argv.data());
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->errorLimit(1000000);
    dut_.reset(new Vcq_cluster_engine(context_.get(), "engine"));
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->desc_valid = 0;
    dut_->def_valid = 0;
    dut_->res_ready = 0;
    dut_->art_ready = 0;
    dut_->eval();
  }
  ~EngineBench() { dut_->final(); }

  const cq::Geometry& geometry() const { return geometry_; }
  const cq::Decoder& decoder() const { return decoder_; }
  const cq::WindowResult& last_expect() const { return jobs_.back().expect; }
  cq::Rng& rng() { return rng_; }
  bool failed() const { return failures_ > 0; }

  void add(const std::string& kind, const cq::WindowDesc& desc, const std::vector<cq::Defect>& defects) {
    Job job;
    job.kind = kind;
    job.desc = desc;
    job.defects = defects;
    job.expect = decoder_.decode_window(desc, defects);
    job.seq = static_cast<uint16_t>(rng_.next());
    job.index = static_cast<uint16_t>(rng_.next());
    job.last = rng_.chance(0.5);
    jobs_.push_back(job);
  }

  void add_logged(const cq::WindowLog& window, const std::string& kind) {
    Job job;
    job.kind = kind;
    job.desc = window.desc;
    job.defects = window.defects;
    job.expect = decoder_.decode_window(window.desc, window.defects);
    job.seq = static_cast<uint16_t>(window.seq);
    job.index = static_cast<uint16_t>(window.is_b ? 2 * window.k + 1 : 2 * window.k);
    job.last = rng_.chance(0.5);
    if (!same_result(job.expect, window.result)) fail("model: decode_window differs from the stream log (" + kind + ")");
    jobs_.push_back(job);
  }

  void reset(int cycles) {
    for (int c = 0; c < cycles; ++c) {
      dut_->rst_n = 0;
      dut_->desc_valid = rng_.chance(0.5);
      dut_->def_valid = rng_.chance(0.5);
      tick();
    }
    dut_->rst_n = 1;
  }

  bool run(double ready_probability);
  void enforce_budget() { enforce_budget_ = true; }
  void report(const std::string& name) const;
  void fail(const std::string& message) {
    ++failures_;
    if (messages_ < 12) {
      std::printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
      ++messages_;
    }
  }

 private:
  static bool same_result(const cq::WindowResult& a, const cq::WindowResult& b) {
    return a.frame == b.frame && a.flip == b.flip && a.reason == b.reason && a.art_below == b.art_below &&
           a.art_above == b.art_above;
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void drive_descriptor(const Job& job) {
    dut_->desc_type = job.desc.is_b ? 1 : 0;
    dut_->desc_seq = job.seq;
    dut_->desc_index = job.index;
    dut_->desc_rounds = job.desc.rounds;
    dut_->desc_open_below = job.desc.open_below;
    dut_->desc_open_above = job.desc.open_above;
    dut_->desc_core_first = job.desc.core_first;
    dut_->desc_core_last = job.desc.core_last;
    dut_->desc_ws = job.desc.ws;
    dut_->desc_wt = job.desc.wt;
    dut_->desc_last = job.last;
    dut_->desc_reason = job.desc.reason_in;
  }

  std::string describe(const Job& job, size_t n) const {
    std::ostringstream text;
    text << "window " << n << " (" << job.kind << ", " << (job.desc.is_b ? "B" : "A") << ", rounds " << job.desc.rounds
         << ", core " << job.desc.core_first << ".." << job.desc.core_last << ", open " << job.desc.open_below
         << job.desc.open_above << ", weights " << job.desc.ws << "/" << job.desc.wt << ", reason_in "
         << int(job.desc.reason_in) << ", " << job.defects.size() << " defects)";
    return text.str();
  }

  void check_result(size_t n);
  void check_art(size_t n);

  Options options_;
  cq::Geometry geometry_;
  cq::Decoder decoder_;
  cq::Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcq_cluster_engine> dut_;
  uint64_t cycle_ = 0;
  int failures_ = 0, messages_ = 0;
  std::vector<Job> jobs_;
  std::vector<uint64_t> start_, finish_, load_wait_;
  std::map<std::string, KindStats> stats_;
  int over_budget_ = 0;
  bool enforce_budget_ = false;
};

void EngineBench::check_result(size_t n) {
  const Job& job = jobs_[n];
  std::vector<uint8_t> frame = get_bits(dut_->res_frame, geometry_.num_qubits);
  std::ostringstream text;
  if (dut_->res_seq != job.seq) text << " res_seq " << dut_->res_seq << " expected " << job.seq << ";";
  if (dut_->res_index != job.index) text << " res_index " << dut_->res_index << " expected " << job.index << ";";
  if (dut_->res_type != (job.desc.is_b ? 1 : 0)) text << " res_type " << int(dut_->res_type) << ";";
  if (dut_->res_last != job.last) text << " res_last " << int(dut_->res_last) << ";";
  if (dut_->res_reason != job.expect.reason) {
    text << " res_reason " << int(dut_->res_reason) << " expected " << int(job.expect.reason) << ";";
  }
  if (dut_->res_flip != job.expect.flip) text << " res_flip " << int(dut_->res_flip) << " expected " << job.expect.flip << ";";
  if (frame != job.expect.frame) {
    int differ = 0;
    for (size_t q = 0; q < frame.size(); ++q) differ += frame[q] != job.expect.frame[q];
    text << " res_frame differs in " << differ << " of " << count_ones(job.expect.frame) << " expected bits;";
  }
  if (!text.str().empty()) fail(describe(job, n) + ":" + text.str());
}

void EngineBench::check_art(size_t n) {
  const Job& job = jobs_[n];
  std::ostringstream text;
  if (job.desc.is_b) {
    fail(describe(job, n) + ": art_valid for a B window");
    return;
  }
  if (dut_->art_seq != job.seq) text << " art_seq " << dut_->art_seq << " expected " << job.seq << ";";
  bool invalid = job.expect.reason != 0;
  if (dut_->art_invalid != invalid) text << " art_invalid " << int(dut_->art_invalid) << ";";
  if (!invalid) {
    std::vector<uint8_t> below = get_bits(dut_->art_below, geometry_.num_stabs);
    std::vector<uint8_t> above = get_bits(dut_->art_above, geometry_.num_stabs);
    if (below != job.expect.art_below) {
      text << " art_below has " << count_ones(below) << " bits, expected " << count_ones(job.expect.art_below) << ";";
    }
    if (above != job.expect.art_above) {
      text << " art_above has " << count_ones(above) << " bits, expected " << count_ones(job.expect.art_above) << ";";
    }
  }
  if (!text.str().empty()) fail(describe(job, n) + ":" + text.str());
}

bool EngineBench::run(double ready_probability) {
  size_t next_desc = 0, next_result = 0, next_art = 0;
  size_t defect_pos = 0;
  bool desc_presented = false, streaming = false, def_presented = false;
  size_t streaming_job = 0;
  std::vector<size_t> art_jobs;  // A windows in order
  for (size_t n = 0; n < jobs_.size(); ++n) {
    if (!jobs_[n].desc.is_b) art_jobs.push_back(n);
  }
  start_.assign(jobs_.size(), 0);
  finish_.assign(jobs_.size(), 0);
  load_wait_.assign(jobs_.size(), 0);
  peel_events = PeelEvents();
  peel_events.cycle = &cycle_;
  uint64_t idle = 0;
  int res_stall = 0;

  while (next_result < jobs_.size() || next_art < art_jobs.size()) {
    // Descriptor
    if (!desc_presented && !streaming && next_desc < jobs_.size()) desc_presented = true;
    dut_->desc_valid = desc_presented;
    if (desc_presented) drive_descriptor(jobs_[next_desc]);

    // Defect stream
    if (streaming && !def_presented && !rng_.chance(0.15)) def_presented = true;
    dut_->def_valid = def_presented;
    if (streaming && !def_presented) ++load_wait_[streaming_job];
    if (def_presented) {
      const Job& job = jobs_[streaming_job];
      bool end = defect_pos >= job.defects.size() || job.desc.reason_in != 0;
      dut_->def_end = end;
      dut_->def_round = end ? rng_.below(job.desc.rounds) : job.defects[defect_pos].round;
      dut_->def_stab = end ? rng_.below(geometry_.num_stabs) : job.defects[defect_pos].stab;
    }

    // Result sinks, with occasional long stalls
    if (res_stall > 0) {
      --res_stall;
    } else if (rng_.chance(0.002)) {
      res_stall = 1 + rng_.below(400);
    }
    dut_->res_ready = res_stall == 0 && rng_.chance(ready_probability);
    dut_->art_ready = rng_.chance(ready_probability);

    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);

    bool progress = false;
    if (dut_->desc_valid && dut_->desc_ready) {
      start_[next_desc] = cycle_;
      streaming = true;
      streaming_job = next_desc;
      defect_pos = 0;
      desc_presented = false;
      ++next_desc;
      progress = true;
    }
    if (def_presented && dut_->def_ready) {
      const Job& job = jobs_[streaming_job];
      bool end = defect_pos >= job.defects.size() || job.desc.reason_in != 0;
      def_presented = false;
      if (end) {
        streaming = false;
      } else {
        ++defect_pos;
      }
      progress = true;
    }
    if (dut_->res_valid && finish_.size() > next_result && finish_[next_result] == 0 && next_result < jobs_.size()) {
      finish_[next_result] = cycle_;
    }
    if (dut_->res_valid && dut_->res_ready) {
      if (next_result >= jobs_.size() || next_result >= next_desc) {
        fail("result without a window");
        return false;
      }
      check_result(next_result);
      if (finish_[next_result] == 0) finish_[next_result] = cycle_;
      ++next_result;
      progress = true;
    }
    if (dut_->art_valid && dut_->art_ready) {
      if (next_art >= art_jobs.size() || art_jobs[next_art] >= next_desc) {
        fail("artificial vectors without an A window");
        return false;
      }
      check_art(art_jobs[next_art]);
      ++next_art;
      progress = true;
    }

    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    if (context_->errorCount() > 0) {
      size_t n = std::min(next_result, jobs_.size() - 1);
      fail("bound checker assertion failed (message above) while on " + describe(jobs_[n], n));
      return false;
    }

    idle = progress ? 0 : idle + 1;
    if (idle > static_cast<uint64_t>(options_.watchdog)) {
      size_t n = std::min(next_result, jobs_.size() - 1);
      fail("watchdog: no handshake for " + std::to_string(options_.watchdog) + " cycles, waiting on " +
           describe(jobs_[n], n) + ", desc_ready " + std::to_string(dut_->desc_ready));
      return false;
    }
    if (failures_ > 40) return false;
  }

  peel_events.cycle = nullptr;
  if (peel_events.dones.size() != peel_events.starts.size()) {
    fail("peeler: " + std::to_string(peel_events.starts.size()) + " starts and " +
         std::to_string(peel_events.dones.size()) + " done pulses");
  }

  // Cycles from descriptor to result, with the model's operation counts, and
  // each part against its budget
  size_t peel = 0;
  for (size_t n = 0; n < jobs_.size(); ++n) {
    const Job& job = jobs_[n];
    KindStats& stats = stats_[job.kind];
    long cycles = static_cast<long>(finish_[n] - start_[n]);
    ++stats.windows;
    stats.cycles += cycles;
    stats.max_cycles = std::max(stats.max_cycles, cycles);
    stats.defects += job.expect.counts.defects;
    stats.growth += job.expect.counts.growth_rounds;
    stats.visits += job.expect.counts.frontier_visits;
    stats.newly_full += job.expect.counts.newly_full;
    stats.nodes += job.expect.counts.cluster_nodes;

    // The peel of this window starts after its descriptor and ends before its result
    while (peel < peel_events.starts.size() && peel_events.starts[peel] < start_[n]) ++peel;
    if (peel >= peel_events.starts.size() || peel >= peel_events.dones.size() ||
        peel_events.starts[peel] > finish_[n]) {
      if (job.expect.decoded && job.expect.counts.cluster_nodes > 0) fail(describe(job, n) + ": no peel seen");
      continue;
    }
    uint64_t peel_start = peel_events.starts[peel], peel_done = peel_events.dones[peel];
    ++peel;
    double engine_cycles = static_cast<double>(peel_start - start_[n] - load_wait_[n]);
    double peel_cycles = static_cast<double>(peel_done - peel_start);
    double engine_budget = budget_of(kEngineBudget, job.expect.counts);
    double peel_budget = budget_of(kPeelerBudget, job.expect.counts);
    if (options_.window_counts) {
      const cq::WindowCounts& c = job.expect.counts;
      std::printf("window counts: peel %zu seq %u defects %d rounds %d visits %d full %d nodes %d engine %.0f peeler %.0f\n",
                  peel - 1, static_cast<unsigned>(job.seq), c.defects, c.growth_rounds, c.frontier_visits,
                  c.newly_full, c.cluster_nodes, engine_cycles, peel_cycles);
    }
    ++stats.peeled;
    stats.engine_cycles += engine_cycles;
    stats.peel_cycles += peel_cycles;
    stats.engine_ratio = std::max(stats.engine_ratio, engine_cycles / std::max(1.0, engine_budget));
    stats.peel_ratio = std::max(stats.peel_ratio, peel_cycles / std::max(1.0, peel_budget));
    for (int part = 0; part < 2; ++part) {
      double measured = part == 0 ? engine_cycles : peel_cycles;
      double budget = part == 0 ? engine_budget : peel_budget;
      if (measured <= budget) continue;
      const cq::WindowCounts& c = job.expect.counts;
      std::ostringstream text;
      text << describe(job, n) << ": " << (part == 0 ? kEngineBudget.part : kPeelerBudget.part) << " took "
           << measured << " cycles, budget " << budget << " (defects " << c.defects << ", growth rounds "
           << c.growth_rounds << ", frontier visits " << c.frontier_visits << ", newly full " << c.newly_full
           << ", cluster nodes " << c.cluster_nodes << ")";
      ++over_budget_;
      if (enforce_budget_) fail(text.str());
    }
  }
  return !failed();
}

void EngineBench::report(const std::string& name) const {
  std::printf("  %-16s %7s %9s %9s %8s %8s %9s %9s %9s %7s %9s %9s %7s %7s\n", name.c_str(), "windows", "cycles",
              "max", "defects", "growth", "visits", "full", "nodes", "peeled", "engine", "peeler", "eng/b", "peel/b");
  for (const auto& entry : stats_) {
    const KindStats& s = entry.second;
    double n = s.windows > 0 ? s.windows : 1;
    double peeled = s.peeled > 0 ? s.peeled : 1;
    std::printf("  %-16s %7d %9.0f %9ld %8.1f %8.1f %9.1f %9.1f %9.1f %7d %9.0f %9.0f %7.2f %7.2f\n",
                entry.first.c_str(), s.windows, s.cycles / n, s.max_cycles, s.defects / n, s.growth / n, s.visits / n,
                s.newly_full / n, s.nodes / n, s.peeled, s.engine_cycles / peeled, s.peel_cycles / peeled,
                s.engine_ratio, s.peel_ratio);
  }
  std::printf("  %s: %d window parts over the cycle budget%s\n", name.c_str(), over_budget_,
              enforce_budget_ ? "" : ", counted only");
}

// ============================================================================
// Window makers
// ============================================================================
// Descriptor of an A window: k > 0 has a seam below, seam_after rounds above
cq::WindowDesc a_window(int d, bool first, int core_rounds, int seam_after, bool closed_top, int ws, int wt) {
  cq::WindowDesc desc;
  desc.is_b = false;
  int below = first ? 0 : d;
  desc.rounds = below + core_rounds + seam_after;
  desc.open_below = !first;
  desc.open_above = !closed_top;
  desc.core_first = below;
  desc.core_last = below + core_rounds - 1;
  desc.ws = ws;
  desc.wt = wt;
  return desc;
}

cq::WindowDesc b_window(int rounds, int ws, int wt) {
  cq::WindowDesc desc;
  desc.is_b = true;
  desc.rounds = rounds;
  desc.core_first = 0;
  desc.core_last = rounds - 1;
  desc.ws = ws;
  desc.wt = wt;
  return desc;
}

// A window of any legal shape
cq::WindowDesc random_desc(cq::Rng& rng, int d) {
  int ws = 1 + rng.below(4), wt = 1 + rng.below(4);
  if (rng.chance(0.5)) ws = wt = 2;
  switch (rng.below(5)) {
    case 0:  // A_k with both ends open
      return a_window(d, false, d, d, false, ws, wt);
    case 1:  // A_0
      return rng.chance(0.5) ? a_window(d, true, d, d, false, ws, wt)
                             : a_window(d, true, d, 1 + rng.below(d), true, ws, wt);
    case 2: {  // final A_k, closed above
      int core = 1 + rng.below(d);
      int seam = core == d ? rng.below(d + 1) : 0;
      return a_window(d, rng.chance(0.2), core, seam, true, ws, wt);
    }
    case 3:  // A_k with a full seam above that ends the experiment
      return a_window(d, false, d, d, true, ws, wt);
    default:
      return b_window(1 + rng.below(d), ws, wt);
  }
}

std::vector<cq::Defect> random_defects(cq::Rng& rng, const cq::Geometry& geometry, int rounds, double density) {
  std::vector<cq::Defect> defects;
  for (int r = 0; r < rounds; ++r) {
    for (int s = 0; s < geometry.num_stabs; ++s) {
      if (rng.chance(density)) defects.push_back({r, s});
    }
  }
  return defects;
}

void sort_unique(std::vector<cq::Defect>& defects) {
  std::sort(defects.begin(), defects.end(), [](const cq::Defect& a, const cq::Defect& b) {
    return a.round != b.round ? a.round < b.round : a.stab < b.stab;
  });
  // Pairs cancel, as detectors would
  std::vector<cq::Defect> kept;
  for (size_t i = 0; i < defects.size();) {
    size_t j = i;
    while (j < defects.size() && defects[j].round == defects[i].round && defects[j].stab == defects[i].stab) ++j;
    if ((j - i) % 2 == 1) kept.push_back(defects[i]);
    i = j;
  }
  defects.swap(kept);
}

// ============================================================================
// Tests
// ============================================================================
uint64_t seed_of(const Options& options, uint64_t fallback) { return options.seed_given ? options.seed : fallback; }

bool finish_test(EngineBench& bench, const std::string& name, double ready) {
  bench.reset(4);
  bool pass = bench.run(ready);
  bench.report(name);
  return pass;
}

// Windows cut by the model from noisy streams, and the same windows held to
// the cycle budget
bool stream_windows(const Options& options, const std::string& name, bool budget) {
  uint64_t seed = seed_of(options, 3);
  EngineBench bench(options, seed);
  if (budget) bench.enforce_budget();
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  const double rates[] = {0.005, 0.01, 0.02};
  const int lengths[] = {5 * d + 3, 3 * d + 1, 2 * d, 4 * d + d / 2, d + 1, 6 * d};
  int e = 0;
  for (double p : rates) {
    std::vector<cq::SynBeat> beats;
    std::vector<std::pair<int, int>> weights;
    for (int length : lengths) {
      cq::NoisyExperiment experiment = cq::make_noisy_experiment(geometry, length, p, p, seed * 1000 + e);
      beats.insert(beats.end(), experiment.beats.begin(), experiment.beats.end());
      weights.emplace_back(e % 3 == 0 ? 2 : 1 + e % 4, e % 3 == 0 ? 2 : 1 + (e / 2) % 4);
      ++e;
    }
    std::vector<cq::WindowLog> log;
    cq::decode_stream(geometry, beats, weights, CQ_MAX_DEFECTS, &log);
    for (const cq::WindowLog& window : log) {
      std::string kind;
      if (window.desc.is_b) {
        kind = window.desc.rounds == 1 ? "B one round" : "B";
      } else if (!window.desc.open_below) {
        kind = "A_0";
      } else if (!window.desc.open_above) {
        kind = "A final";
      } else {
        kind = "A open";
      }
      char rate_text[16];
      std::snprintf(rate_text, sizeof(rate_text), " %.1f%%", p * 100);
      bench.add_logged(window, kind + rate_text);
    }
  }
  return finish_test(bench, name, 0.8);
}

bool test_stream(const Options& options) { return stream_windows(options, "stream", false); }

bool test_budget(const Options& options) { return stream_windows(options, "budget", true); }

// Random windows of every shape at 0.5 % to 2 % defect density
bool test_random(const Options& options) {
  uint64_t seed = seed_of(options, 5);
  EngineBench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  int windows = options.windows > 0 ? options.windows : (d > 9 ? 60 : 200);
  for (int n = 0; n < windows; ++n) {
    cq::WindowDesc desc = random_desc(rng, d);
    double density = 0.005 + 0.015 * rng.uniform();
    std::vector<cq::Defect> defects = random_defects(rng, geometry, desc.rounds, density);
    bench.add(desc.is_b ? "random B" : "random A", desc, defects);
  }
  return finish_test(bench, "random", 0.7);
}

// B windows with artificial defects, one-round seams included
bool test_seams(const Options& options) {
  uint64_t seed = seed_of(options, 7);
  EngineBench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  for (int n = 0; n < 40; ++n) {
    int rounds = n % 4 == 0 ? 1 : 1 + rng.below(d);
    cq::WindowDesc desc = b_window(rounds, 1 + rng.below(4), 1 + rng.below(4));
    std::vector<cq::Defect> defects = random_defects(rng, geometry, rounds, 0.01);
    // Artificial defects on the first and last round
    for (int s = 0; s < geometry.num_stabs; ++s) {
      if (rng.chance(0.04)) defects.push_back({0, s});
      if (rng.chance(0.04)) defects.push_back({rounds - 1, s});
    }
    sort_unique(defects);
    bench.add(rounds == 1 ? "B one round" : "B artificial", desc, defects);
  }
  return finish_test(bench, "seams", 0.8);
}

// Stars and long chains (DR-11)
bool test_shapes(const Options& options) {
  uint64_t seed = seed_of(options, 11);
  EngineBench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  int stabs = geometry.num_stabs;

  // Stars: a centre and its neighbours in space and time
  for (int n = 0; n < 12; ++n) {
    cq::WindowDesc desc = n % 3 == 2 ? b_window(d, 2, 2) : a_window(d, n % 3 == 0, d, d, n % 2 == 1, 1 + n % 4, 2);
    int round = 1 + rng.below(desc.rounds - 2);
    int centre = rng.below(stabs);
    std::vector<cq::Defect> defects;
    if (n % 2 == 0) defects.push_back({round, centre});
    for (int dir = 0; dir < 4; ++dir) {
      int neighbour = geometry.nbr(centre, dir);
      if (neighbour >= 0) {
        defects.push_back({round, neighbour});
        int second = geometry.nbr(neighbour, dir);
        if (second >= 0 && n % 4 == 1) defects.push_back({round, second});
      }
    }
    defects.push_back({round - 1, centre});
    defects.push_back({round + 1, centre});
    if (n % 4 == 3) {
      if (round >= 2) defects.push_back({round - 2, centre});
      if (round + 2 < desc.rounds) defects.push_back({round + 2, centre});
    }
    sort_unique(defects);
    bench.add("star", desc, defects);
  }

  // Spatial chains: every stabilizer along a diagonal, and every other one
  for (int n = 0; n < 8; ++n) {
    cq::WindowDesc desc = a_window(d, false, d, d, n % 2 == 1, 2, 1 + n % 4);
    int round = rng.below(desc.rounds);
    int s = rng.below(stabs);
    int dir = rng.below(4);
    std::vector<cq::Defect> defects;
    int step = 0;
    while (s >= 0) {
      if (n < 4 || step % 2 == 0) defects.push_back({round, s});
      s = geometry.nbr(s, dir);
      ++step;
    }
    sort_unique(defects);
    bench.add("spatial chain", desc, defects);
  }

  // Time chains through the whole window, and far pairs
  for (int n = 0; n < 8; ++n) {
    cq::WindowDesc desc = n % 4 == 3 ? b_window(d, 2, 2) : a_window(d, n % 4 == 0, d, d, n % 2 == 1, 2, 2);
    int s = rng.below(stabs);
    std::vector<cq::Defect> defects;
    if (n < 4) {
      for (int r = 0; r < desc.rounds; r += 1 + n % 2) defects.push_back({r, s});
    } else {
      defects.push_back({0, s});
      defects.push_back({desc.rounds - 1, stabs - 1 - s});
    }
    sort_unique(defects);
    bench.add(n < 4 ? "time chain" : "far pair", desc, defects);
  }

  // Single defects on every corner and time edge
  for (int n = 0; n < 8; ++n) {
    cq::WindowDesc desc = random_desc(rng, d);
    std::vector<cq::Defect> defects = {{n % 2 ? desc.rounds - 1 : 0, n < 4 ? 0 : stabs - 1}};
    bench.add("single", desc, defects);
  }
  return finish_test(bench, "shapes", 0.8);
}

// Overflow and windows sent with reasons
bool test_limits(const Options& options) {
  uint64_t seed = seed_of(options, 13);
  EngineBench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  int nodes = 3 * d * geometry.num_stabs;

  // Exactly at the limit and one past it, where the window allows
  for (int extra = 0; extra <= 1; ++extra) {
    int want = CQ_MAX_DEFECTS + extra;
    if (want > nodes) continue;
    cq::WindowDesc desc = a_window(d, false, d, d, false, 2, 2);
    std::vector<cq::Defect> defects;
    std::vector<int> pick(nodes);
    for (int i = 0; i < nodes; ++i) pick[i] = i;
    for (int i = 0; i < want; ++i) std::swap(pick[i], pick[i + rng.below(nodes - i)]);
    for (int i = 0; i < want; ++i) defects.push_back({pick[i] / geometry.num_stabs, pick[i] % geometry.num_stabs});
    sort_unique(defects);
    bench.add(extra ? "overflow" : "at limit", desc, defects);
  }

  // Reasons from the dispatcher, with and without defects behind them
  const uint8_t reasons[] = {cq::R_BANK, cq::R_PROTOCOL, cq::R_NEIGHBOUR, cq::R_BANK | cq::R_PROTOCOL};
  for (int n = 0; n < 8; ++n) {
    cq::WindowDesc desc = random_desc(rng, d);
    desc.reason_in = reasons[n % 4];
    if (desc.is_b && (desc.reason_in & cq::R_PROTOCOL)) desc.reason_in = cq::R_NEIGHBOUR;
    bench.add("reason in", desc, random_defects(rng, geometry, desc.rounds, 0.01));
  }
  // A clean window after each, to show nothing is left behind
  for (int n = 0; n < 4; ++n) {
    cq::WindowDesc desc = random_desc(rng, d);
    bench.add("after limit", desc, random_defects(rng, geometry, desc.rounds, 0.01));
  }
  return finish_test(bench, "limits", 0.8);
}

// More than 256 windows on one engine, with dense windows ahead of tag reuse and
// undecoded windows in between (DR-04, DR-05, RV-01)
bool test_tags(const Options& options) {
  uint64_t seed = seed_of(options, 17);
  EngineBench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  int total = options.windows > 0 ? options.windows : 600;
  int stabs = geometry.num_stabs;
  int nodes = 3 * d * stabs;
  for (int n = 0; n < total; ++n) {
    cq::WindowDesc desc;
    std::vector<cq::Defect> defects;
    int phase = n % 255;
    if (phase == 0 || phase == 100) {
      // Dense window, whose table entries must be gone when its tag comes back
      desc = a_window(d, false, d, d, false, 2, 2);
      defects = random_defects(rng, geometry, desc.rounds, std::min(0.08, (CQ_MAX_DEFECTS - 8) / double(nodes)));
      bench.add("dense", desc, defects);
    } else if (phase == 1 || phase == 101 || phase == 254) {
      desc = a_window(d, false, d, d, false, 2, 2);
      defects = random_defects(rng, geometry, desc.rounds, 0.004);
      bench.add("after tag wrap", desc, defects);
    } else {
      // Small windows whose defects sweep through the node table
      desc = rng.chance(0.5) ? a_window(d, false, d, d, rng.chance(0.5), 2, 2) : b_window(1 + rng.below(d), 2, 2);
      int window_nodes = desc.rounds * stabs;
      int start = static_cast<int>((static_cast<long>(n) * 37 * stabs / 10) % window_nodes);
      for (int k = 0; k < 3; ++k) {
        int node = (start + k * (1 + rng.below(3))) % window_nodes;
        defects.push_back({node / stabs, node % stabs});
      }
      sort_unique(defects);
      // Undecoded windows in between take no tag and run no scrub (RV-01)
      if (n % 7 == 3) {
        desc.reason_in = desc.is_b ? cq::R_NEIGHBOUR : cq::R_BANK;
        bench.add("sent with a reason", desc, defects);
      } else {
        bench.add("sweep", desc, defects);
      }
    }
  }
  return finish_test(bench, "tags", 0.9);
}

// Stabilizers with an even corner row and no boundary edge, on every other
// round: no two are joined by an edge, so every defect grows alone until one
// round fuses all of them (R2-3)
std::vector<int> isolated_lattice(const cq::Geometry& geometry) {
  std::vector<int> lattice;
  for (int s = 0; s < geometry.num_stabs; ++s) {
    bool interior = geometry.corner_i(s) % 2 == 0;
    for (int dir = 0; dir < 4; ++dir) interior = interior && geometry.kind(s, dir) == cq::EDGE_NODE;
    if (interior) lattice.push_back(s);
  }
  return lattice;
}

std::vector<cq::Defect> isolated_defects(const cq::Geometry& geometry, int first_round, int count) {
  std::vector<int> lattice = isolated_lattice(geometry);
  std::vector<cq::Defect> defects;
  for (int r = first_round; static_cast<int>(defects.size()) < count; r += 2) {
    for (int s : lattice) {
      if (static_cast<int>(defects.size()) == count) break;
      defects.push_back({r, s});
    }
  }
  return defects;
}

bool adjacent_pair(const cq::Geometry& geometry, const std::vector<cq::Defect>& defects) {
  std::vector<std::vector<uint8_t>> taken;
  for (const cq::Defect& defect : defects) {
    if (defect.round >= static_cast<int>(taken.size())) taken.resize(defect.round + 2, std::vector<uint8_t>(geometry.num_stabs, 0));
    taken[defect.round][defect.stab] = 1;
  }
  for (const cq::Defect& defect : defects) {
    if (taken[defect.round + 1][defect.stab]) return true;
    for (int dir = 0; dir < 4; ++dir) {
      int neighbour = geometry.nbr(defect.stab, dir);
      if (neighbour >= 0 && taken[defect.round][neighbour]) return true;
    }
  }
  return false;
}

// Hundreds of isolated defects, up to the defect limit (R2-3)
bool test_isolated_many(const Options& options) {
  uint64_t seed = seed_of(options, 19);
  EngineBench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;

  // Lattice capacity of an open A window, odd rounds 1 to 3D-2
  int per_round = static_cast<int>(isolated_lattice(geometry).size());
  int fit = per_round * ((3 * d - 1) / 2);
  int limit = std::min(fit, CQ_MAX_DEFECTS);

  struct Shape {
    const char* kind;
    int count, first_round, ws, wt;
  };
  const Shape shapes[] = {
      {"isolated", 342, 2 * d / 3, 2, 2},
      {"isolated", 384, d, 2, 2},
      {"isolated odd", 343, d + 1, 1, 1},
      {"isolated", 342, d - 3, 1, 4},
      {"isolated near limit", limit - 4, 1, 2, 2},
      {"isolated at limit", limit, 1, 2, 2},
      {"isolated at limit", limit, 1, 4, 1},
  };
  int most = 0;
  for (const Shape& shape : shapes) {
    int count = std::min(shape.count, limit);
    int rounds_used = (count + per_round - 1) / per_round;
    int first = std::max(1, std::min(shape.first_round, 3 * d - 2 - 2 * (rounds_used - 1)));
    cq::WindowDesc desc = a_window(d, false, d, d, false, shape.ws, shape.wt);
    std::vector<cq::Defect> defects = isolated_defects(geometry, first, count);
    if (adjacent_pair(geometry, defects) || defects.back().round >= desc.rounds) {
      bench.fail(std::string("testbench: the ") + shape.kind + " pattern is not isolated inside the window");
      return false;
    }
    bench.add(shape.kind, desc, defects);
    const cq::WindowResult& expect = bench.last_expect();
    if (expect.reason != 0) {
      bench.fail(std::string("model: ") + shape.kind + " window of " + std::to_string(count) + " defects is invalid");
    }
    most = std::max(most, count);
  }
  std::printf("  isolated_many: %d isolated defects per round, up to %d in one window\n", per_round, most);
  if (d == 17 && (most < 342 || limit < CQ_MAX_DEFECTS - 8)) bench.fail("testbench: fewer isolated defects than planned");
  return finish_test(bench, "isolated_many", 0.8);
}

// ============================================================================
// Boundary roots (RV-11)
// ============================================================================
// Boundary edges among a window's emitted edges. Each is the parent edge of a
// tree root that started at its cluster's lowest boundary edge.
struct RootEdges {
  int count = 0;
  bool time = false, on_defect = false;
};

RootEdges root_edges(const cq::Geometry& geometry, const cq::WindowDesc& desc, const std::vector<cq::Defect>& defects,
                     const cq::WindowResult& result) {
  RootEdges found;
  for (const cq::EdgeRef& edge : result.emitted) {
    bool time = edge.dir >= 4;
    bool below = edge.dir == cq::PREV && edge.round == 0;
    bool above = edge.dir == cq::NEXT && edge.round == desc.rounds - 1;
    bool boundary = time ? below || above : geometry.kind(edge.stab, edge.dir) == cq::EDGE_BOUNDARY;
    if (!boundary) continue;
    ++found.count;
    found.time = time;
    found.on_defect = std::any_of(defects.begin(), defects.end(), [&edge](const cq::Defect& defect) {
      return defect.round == edge.round && defect.stab == edge.stab;
    });
  }
  return found;
}

// Clusters whose first defect is its own root and that touched a spatial or a
// time boundary, at the defect's node or at a node the cluster took in. One
// such defect follows a larger cluster of the same window, and one cluster
// holds three defects (RV-11).
bool test_boundary_roots(const Options& options) {
  uint64_t seed = seed_of(options, 23);
  EngineBench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  int stabs = geometry.num_stabs;
  cq::Rng& rng = bench.rng();

  // Stabilizers with a spatial boundary edge, those without, and those of the
  // latter with a neighbour of the former
  std::vector<bool> on_edge(stabs, false);
  for (int s = 0; s < stabs; ++s) {
    for (int dir = 0; dir < 4; ++dir) on_edge[s] = on_edge[s] || geometry.kind(s, dir) == cq::EDGE_BOUNDARY;
  }
  std::vector<int> edge_stabs, inner_stabs, near_stabs;
  for (int s = 0; s < stabs; ++s) {
    if (on_edge[s]) {
      edge_stabs.push_back(s);
      continue;
    }
    inner_stabs.push_back(s);
    for (int dir = 0; dir < 4; ++dir) {
      int neighbour = geometry.nbr(s, dir);
      if (neighbour >= 0 && on_edge[neighbour]) {
        near_stabs.push_back(s);
        break;
      }
    }
  }
  auto pick = [&rng](const std::vector<int>& list) { return list[rng.below(static_cast<int>(list.size()))]; };

  // Two stabilizers without a boundary edge, joined by an edge to the next row
  int pair_first = -1, pair_second = -1;
  for (int s : inner_stabs) {
    for (int dir : {cq::SW, cq::SE}) {
      int neighbour = geometry.nbr(s, dir);
      if (pair_first < 0 && neighbour >= 0 && !on_edge[neighbour]) {
        pair_first = s;
        pair_second = neighbour;
      }
    }
  }
  if (near_stabs.empty() || pair_first < 0) {
    bench.fail("testbench: no stabilizer next to the boundary, or no pair of inner stabilizers");
    return false;
  }

  int counts[2][2] = {{0, 0}, {0, 0}};
  auto add = [&](const char* kind, const cq::WindowDesc& desc, std::vector<cq::Defect> defects, int time,
                 int on_defect) {
    sort_unique(defects);
    bench.add(kind, desc, defects);
    const cq::WindowResult& expect = bench.last_expect();
    RootEdges found = root_edges(geometry, desc, defects, expect);
    bool ok = expect.reason == 0 && found.count == 1 && (time < 0 || found.time == (time == 1)) &&
              (on_defect < 0 || found.on_defect == (on_defect == 1));
    if (!ok) {
      bench.fail(std::string("testbench plan: ") + kind + " window has reasons " + std::to_string(expect.reason) +
                 " and " + std::to_string(found.count) + " emitted boundary edges" +
                 (found.count ? std::string(found.time ? ", time" : ", spatial") +
                                    (found.on_defect ? " at a defect" : " at a node taken in")
                              : std::string()));
    }
    if (found.count == 1) ++counts[found.time][found.on_defect];
  };

  // Window shapes, each with its open ends
  const cq::WindowDesc shapes[] = {
      a_window(d, false, d, d, false, 2, 2),  // both ends open
      a_window(d, true, d, d, false, 2, 2),   // A_0, open above
      a_window(d, false, d, d, true, 2, 2),   // final, open below
      b_window(d, 2, 2),
  };
  for (const cq::WindowDesc& shape : shapes) {
    cq::WindowDesc desc = shape;
    int middle = desc.rounds / 2;

    // Spatial boundary at the defect's own node, then at a node taken in
    for (int w = 1; w <= 3; ++w) {
      desc.ws = desc.wt = w;
      add("own node, space", desc, {{middle, pick(edge_stabs)}}, 0, 1);
    }
    desc.ws = 1;
    desc.wt = 4;
    add("taken node, space", desc, {{middle, pick(near_stabs)}}, 0, 0);
    add("taken node, space", desc, {{middle + 1, near_stabs.front()}}, 0, 0);

    // Time boundary at the defect's own node, then one round inside
    desc.ws = 4;
    desc.wt = 1;
    if (desc.open_below) {
      add("own node, time", desc, {{0, pick(inner_stabs)}}, 1, 1);
      add("taken node, time", desc, {{1, pick(inner_stabs)}}, 1, 0);
    }
    if (desc.open_above) {
      add("own node, time", desc, {{desc.rounds - 1, pick(inner_stabs)}}, 1, 1);
      add("taken node, time", desc, {{desc.rounds - 2, pick(inner_stabs)}}, 1, 0);
    }

    // A column of even length and no boundary, whose tree may still be
    // searched when the boundary defect after it is tested
    desc.ws = desc.wt = 2;
    std::vector<cq::Defect> defects;
    int first_round = desc.rounds > d ? 1 : 0;
    int column = std::max(2, std::min(6, desc.rounds - 8) / 2 * 2);
    int column_stab = pick(inner_stabs);
    for (int r = 0; r < column; ++r) defects.push_back({first_round + r, column_stab});
    defects.push_back({desc.rounds - 1 - (desc.open_above ? 2 : 0), pick(edge_stabs)});
    add("behind a cluster", desc, defects, 0, 1);

    // A pair joined in the first growth round with its root at its first
    // defect, and a third defect that joins it in the third round as the
    // smaller cluster
    desc.ws = 1;
    desc.wt = 2;
    add("three defects", desc, {{middle - 1, pair_first}, {middle - 1, pair_second}, {middle, pair_second}}, -1, -1);
  }

  std::printf("  boundary_roots: trees started at a spatial boundary edge, own node %d, node taken in %d; at a time "
              "boundary edge, own node %d, node taken in %d\n",
              counts[0][1], counts[0][0], counts[1][1], counts[1][0]);
  return finish_test(bench, "boundary_roots", 0.8);
}

struct TestEntry {
  std::string name;
  bool (*function)(const Options&);
};

const std::vector<TestEntry>& tests() {
  static const std::vector<TestEntry> list = {
      {"stream", test_stream}, {"random", test_random}, {"seams", test_seams},
      {"shapes", test_shapes}, {"limits", test_limits}, {"tags", test_tags},
      {"isolated_many", test_isolated_many}, {"boundary_roots", test_boundary_roots},
      {"budget", test_budget},
  };
  return list;
}

bool starts_with(const std::string& text, const std::string& prefix) {
  return text.compare(0, prefix.size(), prefix) == 0;
}

}  // namespace

// ============================================================================
// Command line
// ============================================================================
int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    std::string body = starts_with(arg, "+") ? arg.substr(1) : (starts_with(arg, "--") ? arg.substr(2) : arg);
    if (starts_with(arg, "+verilator+")) {
      options.args.push_back(arg);
    } else if (starts_with(body, "test=")) {
      options.test = body.substr(5);
    } else if (starts_with(body, "seed=")) {
      options.seed = std::strtoull(body.c_str() + 5, nullptr, 0);
      options.seed_given = true;
    } else if (starts_with(body, "windows=")) {
      options.windows = std::atoi(body.c_str() + 8);
    } else if (starts_with(body, "watchdog=")) {
      options.watchdog = std::atol(body.c_str() + 9);
    } else if (body == "verbose") {
      options.verbose = 1;
    } else if (body == "window_counts") {
      // Model counts and cycles of every peeled window, beside the engine
      // checker's own counts
      options.window_counts = true;
      options.args.push_back("+engine_budget");
    } else if (starts_with(body, "cases=")) {
      // The top-level case files have no meaning for the engine slice
    } else if (!starts_with(arg, "+") && !starts_with(arg, "-")) {
      options.test = arg;
    } else {
      std::printf("unknown argument %s\n", arg.c_str());
      return 2;
    }
  }

  std::printf("engine build D=%d CHECK_TYPE=%d MAX_DEFECTS=%d\n", CQ_D, CQ_CHECK_TYPE, CQ_MAX_DEFECTS);
  int passed = 0, failed = 0;
  for (const TestEntry& entry : tests()) {
    // The budget test is run on its own
    bool listed = ("," + options.test + ",").find("," + entry.name + ",") != std::string::npos;
    bool wanted = (options.test == "all" && entry.name != "budget") || listed;
    if (!wanted) continue;
    auto begin = std::chrono::steady_clock::now();
    std::printf("%s: start\n", entry.name.c_str());
    std::fflush(stdout);
    bool ok = entry.function(options);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::string seed = options.seed_given ? std::to_string(options.seed) : std::string("default");
    std::printf("%s engine_%s (seed %s, %.1f s)\n", ok ? "PASS" : "FAIL", entry.name.c_str(), seed.c_str(), seconds);
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  if (passed + failed == 0) std::printf("no test matches %s\n", options.test.c_str()), failed = 1;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

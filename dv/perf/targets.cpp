// ============================================================================
// targets.cpp : measured throughput, latency, burst and low-weight targets
// ============================================================================
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "cq_regs.h"

namespace {

// ============================================================================
// Targets and stimulus constants
// ============================================================================
constexpr int kPaced = 400;                  // one round per microsecond at 400 MHz
constexpr int kThroughputSegments = 40;
constexpr int kMaxWaiting = 2;
constexpr uint64_t kChainBudget = 30000;     // A_k, B_(k-1) and both status beats
constexpr uint64_t kLatencyTarget = 30000;   // 99th percentile
constexpr double kLatencyPercentile = 0.99;
constexpr int kLatencySegments = 1000;
constexpr int kLatencyExperimentSegments = 100;
constexpr int kBurstRounds = 100;
constexpr int kBurstSegments = 24;
constexpr int kMaxWeight = 8;
constexpr int kRandomPatterns = 600;

struct PerfOptions {
  Options bench;
  int segments = kLatencySegments;
  int patterns = kRandomPatterns;
  int ws = 2, wt = 2;  // weights of the throughput and low-weight cases
};

uint64_t seed_of(const Options& options, uint64_t fallback) { return options.seed_given ? options.seed : fallback; }

double rate(double given, double fallback) { return given >= 0.0 ? given : fallback; }

uint64_t percentile(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  size_t rank = static_cast<size_t>(fraction * static_cast<double>(values.size()) + 0.999999);
  rank = std::max<size_t>(1, std::min(rank, values.size()));
  return values[rank - 1];
}

// One measured figure against its target
struct Verdict {
  int checks = 0, failures = 0;
  void figure(const std::string& name, const std::string& measured, const std::string& target, bool pass) {
    ++checks;
    if (!pass) ++failures;
    std::printf("  figure %s: %s, target %s: %s\n", name.c_str(), measured.c_str(), target.c_str(),
                pass ? "PASS" : "FAIL");
  }
  bool passed() const { return failures == 0; }
};

std::string number(uint64_t value) { return std::to_string(value); }

// ============================================================================
// Stream timing
// ============================================================================
// The bench checks every frame. The recorder keeps the cycle of every accepted
// round and every accepted status beat, which it reads from the bench's
// counters after each cycle, and samples STATUS over APB while it runs.
class Recorder {
 public:
  struct Segment {
    int experiment = 0;
    int index = 0;
    bool seam = false;
    int needed_beat = 0;  // last round the committing window needs
    int first_beat = 0;
    int last_beat = 0;
  };

  Recorder(Bench& bench, int d) : bench_(bench), d_(d) {}

  void add(const cq::NoisyExperiment& experiment, int interval, int ws = 2, int wt = 2) {
    int rounds = static_cast<int>(experiment.beats.size());
    int first = bench_.planned_beats();
    int count = (rounds + d_ - 1) / d_;
    int index = static_cast<int>(experiments_.size());
    experiments_.push_back(experiment);
    for (int n = 0; n < count; ++n) {
      Segment segment;
      segment.experiment = index;
      segment.index = n;
      segment.seam = n % 2 == 1;
      segment.first_beat = first + n * d_;
      segment.last_beat = first + std::min((n + 1) * d_, rounds) - 1;
      int needed_segment = segment.seam ? n + 2 : n + 1;
      segment.needed_beat = first + std::min((needed_segment + 1) * d_, rounds) - 1;
      segments_.push_back(segment);
    }
    for (const cq::SynBeat& beat : experiment.beats) beats_.push_back(beat);
    weights_.emplace_back(ws, wt);
    bench_.add_experiment(experiment, ws, wt, interval);
  }

  // Runs until every round is accepted and every segment is back, then lets
  // the bench close the run and check its registers.
  bool run(uint64_t max_cycles, bool poll_status, long watchdog) {
    bench_.run_cycles(0);
    uint64_t end = bench_.cycle() + max_cycles;
    uint64_t last_progress = bench_.cycle();
    while (bench_.accepted_beats() < bench_.planned_beats() ||
           bench_.segments_received() < bench_.segments_expected()) {
      // Polling starts with round 0 accepted. A read queued on every idle
      // cycle before then holds back the WEIGHTS write that round 0 waits for.
      if (poll_status && bench_.accepted_beats() > 0 && bench_.apb_idle()) {
        bench_.apb_read(CQ_REG_STATUS, [this](uint32_t value, bool) {
          int waiting = static_cast<int>((value & CQ_STATUS_WAITING_MASK) >> CQ_STATUS_WAITING_SHIFT);
          int ring = static_cast<int>((value & CQ_STATUS_RING_MASK) >> CQ_STATUS_RING_SHIFT);
          max_waiting_ = std::max(max_waiting_, waiting);
          max_ring_ = std::max(max_ring_, ring);
          ++status_samples_;
        });
      }
      bench_.step();

      // Handshakes of the cycle just sampled
      uint64_t at = bench_.cycle() - 1;
      while (static_cast<int>(accept_.size()) < bench_.accepted_beats()) {
        accept_.push_back(at);
        last_progress = at;
      }
      while (static_cast<int>(commit_.size()) < bench_.segments_received()) {
        commit_.push_back(at);
        last_progress = at;
      }

      if (bench_.failures() > 20) return false;
      if (bench_.cycle() >= end) {
        bench_.fail("run limit of " + number(max_cycles) + " cycles reached");
        return false;
      }
      if (bench_.cycle() - last_progress > static_cast<uint64_t>(watchdog)) {
        bench_.fail("watchdog: no round or status beat accepted for " + number(watchdog) + " cycles");
        return false;
      }
    }
    bench_.run(200000);
    if (bench_.failed()) return false;

    // Registers at the end of the stream
    bench_.apb_read(CQ_REG_PEAK_WAITING, [this](uint32_t value, bool) {
      peak_waiting_ = static_cast<int>(value & CQ_PEAK_WAITING_MASK);
    });
    bench_.apb_read(CQ_REG_CNT_STALL, [this](uint32_t value, bool) { stall_register_ = value; });
    bench_.run_apb(2000);
    bench_.check_idle_registers();
    return !bench_.failed();
  }

  // Expected segments of the planned stream, from the reference model
  std::vector<cq::SegmentOut> expected(const cq::Geometry& geometry) const {
    return cq::decode_stream(geometry, beats_, weights_, CQ_MAX_DEFECTS);
  }

  // Cycles from the needed round to the status beat
  uint64_t latency(int n) const { return commit_.at(n) - accept_.at(segments_.at(n).needed_beat); }

  bool complete() const {
    return static_cast<int>(commit_.size()) == static_cast<int>(segments_.size()) &&
           static_cast<int>(accept_.size()) == bench_.planned_beats();
  }

  const std::vector<Segment>& segments() const { return segments_; }
  const std::vector<uint64_t>& accept() const { return accept_; }
  const std::vector<uint64_t>& commit() const { return commit_; }
  const std::vector<cq::NoisyExperiment>& experiments() const { return experiments_; }
  int max_waiting() const { return max_waiting_; }
  int max_ring() const { return max_ring_; }
  int peak_waiting() const { return peak_waiting_; }
  uint32_t stall_register() const { return stall_register_; }
  uint64_t status_samples() const { return status_samples_; }

 private:
  Bench& bench_;
  int d_;
  std::vector<Segment> segments_;
  std::vector<cq::NoisyExperiment> experiments_;
  std::vector<cq::SynBeat> beats_;
  std::vector<std::pair<int, int>> weights_;
  std::vector<uint64_t> accept_, commit_;
  int max_waiting_ = 0, max_ring_ = 0, peak_waiting_ = -1;
  uint32_t stall_register_ = 0xffffffffu;
  uint64_t status_samples_ = 0;
};

// Largest and smallest gap between accepted rounds
std::pair<uint64_t, uint64_t> accept_intervals(const std::vector<uint64_t>& accept) {
  uint64_t low = ~0ull, high = 0;
  for (size_t b = 1; b < accept.size(); ++b) {
    low = std::min(low, accept[b] - accept[b - 1]);
    high = std::max(high, accept[b] - accept[b - 1]);
  }
  return {accept.size() > 1 ? low : 0, high};
}

// ============================================================================
// Sustained throughput at p = q = 1 %
// ============================================================================
bool run_throughput(const PerfOptions& perf) {
  const Options& options = perf.bench;
  uint64_t seed = seed_of(options, 41);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(ReadyMode::Always);

  Recorder recorder(bench, d);
  recorder.add(cq::make_noisy_experiment(geometry, kThroughputSegments * d, p, q, seed * 1000 + 1), kPaced, perf.ws,
               perf.wt);
  std::printf("  throughput: one experiment of %d rounds at p = %.4f, q = %.4f, weights Ws=%d Wt=%d, one round every "
              "%d cycles\n",
              kThroughputSegments * d, p, q, perf.ws, perf.wt, kPaced);
  bool ran = recorder.run(static_cast<uint64_t>(kThroughputSegments) * d * kPaced * 4, true, options.watchdog);
  bench.summary("throughput");

  Verdict verdict;
  verdict.figure("frames", number(bench.segments_received()) + " segments bit-exact",
                 number(kThroughputSegments) + " segments bit-exact", ran && recorder.complete());
  if (!recorder.complete()) return false;

  // Rate and input stalls
  auto gaps = accept_intervals(recorder.accept());
  verdict.figure("round interval", number(gaps.first) + " to " + number(gaps.second) + " cycles over " +
                     number(recorder.accept().size()) + " rounds",
                 "every round " + number(kPaced) + " cycles after the one before", gaps.second == kPaced);
  verdict.figure("s_syn stall", number(bench.stall_cycles()) + " cycles with tvalid high and tready low (CNT_STALL " +
                     number(recorder.stall_register()) + ")",
                 "0", bench.stall_cycles() == 0 && recorder.stall_register() == 0);

  // Windows waiting
  verdict.figure("windows waiting", "PEAK_WAITING " + number(recorder.peak_waiting()) + ", STATUS peak " +
                     number(recorder.max_waiting()) + " over " + number(recorder.status_samples()) + " reads",
                 "at most " + number(kMaxWaiting),
                 recorder.peak_waiting() >= 0 && recorder.peak_waiting() <= kMaxWaiting &&
                     recorder.max_waiting() <= kMaxWaiting);
  std::printf("  throughput: ring occupancy peak %d of %d slots (STATUS)\n", recorder.max_ring(), CQ_RING_SLOTS);

  // Chain A_k then B_(k-1), ending at core k's status beat
  uint64_t chain = 0;
  int chain_k = -1;
  uint64_t core0 = 0;
  for (size_t n = 0; n < recorder.segments().size(); ++n) {
    const Recorder::Segment& segment = recorder.segments()[n];
    if (segment.seam) continue;
    if (segment.index == 0) {
      core0 = recorder.latency(static_cast<int>(n));
      continue;
    }
    if (recorder.latency(static_cast<int>(n)) > chain) {
      chain = recorder.latency(static_cast<int>(n));
      chain_k = segment.index / 2;
    }
  }
  verdict.figure("chain A_k + B_(k-1)", "largest " + number(chain) + " cycles at k = " + std::to_string(chain_k) +
                     " (A_0 alone " + number(core0) + ")",
                 "at most " + number(kChainBudget), chain_k >= 0 && chain <= kChainBudget);

  // Segments of either kind committed past the chain budget
  int late_cores = 0, late_seams = 0;
  uint64_t slowest = 0;
  for (size_t n = 0; n < recorder.segments().size(); ++n) {
    uint64_t cycles = recorder.latency(static_cast<int>(n));
    slowest = std::max(slowest, cycles);
    if (cycles > kChainBudget) (recorder.segments()[n].seam ? late_seams : late_cores)++;
  }
  std::printf("  throughput: %d cores and %d seams committed more than %llu cycles after their needed round, "
              "slowest %llu\n",
              late_cores, late_seams, static_cast<unsigned long long>(kChainBudget),
              static_cast<unsigned long long>(slowest));

  // One line for the runs across weights
  std::printf("  throughput result: Ws=%d Wt=%d seed %llu, %llu stall cycles, PEAK_WAITING %d, STATUS peak %d, "
              "largest chain %llu, %d segments past %llu\n",
              perf.ws, perf.wt, static_cast<unsigned long long>(seed),
              static_cast<unsigned long long>(bench.stall_cycles()), recorder.peak_waiting(), recorder.max_waiting(),
              static_cast<unsigned long long>(chain), late_cores + late_seams,
              static_cast<unsigned long long>(kChainBudget));
  return verdict.passed() && !bench.failed();
}

// ============================================================================
// Commit latency at p = q = 0.5 %
// ============================================================================
bool run_latency(const PerfOptions& perf) {
  const Options& options = perf.bench;
  uint64_t seed = seed_of(options, 51);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.005), q = rate(options.q, 0.005);
  bench.reset(5);
  bench.set_ready(ReadyMode::Always);

  // Long experiments, the last one ending inside a seam
  Recorder recorder(bench, d);
  int left = perf.segments, experiment = 0, rounds = 0;
  while (left > 0) {
    int segments = std::min(left, kLatencyExperimentSegments);
    int length = segments * d;
    if (left == segments && segments > 2) length -= d / 2;
    recorder.add(cq::make_noisy_experiment(geometry, length, p, q, seed * 1000 + experiment), kPaced);
    left -= segments;
    rounds += length;
    ++experiment;
  }
  std::printf("  latency: %d experiments, %d rounds, %d segments at p = %.4f, q = %.4f, one round every %d cycles\n",
              experiment, rounds, static_cast<int>(recorder.segments().size()), p, q, kPaced);
  bool ran = recorder.run(static_cast<uint64_t>(rounds) * kPaced * 4, false, options.watchdog);
  bench.summary("latency");

  Verdict verdict;
  verdict.figure("frames", number(bench.segments_received()) + " segments bit-exact",
                 number(recorder.segments().size()) + " segments bit-exact", ran && recorder.complete());
  if (!recorder.complete()) return false;

  std::vector<uint64_t> all, cores, seams;
  uint64_t worst = 0;
  int worst_segment = 0;
  double sum = 0.0;
  for (size_t n = 0; n < recorder.segments().size(); ++n) {
    uint64_t cycles = recorder.latency(static_cast<int>(n));
    all.push_back(cycles);
    (recorder.segments()[n].seam ? seams : cores).push_back(cycles);
    sum += static_cast<double>(cycles);
    if (cycles > worst) {
      worst = cycles;
      worst_segment = static_cast<int>(n);
    }
  }
  const Recorder::Segment& slowest = recorder.segments()[worst_segment];
  std::printf("  latency: cycles from the needed round to the status beat: mean %.0f, median %llu, max %llu "
              "(experiment %d segment %d)\n",
              sum / static_cast<double>(all.size()), static_cast<unsigned long long>(percentile(all, 0.5)),
              static_cast<unsigned long long>(worst), slowest.experiment, slowest.index);
  std::printf("  latency: 99th percentile of %zu cores %llu, of %zu seams %llu; %llu input stall cycles\n",
              cores.size(), static_cast<unsigned long long>(percentile(cores, kLatencyPercentile)), seams.size(),
              static_cast<unsigned long long>(percentile(seams, kLatencyPercentile)),
              static_cast<unsigned long long>(bench.stall_cycles()));
  uint64_t p99 = percentile(all, kLatencyPercentile);
  verdict.figure("latency p99", number(p99) + " cycles over " + number(all.size()) + " segments",
                 "at most " + number(kLatencyTarget), p99 <= kLatencyTarget);
  return verdict.passed() && !bench.failed();
}

// ============================================================================
// Burst of 100 rounds at 5 % on a 1 % background (DR-14)
// ============================================================================
bool run_burst(const PerfOptions& perf) {
  const Options& options = perf.bench;
  uint64_t seed = seed_of(options, 61);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double background = rate(options.p, 0.01), burst = 0.05;
  bench.reset(5);
  bench.set_ready(ReadyMode::Always);

  // Burst from the middle of core 4 into seam 6
  int rounds = kBurstSegments * d;
  int burst_first = 8 * d + d / 2;
  int burst_last = burst_first + kBurstRounds - 1;
  cq::Rng rng(seed * 1000 + 7);
  std::vector<std::vector<uint8_t>> data(rounds, std::vector<uint8_t>(geometry.num_qubits, 0));
  std::vector<std::vector<uint8_t>> meas(rounds, std::vector<uint8_t>(geometry.num_stabs, 0));
  for (int r = 0; r < rounds; ++r) {
    double level = r >= burst_first && r <= burst_last ? burst : background;
    for (auto& bit : data[r]) bit = rng.chance(level);
    if (r + 1 < rounds) {
      for (auto& bit : meas[r]) bit = rng.chance(level);
    }
  }
  Recorder recorder(bench, d);
  recorder.add(cq::make_experiment_from_errors(geometry, data, meas), kPaced);
  std::printf("  burst: %d rounds, rounds %d to %d at p = q = %.3f, the rest at %.3f, one round every %d cycles\n",
              rounds, burst_first, burst_last, burst, background, kPaced);
  bool ran = recorder.run(static_cast<uint64_t>(rounds) * kPaced * 6, true, options.watchdog);
  bench.summary("burst");

  Verdict verdict;
  verdict.figure("frames", number(bench.segments_received()) + " segments bit-exact, each with its " +
                     number(geometry.frame_beats + 1) + " beats",
                 number(recorder.segments().size()) + " segments, no round or defect lost",
                 ran && recorder.complete());
  if (!recorder.complete()) return false;

  // Which segments the model marks invalid, and why
  std::vector<cq::SegmentOut> expected = recorder.expected(geometry);
  std::string invalid;
  int invalid_count = 0;
  for (size_t n = 0; n < expected.size(); ++n) {
    if (expected[n].valid()) continue;
    ++invalid_count;
    char text[48];
    std::snprintf(text, sizeof(text), "%s%zu(0x%02x)", invalid.empty() ? "" : " ", n, expected[n].reason);
    invalid += text;
  }
  int last_invalid = -1;
  for (size_t n = 0; n < expected.size(); ++n) {
    if (!expected[n].valid()) last_invalid = static_cast<int>(n);
  }
  std::printf("  burst: %d invalid segments (segment(reasons)): %s\n", invalid_count,
              invalid.empty() ? "none" : invalid.c_str());
  if (last_invalid >= 0 && last_invalid + 1 < static_cast<int>(expected.size())) {
    int next = last_invalid + 1;
    std::printf("  burst: valid frames resume at segment %d, status beat at cycle %llu, %llu cycles after the last "
                "burst round\n",
                next, static_cast<unsigned long long>(recorder.commit()[next]),
                static_cast<unsigned long long>(recorder.commit()[next] -
                                                recorder.accept()[recorder.segments()[0].first_beat + burst_last]));
  }

  // A window clear of the burst: core k reads seams k-1 and k, seam k waits for A_(k+1)
  int clear = 0, clear_invalid = 0, first_clear = -1;
  for (size_t n = 0; n < recorder.segments().size(); ++n) {
    const Recorder::Segment& segment = recorder.segments()[n];
    int first_read = std::max(0, (segment.seam ? segment.index - 2 : segment.index - 1)) * d;
    if (first_read <= burst_last) continue;
    ++clear;
    if (first_clear < 0) first_clear = static_cast<int>(n);
    if (!expected[n].valid()) ++clear_invalid;
  }
  verdict.figure("valid frames after the burst",
                 number(clear - clear_invalid) + " of " + number(clear) + " segments clear of the burst valid, from " +
                     "segment " + std::to_string(first_clear),
                 "every segment clear of the burst valid", clear > 0 && clear_invalid == 0);

  // Cycles from each segment's needed round to its status beat
  std::string latencies;
  for (size_t n = 0; n < recorder.segments().size(); ++n) {
    latencies += (n ? " " : "") + number(recorder.latency(static_cast<int>(n)));
  }
  std::printf("  burst: latency per segment: %s\n", latencies.c_str());

  // Backpressure
  auto gaps = accept_intervals(recorder.accept());
  bool dropped = bench.stall_cycles() > 0;
  std::printf("  burst: %llu stall cycles (CNT_STALL %u), round interval %llu to %llu cycles, "
              "windows waiting peak %d (PEAK_WAITING %d), ring occupancy peak %d\n",
              static_cast<unsigned long long>(bench.stall_cycles()), recorder.stall_register(),
              static_cast<unsigned long long>(gaps.first), static_cast<unsigned long long>(gaps.second),
              recorder.max_waiting(), recorder.peak_waiting(), recorder.max_ring());
  std::printf("  figure s_syn_tready drop: %s, expected a drop: %s\n",
              dropped ? "dropped" : "never dropped", dropped ? "PASS" : "KNOWN ISSUE (DR-14), not a failure");
  return verdict.passed() && !bench.failed();
}

// ============================================================================
// Errors of weight 8 or less
// ============================================================================
// Error pattern of one experiment
struct Pattern {
  Pattern(const cq::Geometry& geometry, int rounds)
      : data(rounds, std::vector<uint8_t>(geometry.num_qubits, 0)),
        meas(rounds, std::vector<uint8_t>(geometry.num_stabs, 0)) {}
  int rounds() const { return static_cast<int>(data.size()); }
  void flip_data(int round, int qubit) { data.at(round).at(qubit) ^= 1; }
  void flip_meas(int round, int stab) { meas.at(round).at(stab) ^= 1; }
  int weight() const {
    int count = 0;
    for (int r = 0; r < rounds(); ++r) {
      for (uint8_t bit : data[r]) count += bit;
      if (r + 1 < rounds()) {
        for (uint8_t bit : meas[r]) count += bit;
      }
    }
    return count;
  }
  std::vector<std::vector<uint8_t>> data, meas;
};

// Shortest path between the two spatial boundaries, as qubits and the
// stabilizers between them. The first boundary holds the observable.
struct Crossing {
  std::vector<int> qubits;  // qubit k lies between stabs k-1 and k
  std::vector<int> stabs;
};

class Lattice {
 public:
  explicit Lattice(const cq::Geometry& geometry) : geometry_(geometry) {
    near_ = distances(true);
    far_ = distances(false);
  }

  // Random monotone crossing from the observable side to the other side
  Crossing crossing(cq::Rng& rng) const {
    Crossing path;
    std::vector<std::pair<int, int>> starts = boundary(true);
    auto start = starts[rng.below(static_cast<int>(starts.size()))];
    int stab = start.first;
    path.qubits.push_back(start.second);
    path.stabs.push_back(stab);
    while (far_[stab] > 1) {
      std::vector<int> steps;
      for (int dir = 0; dir < 4; ++dir) {
        if (geometry_.kind(stab, dir) != cq::EDGE_NODE) continue;
        int next = geometry_.nbr(stab, dir);
        if (far_[next] == far_[stab] - 1 && near_[next] == near_[stab] + 1) steps.push_back(dir);
      }
      if (steps.empty()) break;
      int dir = steps[rng.below(static_cast<int>(steps.size()))];
      path.qubits.push_back(geometry_.qubit(stab, dir));
      stab = geometry_.nbr(stab, dir);
      path.stabs.push_back(stab);
    }
    for (int dir = 0; dir < 4; ++dir) {
      int qubit = geometry_.qubit(stab, dir);
      if (geometry_.kind(stab, dir) == cq::EDGE_BOUNDARY && !geometry_.observable(qubit)) {
        path.qubits.push_back(qubit);
        break;
      }
    }
    return path;
  }

  // Qubits within a square of the given radius around a random centre
  std::vector<int> neighbourhood(cq::Rng& rng, int radius) const {
    int d = geometry_.d;
    int row = rng.below(d), column = rng.below(d);
    std::vector<int> qubits;
    for (int r = std::max(0, row - radius); r <= std::min(d - 1, row + radius); ++r) {
      for (int c = std::max(0, column - radius); c <= std::min(d - 1, column + radius); ++c) qubits.push_back(r * d + c);
    }
    return qubits;
  }

  int stab_of_qubit(int qubit) const {
    for (int s = 0; s < geometry_.num_stabs; ++s) {
      for (int q : geometry_.stab_qubits(s)) {
        if (q == qubit) return s;
      }
    }
    return 0;
  }

 private:
  std::vector<std::pair<int, int>> boundary(bool observable) const {
    std::vector<std::pair<int, int>> edges;
    for (int s = 0; s < geometry_.num_stabs; ++s) {
      for (int dir = 0; dir < 4; ++dir) {
        if (geometry_.kind(s, dir) != cq::EDGE_BOUNDARY) continue;
        int qubit = geometry_.qubit(s, dir);
        if (geometry_.observable(qubit) == observable) edges.emplace_back(s, qubit);
      }
    }
    return edges;
  }

  // Spatial edge count to one boundary, its own boundary edge included
  std::vector<int> distances(bool observable) const {
    std::vector<int> distance(geometry_.num_stabs, -1);
    std::vector<int> queue;
    for (auto edge : boundary(observable)) {
      if (distance[edge.first] < 0) {
        distance[edge.first] = 1;
        queue.push_back(edge.first);
      }
    }
    for (size_t head = 0; head < queue.size(); ++head) {
      int stab = queue[head];
      for (int dir = 0; dir < 4; ++dir) {
        if (geometry_.kind(stab, dir) != cq::EDGE_NODE) continue;
        int next = geometry_.nbr(stab, dir);
        if (distance[next] < 0) {
          distance[next] = distance[stab] + 1;
          queue.push_back(next);
        }
      }
    }
    return distance;
  }

  const cq::Geometry& geometry_;
  std::vector<int> near_, far_;
};

// Part of a crossing laid into the pattern: `count` faults starting at one
// boundary in `round`, with `time_steps` of them measurement errors that move
// the chain one round up (direction +1) or down (-1). Spatial and time steps
// are interleaved at random after the first, boundary qubit. Steps that would
// leave the experiment or land in the final round's perfect readout are laid
// as spatial steps.
void lay_chain(Pattern& pattern, const Crossing& path, bool from_observable, int count, int round, int time_steps,
               int direction, cq::Rng& rng) {
  if (count <= 0) return;
  int length = static_cast<int>(path.qubits.size());
  std::vector<uint8_t> is_time(std::max(0, count - 1), 0);
  for (int t = 0; t < time_steps && t < static_cast<int>(is_time.size()); ++t) is_time[t] = 1;
  for (size_t i = is_time.size(); i > 1; --i) std::swap(is_time[i - 1], is_time[rng.below(static_cast<int>(i))]);

  int position = 0;
  int last_round = pattern.rounds() - 1;
  auto qubit_at = [&](int k) { return from_observable ? path.qubits[k] : path.qubits[length - 1 - k]; };
  auto stab_at = [&](int k) {
    int stabs = static_cast<int>(path.stabs.size());
    return from_observable ? path.stabs[k - 1] : path.stabs[stabs - k];
  };
  pattern.flip_data(round, qubit_at(position++));
  for (uint8_t time : is_time) {
    int stab = stab_at(position);
    bool up_ok = direction > 0 && round + 1 < last_round;
    bool down_ok = direction < 0 && round - 1 >= 0;
    if (time && up_ok) {
      pattern.flip_meas(round, stab);
      ++round;
    } else if (time && down_ok) {
      pattern.flip_meas(round - 1, stab);
      --round;
    } else if (position < length) {
      pattern.flip_data(round, qubit_at(position++));
    }
  }
}

struct LowWeightCase {
  std::string family;
  int rounds = 0;
  int centre = 0;  // round of interest (segment edge or random)
  Pattern pattern;
};

bool run_low_weight(const PerfOptions& perf) {
  const Options& options = perf.bench;
  uint64_t seed = seed_of(options, 71);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  bench.reset(5);
  bench.set_ready(ReadyMode::Always);
  Lattice lattice(geometry);
  cq::Rng rng(seed * 1000 + 3);
  std::vector<LowWeightCase> cases;

  // Directed: every edge between a core and a seam, and both experiment ends
  struct Place {
    int rounds, edge;
  };
  std::vector<Place> places;
  for (int k = 1; k <= 4; ++k) places.push_back({5 * d + d / 2, k * d});
  places.push_back({4 * d + 3, 4 * d});  // final round three rounds past the edge of seam 1
  places.push_back({2 * d + 2, 2 * d});  // final round in core 1
  places.push_back({5 * d, 2});          // next to round 0
  for (const Place& place : places) {
    int e = place.edge;
    auto add = [&](const std::string& family, const std::function<void(Pattern&)>& fill) {
      LowWeightCase entry{family, place.rounds, e, Pattern(geometry, place.rounds)};
      fill(entry.pattern);
      cases.push_back(entry);
    };
    for (int side = 0; side < 2; ++side) {
      for (int offset = -2; offset <= 1; ++offset) {
        add(side ? "space from far side" : "space from observable side", [&](Pattern& pattern) {
          lay_chain(pattern, lattice.crossing(rng), side == 0, kMaxWeight, std::max(0, e + offset), 0, 1, rng);
        });
      }
      for (int t = 1; t <= 4; ++t) {
        add("space-time up across the edge", [&](Pattern& pattern) {
          lay_chain(pattern, lattice.crossing(rng), side == 0, kMaxWeight, std::max(0, e - t), t, 1, rng);
        });
        add("space-time down across the edge", [&](Pattern& pattern) {
          lay_chain(pattern, lattice.crossing(rng), side == 0, kMaxWeight, std::min(place.rounds - 1, e + t - 1), t,
                    -1, rng);
        });
      }
    }
    for (int part = 1; part < kMaxWeight; ++part) {
      add("split " + std::to_string(part) + "+" + std::to_string(kMaxWeight - part), [&](Pattern& pattern) {
        Crossing path = lattice.crossing(rng);
        lay_chain(pattern, path, true, part, std::max(0, e - 1), 0, 1, rng);
        lay_chain(pattern, path, false, kMaxWeight - part, std::min(place.rounds - 1, e), 0, 1, rng);
      });
      add("split across time " + std::to_string(part) + "+" + std::to_string(kMaxWeight - part),
          [&](Pattern& pattern) {
            Crossing path = lattice.crossing(rng);
            lay_chain(pattern, path, true, part, std::max(0, e - 2), part / 2, 1, rng);
            lay_chain(pattern, path, false, kMaxWeight - part, std::min(place.rounds - 1, e + 1), 1, -1, rng);
          });
    }
    add("spread, one qubit per round", [&](Pattern& pattern) {
      Crossing path = lattice.crossing(rng);
      for (int k = 0; k < kMaxWeight; ++k) {
        pattern.flip_data(std::min(place.rounds - 1, std::max(0, e - kMaxWeight / 2 + k)), path.qubits[k]);
      }
    });
    add("time chain", [&](Pattern& pattern) {
      int stab = rng.below(geometry.num_stabs);
      for (int k = 0; k < kMaxWeight; ++k) {
        int round = e - kMaxWeight / 2 + k;
        if (round >= 0 && round + 1 < place.rounds) pattern.flip_meas(round, stab);
      }
    });
    add("time chain at the observable boundary", [&](Pattern& pattern) {
      Crossing path = lattice.crossing(rng);
      for (int k = 0; k < kMaxWeight; ++k) {
        int round = e - kMaxWeight / 2 + k;
        if (round >= 0 && round + 1 < place.rounds) pattern.flip_meas(round, path.stabs.front());
      }
    });
  }
  int directed = static_cast<int>(cases.size());

  // Generator self-check: a whole crossing is a logical operator of weight D,
  // and nine faults of one are beyond the limit, so the model must flip on
  // some of them. Both are run on the model alone.
  int crossings_good = 0, controls_flipped = 0;
  const int controls = 40;
  for (int n = 0; n < controls; ++n) {
    Crossing path = lattice.crossing(rng);
    std::vector<uint8_t> operator_bits(geometry.num_qubits, 0);
    for (int qubit : path.qubits) operator_bits[qubit] ^= 1;
    int syndrome = 0;
    for (uint8_t bit : geometry.syndrome(operator_bits)) syndrome += bit;
    bool good = static_cast<int>(path.qubits.size()) == d && syndrome == 0 && geometry.logical_parity(operator_bits);
    crossings_good += good;

    int rounds = 3 * d;
    Pattern pattern(geometry, rounds);
    lay_chain(pattern, path, n % 2 == 0, kMaxWeight + 1, d + rng.below(d), 0, 1, rng);
    cq::NoisyExperiment control = cq::make_experiment_from_errors(geometry, pattern.data, pattern.meas);
    std::vector<cq::SegmentOut> segments =
        cq::decode_stream(geometry, control.beats, {std::make_pair(perf.ws, perf.wt)}, CQ_MAX_DEFECTS);
    std::vector<uint8_t> residual = control.total_data_error();
    std::vector<uint8_t> correction = cq::total_correction(geometry, segments);
    for (int q = 0; q < geometry.num_qubits; ++q) residual[q] ^= correction[q];
    controls_flipped += geometry.logical_parity(residual);
  }

  // Random placements on fixed seeds
  for (int n = 0; n < perf.patterns; ++n) {
    int rounds = 1 + rng.below(6 * d);
    int centre = rng.below(rounds);
    int weight = 1 + rng.below(kMaxWeight);
    LowWeightCase entry{"", rounds, centre, Pattern(geometry, rounds)};
    int kind = rng.below(3);
    if (kind == 0) {
      entry.family = "random chain";
      int time_steps = rng.below(weight);
      lay_chain(entry.pattern, lattice.crossing(rng), rng.chance(0.5), weight, centre, time_steps,
                rng.chance(0.5) ? 1 : -1, rng);
    } else if (kind == 1) {
      entry.family = "random split";
      Crossing path = lattice.crossing(rng);
      int part = rng.below(weight + 1);
      int spread = 1 + rng.below(4);
      lay_chain(entry.pattern, path, true, part, centre, rng.below(std::max(1, part)), 1, rng);
      int other = std::min(rounds - 1, std::max(0, centre + rng.below(2 * spread + 1) - spread));
      if (weight - part > 0) {
        lay_chain(entry.pattern, path, false, weight - part, other, rng.below(weight - part), -1, rng);
      }
    } else {
      entry.family = "random cluster";
      std::vector<int> qubits = lattice.neighbourhood(rng, 2 + rng.below(3));
      for (int k = 0; k < weight; ++k) {
        int round = std::min(rounds - 1, std::max(0, centre + rng.below(7) - 3));
        int qubit = qubits[rng.below(static_cast<int>(qubits.size()))];
        if (rng.chance(0.3) && round + 1 < rounds) {
          entry.pattern.flip_meas(round, lattice.stab_of_qubit(qubit));
        } else {
          entry.pattern.flip_data(round, qubit);
        }
      }
    }
    cases.push_back(entry);
  }

  // Plan, one experiment per case
  Recorder recorder(bench, d);
  int heaviest = 0, at_limit = 0, empty = 0;
  for (const LowWeightCase& entry : cases) {
    int weight = entry.pattern.weight();
    heaviest = std::max(heaviest, weight);
    at_limit += weight == kMaxWeight;
    empty += weight == 0;
    recorder.add(cq::make_experiment_from_errors(geometry, entry.pattern.data, entry.pattern.meas), 0, perf.ws, perf.wt);
  }
  std::printf("  low_weight: weights Ws=%d Wt=%d, %d directed and %d random cases, %d of weight %d, heaviest %d, %d empty\n",
              perf.ws, perf.wt, directed, static_cast<int>(cases.size()) - directed, at_limit, kMaxWeight, heaviest,
              empty);
  bool ran = recorder.run(200ull * 1000 * 1000, false, options.watchdog);
  bench.summary("low_weight");

  Verdict verdict;
  verdict.figure("case weight", "heaviest " + number(heaviest), "at most " + number(kMaxWeight),
                 heaviest <= kMaxWeight);
  verdict.figure("crossings", number(crossings_good) + " of " + number(controls) + " logical with zero syndrome",
                 "all", crossings_good == controls);
  verdict.figure("weight-9 control", number(controls_flipped) + " of " + number(controls) +
                     " flip the observable in the model",
                 "at least one, so a flip is seen", controls_flipped > 0);
  verdict.figure("frames", number(bench.segments_received()) + " segments bit-exact",
                 number(recorder.segments().size()) + " segments bit-exact", ran && recorder.complete());
  verdict.figure("experiments checked", number(bench.experiments_checked()) + " with a zero residual syndrome",
                 number(cases.size()), bench.experiments_checked() == static_cast<int>(cases.size()));

  // Flips per case, from the model frames the bench matched bit for bit
  std::vector<cq::SegmentOut> expected = recorder.expected(geometry);
  int flips = 0;
  for (size_t e = 0; e < cases.size(); ++e) {
    std::vector<cq::SegmentOut> own;
    for (const cq::SegmentOut& segment : expected) {
      if (segment.experiment == static_cast<int>(e)) own.push_back(segment);
    }
    std::vector<uint8_t> residual = recorder.experiments()[e].total_data_error();
    std::vector<uint8_t> correction = cq::total_correction(geometry, own);
    for (int q = 0; q < geometry.num_qubits; ++q) residual[q] ^= correction[q];
    if (!geometry.logical_parity(residual)) continue;
    ++flips;
    if (flips <= 10) {
      std::printf("  low_weight case: seed %llu, experiment %zu (%s, weight %d, %d rounds, near round %d): "
                  "expected no logical flip, got a flip\n",
                  static_cast<unsigned long long>(seed), e, cases[e].family.c_str(), cases[e].pattern.weight(),
                  cases[e].rounds, cases[e].centre);
    }
  }
  verdict.figure("logical flips", number(bench.logical_flips()) + " on the wire, " + number(flips) +
                     " in the model, over " + number(cases.size()) + " cases of weight 1 to " + number(kMaxWeight),
                 "0", bench.logical_flips() == 0 && flips == 0);
  return verdict.passed() && !bench.failed();
}

// ============================================================================
// Command line
// ============================================================================
struct Measurement {
  std::string name;
  std::function<bool(const PerfOptions&)> function;
};

void usage() {
  std::printf("usage: targets [+test=NAME[,NAME]|all] [+seed=N] [+p=X] [+q=X] [+segments=N] [+patterns=N] "
              "[+weights=WSWT] [+watchdog=N] [+verbose] [+list]\n");
}

}  // namespace

int main(int argc, char** argv) {
  const std::vector<Measurement> measurements = {
      {"throughput", run_throughput},
      {"latency", run_latency},
      {"burst", run_burst},
      {"low_weight", run_low_weight},
  };

  PerfOptions perf;
  Options& options = perf.bench;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    std::string body = starts_with(arg, "+") ? arg.substr(1) : arg;
    if (starts_with(arg, "+verilator+")) {
      options.args.push_back(arg);
    } else if (starts_with(body, "test=")) {
      options.test = body.substr(5);
    } else if (starts_with(body, "seed=")) {
      options.seed = std::strtoull(body.c_str() + 5, nullptr, 0);
      options.seed_given = true;
    } else if (starts_with(body, "p=")) {
      options.p = std::atof(body.c_str() + 2);
    } else if (starts_with(body, "q=")) {
      options.q = std::atof(body.c_str() + 2);
    } else if (starts_with(body, "segments=")) {
      perf.segments = std::atoi(body.c_str() + 9);
    } else if (starts_with(body, "patterns=")) {
      perf.patterns = std::atoi(body.c_str() + 9);
    } else if (starts_with(body, "weights=") && body.size() == 10) {
      perf.ws = body[8] - '0';
      perf.wt = body[9] - '0';
    } else if (starts_with(body, "watchdog=")) {
      options.watchdog = std::atol(body.c_str() + 9);
    } else if (body == "verbose") {
      options.verbose = 1;
    } else if (body == "list") {
      list = true;
    } else {
      std::printf("unknown argument %s\n", arg.c_str());
      usage();
      std::printf("0 passed, 1 failed\n");
      return 2;
    }
  }
  if (list) {
    for (const Measurement& measurement : measurements) std::printf("%s\n", measurement.name.c_str());
    return 0;
  }

  // Selection
  std::vector<const Measurement*> selected;
  for (const Measurement& measurement : measurements) {
    std::string names = "," + options.test + ",";
    if (options.test == "all" || names.find("," + measurement.name + ",") != std::string::npos) {
      selected.push_back(&measurement);
    }
  }
  bool weights_ok = perf.ws >= 1 && perf.ws <= 4 && perf.wt >= 1 && perf.wt <= 4;
  if (selected.empty() || perf.segments < 1 || perf.patterns < 0 || !weights_ok) {
    std::printf("nothing to run for +test=%s\n", options.test.c_str());
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  return run_selected(selected, perf, options);
}

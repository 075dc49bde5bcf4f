// ============================================================================
// bp_tests.cpp : named BP+OSD top-level tests and the command line
// ============================================================================
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "bits.h"
#include "bp_bench.h"
#include "bp_regs.h"

namespace {

// ============================================================================
// Stimulus helpers
// ============================================================================
constexpr int kPaced = 400;  // one round per microsecond at 400 MHz

uint64_t seed_of(const Options& options, uint64_t fallback) { return options.seed_given ? options.seed : fallback; }

cqbp::Settings defaults(const Bench& bench, int limit = 0, bool osd = true) {
  cqbp::Settings settings;
  settings.limit = limit > 0 ? limit : bench.I_MAX();
  settings.osd = osd;
  return settings;
}

uint32_t ctrl_value(bool enable, bool osd) {
  return (enable ? bpreg::kCtrlEnable : 0u) | (osd ? bpreg::kCtrlOsd : 0u);
}

// Writes the settings before any round is sent
void write_settings(Bench& bench, const cqbp::Settings& settings) {
  bench.apb_write(bpreg::kLlr, bpreg::llr_value(settings.llr_data, settings.llr_meas));
  bench.apb_write(bpreg::kIterLimit, static_cast<uint32_t>(settings.limit));
  bench.apb_write(bpreg::kScale, static_cast<uint32_t>(settings.scale));
  bench.apb_write(bpreg::kCtrl, ctrl_value(true, settings.osd));
  bench.run_apb();
}

// A window outcome found by decoding noise of increasing seed with the model
struct Found {
  cqbp::Experiment experiment;
  int window = -1;
  uint64_t seed = 0;
  bool climbed = false;
  cqbp::WindowResult result;
};

bool search(const Bench& bench, int rounds, double p, double q, const cqbp::Settings& settings, uint64_t seed,
            int tries, const std::function<bool(const cqbp::WindowResult&)>& wanted, Found& found) {
  for (int t = 0; t < tries; ++t) {
    cqbp::Experiment experiment = cqbp::make_experiment(bench.build(), rounds, p, q, seed + t);
    std::vector<cqbp::WindowResult> results = bench.model().decode_experiment(experiment.rounds, settings);
    for (const cqbp::WindowResult& result : results) {
      if (wanted(result)) {
        found.experiment = experiment;
        found.window = result.window;
        found.seed = seed + t;
        found.result = result;
        return true;
      }
    }
  }
  return false;
}

// Rates tried in turn by the searches for dense windows
const std::vector<double> kDense = {0.01, 0.02, 0.03, 0.045, 0.06, 0.08};

bool search_dense(const Bench& bench, int rounds, const cqbp::Settings& settings, uint64_t seed, int tries,
                  const std::function<bool(const cqbp::WindowResult&)>& wanted, Found& found, double* rate) {
  for (double p : kDense) {
    if (search(bench, rounds, p, p, settings, seed, tries, wanted, found)) {
      if (rate) *rate = p;
      return true;
    }
  }
  return false;
}

// Isolated data errors, each on three checks of its round that no other
// error touches, with no other qubit on three of them and no check hit in
// two rounds running, plus one pair sharing a check so that BP does not
// converge at iteration 1. Each early candidate then takes three new rows,
// R_MAX is reached with fewer than K_MAX candidates, and the scan skips
// until E_MAX.
cqbp::Experiment row_exhaust_pattern(const Bench& bench, uint64_t seed, int per_round) {
  const cqbp::Model& model = bench.model();
  int W = bench.W(), M = bench.M(), N = bench.N();
  cqbp::Rng rng(seed);
  std::vector<std::vector<uint8_t>> data(W, std::vector<uint8_t>(N, 0));
  std::vector<std::vector<uint8_t>> meas(W, std::vector<uint8_t>(M, 0));
  std::vector<uint8_t> previous(M, 0);
  for (int u = 0; u < W; ++u) {
    std::vector<uint8_t> used(M, 0);
    if (u == 0) {
      int first = rng.below(N);
      int check = model.qubit_check(first, 0);
      int second = model.edge_qubit(check, (model.qubit_edge(first, 0) + 1) % 6);
      data[0][first] = data[0][second] = 1;
      for (int t = 0; t < 3; ++t) used[model.qubit_check(first, t)] = used[model.qubit_check(second, t)] = 1;
    }
    int placed = 0;
    for (int tries = 0; tries < 4000 && placed < per_round; ++tries) {
      int q = rng.below(N);
      bool ok = true;
      for (int t = 0; t < 3; ++t) {
        int c = model.qubit_check(q, t);
        ok = ok && !used[c] && !previous[c];
      }
      if (!ok) continue;
      std::vector<uint8_t> next = used;
      for (int t = 0; t < 3; ++t) next[model.qubit_check(q, t)] = 1;
      for (int other = 0; other < N && ok; ++other) {
        if (other == q || data[u][other]) continue;
        int hit = 0;
        for (int t = 0; t < 3; ++t) hit += next[model.qubit_check(other, t)];
        ok = hit < 3;
      }
      if (!ok) continue;
      used = next;
      data[u][q] = 1;
      ++placed;
    }
    previous = used;
  }
  return cqbp::make_experiment_from_errors(bench.build(), data, meas);
}

bool row_exhausted(const Bench& bench, const cqbp::WindowResult& r) {
  return r.osd_ran && r.uncovered && r.stop_reason == cqbp::STOP_E && r.examined == bench.build().E_MAX &&
         r.rows_used >= bench.build().R_MAX - 2 && (r.reasons & cqbp::REASON_ROW_LIMIT);
}

// Climb score towards the row limit: rows in use and skipped variables, then
// a stop at E_MAX, then an uncovered defect with it
int exhaust_score(const cqbp::WindowResult& r) {
  if (!r.osd_ran) return -1;
  int score = r.rows_used + 2 * (r.examined - r.candidates);
  if (r.stop_reason == cqbp::STOP_E) score += r.uncovered ? 2000 : 1000;
  return score;
}

// Hill climb from a constructed pattern, toggling one error variable a step
// and keeping the toggle when the score does not fall. At CODE 1 the
// isolated errors alone reach K_MAX first, and limit 1 leaves too many data
// variables in the lowest bin, so the climb runs at limit 2.
bool climb_row_exhaust(const Bench& bench, const cqbp::Settings& settings, uint64_t seed, int steps, Found& found) {
  const cqbp::Model& model = bench.model();
  int W = bench.W(), M = bench.M(), N = bench.N();
  cqbp::Experiment start = row_exhaust_pattern(bench, seed, 8);
  std::vector<std::vector<uint8_t>> data = start.data_flips;
  std::vector<std::vector<uint8_t>> meas = start.meas_flips;
  auto decode = [&] {
    cqbp::Experiment experiment = cqbp::make_experiment_from_errors(bench.build(), data, meas);
    return model.decode_experiment(experiment.rounds, settings).front();
  };
  cqbp::Rng rng(seed);
  cqbp::WindowResult best = decode();
  int score = exhaust_score(best);
  for (int step = 0; step < steps && !row_exhausted(bench, best); ++step) {
    int u = rng.below(W);
    bool measurement = u + 1 < W && rng.below(4) == 0;
    uint8_t& bit = measurement ? meas[u][rng.below(M)] : data[u][rng.below(N)];
    bit ^= 1;
    cqbp::WindowResult next = decode();
    if (exhaust_score(next) >= score) {
      score = exhaust_score(next);
      best = next;
    } else {
      bit ^= 1;
    }
  }
  if (!row_exhausted(bench, best)) return false;
  found.experiment = cqbp::make_experiment_from_errors(bench.build(), data, meas);
  found.window = best.window;
  found.seed = seed;
  found.climbed = true;
  found.result = best;
  return true;
}

// The first of a few constructed windows whose scan stops at E_MAX under
// limit 1, else a climbed one under limit 2. The settings used are returned.
bool search_row_exhaust(const Bench& bench, uint64_t seed, Found& found, cqbp::Settings& settings) {
  settings = defaults(bench, 1);
  for (int t = 0; t < 30; ++t) {
    cqbp::Experiment experiment = row_exhaust_pattern(bench, seed + t, 8);
    for (const cqbp::WindowResult& result : bench.model().decode_experiment(experiment.rounds, settings)) {
      if (row_exhausted(bench, result)) {
        found.experiment = experiment;
        found.window = result.window;
        found.seed = seed + t;
        found.result = result;
        return true;
      }
    }
  }
  settings = defaults(bench, 2);
  for (int t = 0; t < 4; ++t) {
    if (climb_row_exhaust(bench, settings, seed + t, 4000, found)) return true;
  }
  return false;
}

void describe(const char* what, const Found& found, double p) {
  const cqbp::WindowResult& r = found.result;
  std::string source = p > 0.0          ? "noise at p = q = " + std::to_string(p)
                       : found.climbed ? std::string("climbed errors")
                                       : std::string("constructed errors");
  std::printf("  %s: %s, seed %llu, window %d: iterations %d, converged %d, osd %d, reasons %u, "
              "candidates %d, rows %d, examined %d, stop %d, uncovered %d\n",
              what, source.c_str(), static_cast<unsigned long long>(found.seed), found.window, r.iterations, r.converged,
              r.osd_ran, r.reasons, r.candidates, r.rows_used, r.examined, r.stop_reason, r.uncovered);
}

// The closing checks of a test
bool finish(Bench& bench, const std::string& name) {
  if (!bench.stopped()) bench.check_idle_registers();
  bench.summary(name);
  return !bench.failed();
}

bool stimulus(Bench& bench, bool condition, const std::string& what) {
  if (!condition) bench.fail("stimulus: " + what);
  return condition;
}

// Rounds of an experiment with its closing flags replaced
std::vector<cqbp::Round> closing(std::vector<cqbp::Round> rounds, bool tuser, bool tlast) {
  rounds.back().tuser = tuser;
  rounds.back().tlast = tlast;
  return rounds;
}

// ============================================================================
// Noise
// ============================================================================
bool test_noise(const Options& options) {
  uint64_t seed = seed_of(options, 101);
  Bench bench(options, seed);
  bench.reset(4);
  bench.set_ready(ReadyMode::Random, 0.7);
  bench.set_valid_gaps(0.3);
  int W = bench.W(), C = bench.C();
  const int lengths[] = {2 * W + 1, W, 3 * W - 1, C + 2, 2 * W + C};
  int index = 0;
  for (int rounds : lengths) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), rounds, 0.01, 0.01, seed * 1000 + index++), 0);
  }
  bench.run(400000);
  return finish(bench, "noise");
}

// ============================================================================
// Belief propagation
// ============================================================================
bool test_bp_first_iteration(const Options& options) {
  uint64_t seed = seed_of(options, 201);
  Bench bench(options, seed);
  bench.reset(3);
  int W = bench.W();
  bench.add_experiment(cqbp::make_experiment(bench.build(), 2 * W + 3, 0.0, 0.0, seed), 0);

  // One data error and one measurement error, each alone in its window
  std::vector<std::vector<uint8_t>> data(W, std::vector<uint8_t>(bench.N(), 0));
  std::vector<std::vector<uint8_t>> meas(W, std::vector<uint8_t>(bench.M(), 0));
  data[2][bench.rng().below(bench.N())] = 1;
  bench.add_experiment(cqbp::make_experiment_from_errors(bench.build(), data, meas), 0);
  data[2].assign(bench.N(), 0);
  meas[1][bench.rng().below(bench.M())] = 1;
  bench.add_experiment(cqbp::make_experiment_from_errors(bench.build(), data, meas), 0);
  bench.add_experiment(cqbp::make_experiment(bench.build(), 1, 0.0, 0.0, seed + 1), 0);
  bench.run(200000);
  int first = 0;
  for (const cqbp::WindowResult& result : bench.expected()) first += result.converged && result.iterations == 1;
  stimulus(bench, first == static_cast<int>(bench.expected().size()) && first > 0,
           "every window converges at iteration 1");
  return finish(bench, "bp_first_iteration");
}

bool test_bp_at_limit(const Options& options) {
  uint64_t seed = seed_of(options, 301);
  Bench bench(options, seed);
  bench.reset(3);
  int rounds = 2 * bench.W();

  // A window converging late at the maximum limit, then decoded with the
  // limit set to that iteration
  Found found;
  int limit = 0;
  for (uint64_t s = seed * 100; s < seed * 100 + 400 && limit == 0; s += 20) {
    Found late;
    auto wanted = [](const cqbp::WindowResult& r) { return r.converged && r.iterations >= 3; };
    if (!search(bench, rounds, 0.02, 0.02, defaults(bench), s, 20, wanted, late)) continue;
    int n = late.result.iterations;
    cqbp::Settings at = defaults(bench, n);
    std::vector<cqbp::WindowResult> results = bench.model().decode_experiment(late.experiment.rounds, at);
    for (const cqbp::WindowResult& r : results) {
      if (r.converged && r.iterations == n) {
        found = late;
        found.window = r.window;
        found.result = r;
        limit = n;
        break;
      }
    }
  }
  if (!stimulus(bench, limit > 0, "a window converging at its iteration limit")) return finish(bench, "bp_at_limit");
  describe("converges at the limit", found, 0.02);
  write_settings(bench, defaults(bench, limit));
  bench.add_experiment(found.experiment, 0);
  bench.run(200000);
  return finish(bench, "bp_at_limit");
}

// ============================================================================
// OSD
// ============================================================================
bool test_osd_limit_one(const Options& options) {
  uint64_t seed = seed_of(options, 401);
  Bench bench(options, seed);
  bench.reset(3);
  write_settings(bench, defaults(bench, 1));
  int W = bench.W();
  for (int e = 0; e < 3; ++e) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), 2 * W + e, 0.01, 0.01, seed * 10 + e), 0);
  }
  bench.run(300000);
  stimulus(bench, bench.tally().osd > 0, "OSD runs in some window");
  return finish(bench, "osd_limit_one");
}

// One dense window of a wanted outcome, found with the model and sent alone
bool osd_outcome(const Options& options, uint64_t fallback, const std::string& name, int limit,
                 const std::function<bool(const Bench&, const cqbp::WindowResult&)>& wanted) {
  uint64_t seed = seed_of(options, fallback);
  Bench bench(options, seed);
  bench.reset(3);
  cqbp::Settings settings = defaults(bench, limit);
  Found found;
  double rate = 0;
  auto predicate = [&bench, &wanted](const cqbp::WindowResult& r) { return wanted(bench, r); };
  if (!stimulus(bench, search_dense(bench, bench.W() + bench.C(), settings, seed * 1000, 40, predicate, found, &rate),
                "no window with the wanted outcome")) {
    return finish(bench, name);
  }
  describe(name.c_str(), found, rate);
  write_settings(bench, settings);
  bench.add_experiment(found.experiment, 0);
  bench.run(200000);
  return finish(bench, name);
}

bool test_osd_consistent(const Options& options) {
  return osd_outcome(options, 501, "osd_consistent", 1, [](const Bench&, const cqbp::WindowResult& r) {
    return r.osd_ran && r.reasons == 0 && r.candidates > 8;
  });
}

bool test_osd_inconsistent(const Options& options) {
  return osd_outcome(options, 502, "osd_inconsistent", 1, [](const Bench&, const cqbp::WindowResult& r) {
    return r.osd_ran && (r.reasons & cqbp::REASON_INCONSISTENT);
  });
}

bool test_osd_uncovered_k(const Options& options) {
  return osd_outcome(options, 503, "osd_uncovered_k", 1, [](const Bench&, const cqbp::WindowResult& r) {
    return r.osd_ran && r.uncovered && (r.reasons & cqbp::REASON_K_LIMIT);
  });
}

// Early candidates take every row, so the scan skips until E_MAX
bool test_osd_row_limit(const Options& options) {
  uint64_t seed = seed_of(options, 504);
  Bench bench(options, seed);
  bench.reset(3);
  cqbp::Settings settings;
  Found found;
  if (!stimulus(bench, search_row_exhaust(bench, seed * 1000, found, settings),
                "no constructed window stops at E_MAX with R_MAX rows in use")) {
    return finish(bench, "osd_row_limit");
  }
  describe("osd_row_limit", found, 0.0);
  write_settings(bench, settings);
  bench.add_experiment(found.experiment, 0);
  bench.run(200000);
  return finish(bench, "osd_row_limit");
}

bool test_osd_disabled(const Options& options) {
  uint64_t seed = seed_of(options, 601);
  Bench bench(options, seed);
  bench.reset(3);
  write_settings(bench, defaults(bench, 2, false));
  int W = bench.W();
  for (int e = 0; e < 3; ++e) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), W + 2 * e + 1, 0.015, 0.015, seed * 10 + e), 0);
  }
  bench.run(300000);
  stimulus(bench, bench.tally().unconverged > 0 && bench.tally().osd == 0, "unconverged windows without OSD");
  return finish(bench, "osd_disabled");
}

// ============================================================================
// OSD fold of a final window
// ============================================================================

// committed data correction over rounds first .. last - 1
std::vector<uint8_t> correction_parity(const Bench& bench, const cqbp::WindowResult& r, int first, int last) {
  int V = bench.build().V();
  std::vector<uint8_t> bits(bench.N(), 0);
  for (int u = first; u < last; ++u) {
    for (int q = 0; q < bench.N(); ++q) bits[q] ^= r.correction[u * V + q] & 1;
  }
  return bits;
}

// data qubits odd in both parts
std::vector<int> odd_both_sides(const std::vector<uint8_t>& low, const std::vector<uint8_t>& high) {
  std::vector<int> qubits;
  for (size_t q = 0; q < low.size(); ++q) {
    if (low[q] && high[q]) qubits.push_back(static_cast<int>(q));
  }
  return qubits;
}

// One data qubit flipped in a round below C and again in a round from C on
// of the experiment's final window, and a pair of data errors sharing a
// check in one round of that window, so that BP does not converge at
// iteration 1. When the final window is not the first, one measurement
// error in the round before it gives it a carry.
cqbp::Experiment fold_pattern(const Bench& bench, int rounds, uint64_t seed) {
  const cqbp::Model& model = bench.model();
  int C = bench.C(), N = bench.N(), M = bench.M();
  int first = (bench.windows_of(rounds) - 1) * C;
  int R = rounds - first;
  cqbp::Rng rng(seed);
  std::vector<std::vector<uint8_t>> data(rounds, std::vector<uint8_t>(N, 0));
  std::vector<std::vector<uint8_t>> meas(rounds, std::vector<uint8_t>(M, 0));
  int qubit = rng.below(N);
  data[first + rng.below(C)][qubit] ^= 1;
  data[first + C + rng.below(R - C)][qubit] ^= 1;
  int one = rng.below(N);
  int two = model.edge_qubit(model.qubit_check(one, 0), (model.qubit_edge(one, 0) + 1) % 6);
  int u = first + rng.below(R);
  data[u][one] ^= 1;
  data[u][two] ^= 1;
  if (first > 0) meas[first - 1][rng.below(M)] = 1;
  return cqbp::make_experiment_from_errors(bench.build(), data, meas);
}

std::string qubit_list(const std::vector<int>& qubits) {
  std::string text;
  for (int q : qubits) text += (text.empty() ? "" : " ") + std::to_string(q);
  return text;
}

// Two experiments at ITER_LIMIT 1: one of W rounds, a single final window of
// R = W, and one of W + C + 2 rounds, whose final window 2 holds R = W - C + 2
// rounds and takes a nonzero carry from window 1
bool test_osd_final_fold(const Options& options) {
  const std::string name = "osd_final_fold";
  uint64_t seed = seed_of(options, 511);
  Bench bench(options, seed);
  bench.reset(3);
  cqbp::Settings settings = defaults(bench, 1);
  int W = bench.W(), C = bench.C();
  std::vector<Found> chosen;
  for (int rounds : {W, W + C + 2}) {
    Found found;
    int found_carry = 0;
    std::vector<uint8_t> low, high;
    bool got = false;
    for (int t = 0; t < 40 && !got; ++t) {
      uint64_t pattern_seed = seed * 1000 + static_cast<uint64_t>(rounds) * 100 + t;
      cqbp::Experiment experiment = fold_pattern(bench, rounds, pattern_seed);
      std::vector<cqbp::WindowResult> results = bench.model().decode_experiment(experiment.rounds, settings);
      const cqbp::WindowResult& r = results.back();
      int carry = results.size() > 1 ? count_ones(results[results.size() - 2].carry) : 0;
      if (!r.final || !r.osd_ran || !r.consistent || r.reasons != 0 || r.rounds <= C) continue;
      if (r.window > 0 && carry == 0) continue;
      low = correction_parity(bench, r, 0, C);
      high = correction_parity(bench, r, C, r.rounds);
      if (odd_both_sides(low, high).empty()) continue;
      found.experiment = experiment;
      found.window = r.window;
      found.seed = pattern_seed;
      found.result = r;
      found_carry = carry;
      got = true;
    }
    if (!stimulus(bench, got,
                  "no final window of " + std::to_string(rounds) + " rounds commits a consistent OSD solution "
                      "with a data qubit odd in the rounds below C and odd in the rounds from C on" +
                      (rounds > W ? " and a carry into it" : ""))) {
      return finish(bench, name);
    }
    describe(name.c_str(), found, 0.0);

    // The frame sent is the XOR of the two parts and differs from their OR
    const cqbp::WindowResult& r = found.result;
    std::vector<uint8_t> xor_frame(bench.N()), or_frame(bench.N());
    for (int q = 0; q < bench.N(); ++q) {
      xor_frame[q] = low[q] ^ high[q];
      or_frame[q] = low[q] | high[q];
    }
    std::vector<int> both = odd_both_sides(low, high);
    std::printf("  %s: %zu rounds, window %d of R = %d rounds from round %d, carry of %d bits into it, data "
                "qubits odd on both sides of C: %s; frame of %d bits, flips 0x%03x, OR of the two parts %d bits, "
                "flips 0x%03x\n",
                name.c_str(), found.experiment.rounds.size(), r.window, r.rounds, r.first_round, found_carry,
                qubit_list(both).c_str(), count_ones(r.frame), r.flips, count_ones(or_frame),
                bench.model().logical_flips(or_frame));
    if (r.frame != xor_frame) bench.fail("testbench: the model's frame is not the XOR of its rounds");
    if (!stimulus(bench, r.frame != or_frame, "a frame that differs from the OR of its two parts")) {
      return finish(bench, name);
    }
    chosen.push_back(found);
  }

  write_settings(bench, settings);
  for (const Found& found : chosen) bench.add_experiment(found.experiment, 0);
  bench.run(200000);
  stimulus(bench, bench.windows_checked() == static_cast<int>(bench.expected().size()) &&
                      bench.tally().osd_ok >= static_cast<int>(chosen.size()),
           "every window checked, the found final windows among them with a consistent OSD");
  return finish(bench, name);
}

// ============================================================================
// Experiment lengths and streams
// ============================================================================
bool test_lengths(const Options& options) {
  uint64_t seed = seed_of(options, 701);
  Bench bench(options, seed);
  bench.reset(3);
  bench.set_ready(ReadyMode::Random, 0.8);
  bench.set_valid_gaps(0.2);
  for (int rounds = 1; rounds <= 3 * bench.W(); ++rounds) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), rounds, 0.01, 0.01, seed * 100 + rounds), 0);
  }
  bench.run(2000000);
  stimulus(bench, bench.experiments_residual() == 3 * bench.W(),
           std::to_string(bench.experiments_residual()) + " of " + std::to_string(3 * bench.W()) +
               " experiments valid with their residual syndrome checked");
  return finish(bench, "lengths");
}

bool test_back_to_back(const Options& options) {
  uint64_t seed = seed_of(options, 801);
  Bench bench(options, seed);
  bench.reset(3);
  const int lengths[] = {1, 2, 3, 1, 4, 2, 1, 5, 3, 2, 1, 1, 2 * bench.W(), 3, 1};
  int index = 0;
  for (int rounds : lengths) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), rounds, 0.01, 0.01, seed * 100 + index++), 0);
  }
  bench.run(1000000);
  return finish(bench, "back_to_back");
}

bool test_four_round_stream(const Options& options) {
  uint64_t seed = seed_of(options, 901);
  Bench bench(options, seed);
  bench.reset(3);
  bench.require_ready_high(true);
  for (int e = 0; e < 8; ++e) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), 4, 0.01, 0.01, seed * 100 + e), kPaced);
  }
  bench.run(400000);
  return finish(bench, "four_round_stream");
}

// One experiment of more windows than the segment field counts, so the
// segment index wraps from 31 to 0
bool test_segment_wrap(const Options& options) {
  uint64_t seed = seed_of(options, 951);
  Bench bench(options, seed);
  bench.reset(3);
  int rounds = bench.W() + 33 * bench.C();
  bench.add_experiment(cqbp::make_experiment(bench.build(), rounds, 0.005, 0.005, seed), 0);
  bench.run(2000000);
  stimulus(bench, static_cast<int>(bench.expected().size()) > 32, "more than 32 windows in one experiment");
  return finish(bench, "segment_wrap");
}

// m_frame held while several windows are decoded, then drained
bool test_frame_hold(const Options& options) {
  uint64_t seed = seed_of(options, 1001);
  Bench bench(options, seed);
  bench.reset(3);
  int W = bench.W();
  for (int e = 0; e < 4; ++e) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), 3 * W + e, 0.01, 0.01, seed * 100 + e), 0);
  }
  bench.hold_output(true);
  int target = bench.planned_beats();
  bench.run_until([&] { return bench.syn_stall_cycles() > 2000 || bench.accepted_beats() == target; }, 200000,
                  "the ring to fill");
  int held = bench.windows_started();
  stimulus(bench, bench.segments_received() == 0 && bench.syn_stall_cycles() > 0 && held >= 2,
           "several windows decoded and s_syn stalled while m_frame is held (" + std::to_string(held) +
               " windows started)");
  bench.hold_output(false);
  bench.run(400000);
  return finish(bench, "frame_hold");
}

// ============================================================================
// Protocol errors
// ============================================================================
bool protocol_error(const Options& options, uint64_t fallback, const std::string& name, bool tuser, bool tlast) {
  uint64_t seed = seed_of(options, fallback);
  Bench bench(options, seed);
  bench.reset(3);
  bench.apb_write(bpreg::kIrqEnable, bpreg::kErrProtocol);
  bench.run_apb();
  int W = bench.W();
  cqbp::Experiment first = cqbp::make_experiment(bench.build(), W + bench.C() + 1, 0.01, 0.01, seed);
  bench.add_experiment(closing(first.rounds, tuser, tlast), first.data_error_total, 0);
  bench.add_experiment(cqbp::make_experiment(bench.build(), W - 1, 0.01, 0.01, seed + 1), 0);
  cqbp::Experiment short_one = cqbp::make_experiment(bench.build(), 1, 0.0, 0.0, seed + 2);
  bench.add_experiment(closing(short_one.rounds, tuser, tlast), short_one.data_error_total, 0);
  bench.run(200000);
  stimulus(bench, bench.tally().protocol == 2, "two segments with the protocol reason");
  stimulus(bench, (bench.shadow_errors() & bpreg::kErrProtocol) != 0, "ERRORS.protocol expected set");
  if (!bench.dut().irq) bench.fail("irq low with ERRORS.protocol and its enable set");
  bool ok = finish(bench, name);

  // W1C clears the bit and irq
  bench.apb_write(bpreg::kErrors, bpreg::kErrProtocol | bpreg::kErrDecode);
  bench.apb_expect(bpreg::kErrors, 0xffffffffu, 0, "ERRORS after W1C");
  bench.run_apb();
  bench.run_cycles(2);
  if (bench.dut().irq) bench.fail("irq high after ERRORS was cleared");
  return ok && !bench.failed();
}

bool test_protocol_tuser(const Options& options) { return protocol_error(options, 1101, "protocol_tuser", true, false); }

bool test_protocol_tlast(const Options& options) { return protocol_error(options, 1102, "protocol_tlast", false, true); }

// ============================================================================
// Settings written mid-stream
// ============================================================================
cqbp::Settings random_settings(Bench& bench) {
  cqbp::Settings settings;
  cqbp::Rng& rng = bench.rng();
  settings.llr_data = 1 + rng.below(127);
  settings.llr_meas = 1 + rng.below(127);
  settings.limit = 1 + rng.below(bench.I_MAX());
  settings.scale = rng.below(5);
  settings.osd = rng.chance(0.7);
  return settings;
}

void queue_settings(Bench& bench, const cqbp::Settings& settings, int which) {
  switch (which) {
    case 0:
      bench.apb_write(bpreg::kLlr, bpreg::llr_value(settings.llr_data, settings.llr_meas));
      break;
    case 1:
      bench.apb_write(bpreg::kIterLimit, static_cast<uint32_t>(settings.limit));
      break;
    case 2:
      bench.apb_write(bpreg::kScale, static_cast<uint32_t>(settings.scale));
      break;
    default:
      bench.apb_write(bpreg::kCtrl, ctrl_value(true, settings.osd));
      break;
  }
}

bool test_settings_mid_stream(const Options& options) {
  uint64_t seed = seed_of(options, 1201);
  Bench bench(options, seed);
  bench.reset(3);
  bench.set_valid_gaps(0.5);
  int W = bench.W();
  for (int e = 0; e < 6; ++e) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), 2 * W + 3 * e, 0.012, 0.012, seed * 100 + e), 0);
  }

  // Writes at random cycles, and some at observed window starts
  uint64_t when = bench.cycle();
  for (int w = 0; w < 40; ++w) {
    when += 50 + bench.rng().below(600);
    cqbp::Settings settings = random_settings(bench);
    int which = bench.rng().below(4);
    bench.at_cycle(when, [&bench, settings, which] { queue_settings(bench, settings, which); });
  }
  for (int k = 1; k < 12; k += 2) {
    cqbp::Settings settings = random_settings(bench);
    bench.at_window_start(k, [&bench, settings] {
      for (int which = 0; which < 4; ++which) queue_settings(bench, settings, which);
    });
  }
  bench.run(1000000);

  // Windows of one experiment decoded with different settings
  int changed = 0;
  const std::vector<WindowStart>& starts = bench.starts();
  for (size_t k = 1; k < starts.size(); ++k) {
    const cqbp::Settings& a = starts[k - 1].settings;
    const cqbp::Settings& b = starts[k].settings;
    changed += a.llr_data != b.llr_data || a.llr_meas != b.llr_meas || a.limit != b.limit || a.scale != b.scale ||
               a.osd != b.osd;
  }
  std::printf("  settings changed between %d of %zu window starts\n", changed, starts.size());
  stimulus(bench, changed >= 5, "settings change between windows");
  return finish(bench, "settings_mid_stream");
}

// A write of ITER_LIMIT whose access phase falls one cycle before, in, or
// one cycle after window 1's start. A dry run finds the start cycle, and the
// same seed and stimulus reach it again up to the write.
bool test_settings_at_start(const Options& options) {
  uint64_t seed = seed_of(options, 1251);
  bool ok = true;
  const int offsets[] = {-1, 0, 1};
  for (int offset : offsets) {
    auto prepare = [&](Bench& bench, Found& found) {
      bench.reset(3);
      auto slow = [](const cqbp::WindowResult& r) { return r.window == 1 && r.iterations > 1; };
      bool got = search(bench, 2 * bench.W(), 0.02, 0.02, defaults(bench), seed * 100, 200, slow, found);
      if (got) bench.add_experiment(found.experiment, 0);
      return got;
    };
    Bench dry(options, seed);
    Found found;
    if (!prepare(dry, found)) {
      stimulus(dry, false, "a second window needing more than one iteration");
      return finish(dry, "settings_at_start");
    }
    dry.run(200000);
    if (dry.starts().size() < 2) return finish(dry, "settings_at_start");
    uint64_t start = dry.starts()[1].cycle;

    // The setup phase goes out in the cycle before the access phase
    Bench bench(options, seed);
    prepare(bench, found);
    uint64_t access = start + offset;
    bench.at_cycle(access - 1, [&bench] { bench.apb_write(bpreg::kIterLimit, 1); });
    bench.run(200000);
    int expected = offset < 0 ? 1 : bench.I_MAX();
    if (bench.starts().size() < 2 || bench.starts()[1].cycle != start) {
      bench.fail("window 1 did not start in the dry run's cycle " + std::to_string(start));
    } else if (bench.starts()[1].settings.limit != expected) {
      bench.fail("window 1 sampled limit " + std::to_string(bench.starts()[1].settings.limit) + " for a write " +
                 std::to_string(offset) + " cycles from its start, expected " + std::to_string(expected));
    }
    std::printf("  write access %+d cycles from the start of window 1 (cycle %llu): limit %d\n", offset,
                static_cast<unsigned long long>(start), expected);
    ok = finish(bench, "settings_at_start") && ok;
  }
  return ok;
}

// ============================================================================
// Registers
// ============================================================================
uint32_t params_value(const Bench& bench) {
  const cqbp::Build& b = bench.build();
  return static_cast<uint32_t>(b.M()) | (static_cast<uint32_t>(b.W) << 8) | (static_cast<uint32_t>(b.C) << 16) |
         (static_cast<uint32_t>(b.check_type) << 24) | (static_cast<uint32_t>(b.code) << 25);
}

uint32_t limits_value(const Bench& bench) {
  const cqbp::Build& b = bench.build();
  return static_cast<uint32_t>(b.K_MAX) | (static_cast<uint32_t>(b.R_MAX) << 10) |
         (static_cast<uint32_t>(b.E_MAX) << 20);
}

// Each value written to ITER_LIMIT and read back. A wrong read fails once,
// with the first one and the count, so a sweep does not flood the log.
void sweep_iter_limit(Bench& bench, const std::vector<uint32_t>& writes) {
  struct Mismatch {
    int count = 0;
    uint32_t written = 0, expected = 0, got = 0;
  };
  auto mismatch = std::make_shared<Mismatch>();
  for (uint32_t written : writes) {
    uint32_t expected = static_cast<uint32_t>(bench.stored_limit(written));
    bench.apb_write(bpreg::kIterLimit, written);
    bench.apb_read(bpreg::kIterLimit, [mismatch, written, expected](uint32_t got, bool) {
      if (got == expected) return;
      if (mismatch->count++ == 0) {
        mismatch->written = written;
        mismatch->expected = expected;
        mismatch->got = got;
      }
    });
  }
  bench.run_apb(8 * writes.size() + 100);
  std::printf("  ITER_LIMIT written and read back with %zu values, %d wrong\n", writes.size(), mismatch->count);
  if (mismatch->count > 0) {
    bench.fail("register ITER_LIMIT at " + hex(bpreg::kIterLimit) + ": " + std::to_string(mismatch->count) +
               " of " + std::to_string(writes.size()) + " reads wrong, first after a write of " +
               hex(mismatch->written) + ": expected " + hex(mismatch->expected) + " got " +
               hex(mismatch->got));
  }
}

void expect_reset_values(Bench& bench) {
  bench.apb_expect(bpreg::kId, 0xffffffffu, bpreg::kIdValue, "ID");
  bench.apb_expect(bpreg::kParams, 0xffffffffu, params_value(bench), "PARAMS");
  bench.apb_expect(bpreg::kLimits, 0xffffffffu, limits_value(bench), "LIMITS");
  bench.apb_expect(bpreg::kCtrl, 0xffffffffu, bpreg::kCtrlReset, "CTRL");
  bench.apb_expect(bpreg::kLlr, 0xffffffffu, bpreg::kLlrReset, "LLR");
  bench.apb_expect(bpreg::kIterLimit, 0xffffffffu, static_cast<uint32_t>(bench.I_MAX()), "ITER_LIMIT");
  bench.apb_expect(bpreg::kScale, 0xffffffffu, bpreg::kScaleReset, "SCALE");
  bench.apb_expect(bpreg::kStatus, 0xffffffffu, 0, "STATUS");
  bench.apb_expect(bpreg::kErrors, 0xffffffffu, 0, "ERRORS");
  bench.apb_expect(bpreg::kIrqEnable, 0xffffffffu, 0, "IRQ_ENABLE");
  bench.apb_expect(bpreg::kCntClear, 0xffffffffu, 0, "CNT_CLEAR");
  for (uint32_t addr = bpreg::kCntWindows; addr <= bpreg::kCntRounds; addr += 4) {
    bench.apb_expect(addr, 0xffffffffu, 0, "counter " + std::to_string(addr));
  }
}

bool test_register_reset(const Options& options) {
  uint64_t seed = seed_of(options, 1301);
  Bench bench(options, seed);
  bench.reset(2);
  expect_reset_values(bench);
  bench.run_apb(4000);

  // Change every writable register, then reset and read again
  bench.apb_write(bpreg::kCtrl, 0);
  bench.apb_write(bpreg::kLlr, bpreg::llr_value(5, 99));
  bench.apb_write(bpreg::kIterLimit, 7);
  bench.apb_write(bpreg::kScale, 4);
  bench.apb_write(bpreg::kIrqEnable, 3);
  bench.run_apb();
  bench.reset(5);
  expect_reset_values(bench);
  bench.run_apb(4000);
  bench.summary("register_reset");
  return !bench.failed();
}

bool test_register_access(const Options& options) {
  uint64_t seed = seed_of(options, 1401);
  Bench bench(options, seed);
  bench.reset(3);
  int imax = bench.I_MAX();

  // Read-write fields and the bits that read as zero
  bench.apb_write(bpreg::kCtrl, 0xfffffffeu);
  bench.apb_expect(bpreg::kCtrl, 0xffffffffu, bpreg::kCtrlOsd, "CTRL after 0xfffffffe");
  bench.apb_write(bpreg::kCtrl, 0xffffffffu);
  bench.apb_expect(bpreg::kCtrl, 0xffffffffu, 3, "CTRL after 0xffffffff");
  const int llrs[][2] = {{1, 127}, {127, 1}, {64, 33}, {18, 18}};
  for (const auto& llr : llrs) {
    bench.apb_write(bpreg::kLlr, bpreg::llr_value(llr[0], llr[1]));
    bench.apb_expect(bpreg::kLlr, 0xffffffffu, bpreg::llr_value(llr[0], llr[1]), "LLR");
  }

  // ITER_LIMIT over every value of bits 8:0, then with high bits set
  std::vector<uint32_t> writes;
  for (uint32_t v = 0; v <= 0x1ffu; ++v) writes.push_back(v);
  for (uint32_t high : {0x80000000u, 0x5a5a5a00u, 0xffffff00u}) {
    for (uint32_t low : {0x00u, 0x01u, static_cast<uint32_t>(imax), 0x40u, 0x80u, 0x85u, 0xffu}) {
      writes.push_back(high | low);
    }
  }
  sweep_iter_limit(bench, writes);

  for (uint32_t scale = 0; scale <= 4; ++scale) {
    bench.apb_write(bpreg::kScale, scale);
    bench.apb_expect(bpreg::kScale, 0xffffffffu, scale, "SCALE");
  }
  bench.apb_write(bpreg::kIrqEnable, 0xffffffffu);
  bench.apb_expect(bpreg::kIrqEnable, 0xffffffffu, 3, "IRQ_ENABLE after 0xffffffff");
  bench.apb_write(bpreg::kIrqEnable, 0);
  bench.run_apb(4000);

  // Read-only registers ignore writes without error
  bench.apb_write(bpreg::kCtrl, bpreg::kCtrlReset);
  bench.apb_write(bpreg::kLlr, bpreg::kLlrReset);
  bench.apb_write(bpreg::kIterLimit, static_cast<uint32_t>(imax));
  bench.apb_write(bpreg::kScale, bpreg::kScaleReset);
  const uint32_t read_only[] = {bpreg::kId, bpreg::kParams, bpreg::kLimits, bpreg::kStatus, bpreg::kCntWindows,
                                bpreg::kCntConverged, bpreg::kCntOsdRuns, bpreg::kCntOsdInconsist,
                                bpreg::kCntOsdKLimit, bpreg::kCntOsdRowLimit, bpreg::kCntInvalid,
                                bpreg::kCntIterations, bpreg::kCntRounds};
  for (uint32_t addr : read_only) bench.apb_write(addr, 0xa5a5a5a5u, 0);
  bench.run_apb(4000);
  expect_reset_values(bench);
  bench.run_apb(4000);

  // ERRORS is write-one-to-clear: a protocol error and a decode error first
  Found found;
  cqbp::Settings settings = defaults(bench, 1, false);
  auto unconverged = [](const cqbp::WindowResult& r) { return (r.reasons & cqbp::REASON_UNCONVERGED) != 0; };
  stimulus(bench, search(bench, bench.C(), 0.03, 0.03, settings, seed * 100, 50, unconverged, found),
           "an unconverged window");
  write_settings(bench, settings);
  bench.add_experiment(found.experiment, 0);
  cqbp::Experiment single = cqbp::make_experiment(bench.build(), 1, 0.0, 0.0, seed);
  bench.add_experiment(closing(single.rounds, true, false), single.data_error_total, 0);
  bench.run(100000);
  uint32_t both = bpreg::kErrProtocol | bpreg::kErrDecode;
  bench.apb_expect(bpreg::kErrors, 0xffffffffu, both, "ERRORS after both errors");
  bench.apb_write(bpreg::kErrors, 0);
  bench.apb_expect(bpreg::kErrors, 0xffffffffu, both, "ERRORS after writing 0");
  bench.apb_write(bpreg::kErrors, bpreg::kErrProtocol);
  bench.apb_expect(bpreg::kErrors, 0xffffffffu, bpreg::kErrDecode, "ERRORS after clearing protocol");
  bench.apb_write(bpreg::kErrors, 0xfffffffcu | bpreg::kErrDecode);
  bench.apb_expect(bpreg::kErrors, 0xffffffffu, 0, "ERRORS after clearing decode");
  bench.run_apb(4000);

  // CNT_CLEAR reads as zero, and a write of 0 clears nothing
  bench.apb_expect(bpreg::kCntWindows, 0xffffffffu, 2, "CNT_WINDOWS before the clear");
  bench.apb_write(bpreg::kCntClear, 0);
  bench.apb_expect(bpreg::kCntRounds, 0xffffffffu, static_cast<uint32_t>(found.experiment.rounds.size() + 1),
                   "CNT_ROUNDS after writing 0 to CNT_CLEAR");
  bench.apb_write(bpreg::kCntClear, 1);
  bench.apb_expect(bpreg::kCntClear, 0xffffffffu, 0, "CNT_CLEAR");
  bench.run_apb(4000);

  // A window at ITER_LIMIT written as 0x82, which stores I_MAX
  Found slow;
  cqbp::Settings at_max = defaults(bench, 0, false);
  auto beyond_two = [](const cqbp::WindowResult& r) { return r.iterations > 2; };
  if (stimulus(bench, search(bench, 2 * bench.W(), 0.02, 0.02, at_max, seed * 100 + 50, 200, beyond_two, slow),
               "a window needing more than two iterations")) {
    describe("more than two iterations at I_MAX", slow, 0.02);
    bench.apb_write(bpreg::kIterLimit, 0x82);
    bench.apb_expect(bpreg::kIterLimit, 0xffffffffu, static_cast<uint32_t>(imax), "ITER_LIMIT after 0x82");
    bench.run_apb();
    bench.add_experiment(slow.experiment, 0);
    bench.run(200000);
  }
  return finish(bench, "register_access");
}

// Addresses off the map and refused values answer with pslverr and change
// nothing
bool test_register_errors(const Options& options) {
  uint64_t seed = seed_of(options, 1501);
  Bench bench(options, seed);
  bench.reset(3);
  const uint32_t off_map[] = {0x050, 0x054, 0x080, 0x100, 0x400, 0x7fc, 0x800, 0xffc, 0x001, 0x002, 0x00e, 0x013};
  for (uint32_t addr : off_map) {
    bench.apb_read(addr, nullptr, 1);
    bench.apb_write(addr, 0, 1);
  }
  const uint32_t llr_refused[] = {bpreg::llr_value(0, 18), bpreg::llr_value(18, 0), bpreg::llr_value(128, 18),
                                  bpreg::llr_value(18, 128), bpreg::llr_value(255, 255), 0};
  for (uint32_t value : llr_refused) bench.apb_write(bpreg::kLlr, value, 1);
  for (uint32_t scale = 5; scale <= 7; ++scale) bench.apb_write(bpreg::kScale, scale, 1);
  bench.run_apb(4000);
  expect_reset_values(bench);
  bench.run_apb(4000);

  // A refused write after an accepted one keeps the accepted value
  bench.apb_write(bpreg::kLlr, bpreg::llr_value(40, 50), 0);
  bench.apb_write(bpreg::kLlr, bpreg::llr_value(40, 0), 1);
  bench.apb_expect(bpreg::kLlr, 0xffffffffu, bpreg::llr_value(40, 50), "LLR after a refused write");
  bench.apb_write(bpreg::kScale, 3, 0);
  bench.apb_write(bpreg::kScale, 6, 1);
  bench.apb_expect(bpreg::kScale, 0xffffffffu, 3, "SCALE after a refused write");
  bench.run_apb(4000);

  // The refused settings are not used by the next window
  bench.add_experiment(cqbp::make_experiment(bench.build(), bench.W() + 1, 0.01, 0.01, seed), 0);
  bench.run(100000);
  return finish(bench, "register_errors");
}

// STATUS ring occupancy while rounds wait, before any window starts and with
// the ring full behind a held m_frame
bool test_status_ring(const Options& options) {
  uint64_t seed = seed_of(options, 2101);
  Bench bench(options, seed);
  bench.reset(3);
  int W = bench.W();
  int ring = W + 2 * bench.C();
  uint32_t mask = bpreg::kStatusRingMask;

  // Paced rounds: window 0 cannot start before round W - 1, so every
  // accepted round is still in the ring
  bench.add_experiment(cqbp::make_experiment(bench.build(), 3 * W, 0.01, 0.01, seed * 100), kPaced);
  for (int beat = 0; beat < W - 1; ++beat) {
    uint32_t value = static_cast<uint32_t>(beat + 1) << bpreg::kStatusRingShift;
    bench.at_accept(beat, [&bench, mask, value, beat] {
      bench.apb_expect(bpreg::kStatus, mask, value, "STATUS ring after round " + std::to_string(beat));
    });
  }

  // Back to back behind a held m_frame until s_syn stalls on a full ring
  bench.add_experiment(cqbp::make_experiment(bench.build(), 3 * W, 0.01, 0.01, seed * 100 + 1), 0);
  bench.hold_output(true);
  int target = bench.planned_beats();
  bench.run_until([&] { return bench.syn_stall_cycles() > 1000 || bench.accepted_beats() == target; }, 400000,
                  "the ring to fill");
  if (stimulus(bench, bench.syn_stall_cycles() > 1000 && bench.segments_received() == 0,
               "s_syn stalled while m_frame is held")) {
    bench.apb_expect(bpreg::kStatus, mask, static_cast<uint32_t>(ring) << bpreg::kStatusRingShift,
                     "STATUS ring when full");
    bench.run_apb();
  }
  bench.hold_output(false);
  bench.run(400000);
  return finish(bench, "status_ring");
}

// ============================================================================
// Ring and commit timing
// ============================================================================
// A round accepted in the cycle that a commit frees ring slots. Rounds
// without errors come 4 cycles apart, except the round after a window's last
// round. In a first experiment that round waits long enough to give the
// delay from a window's last round to its free. In a second one it is aimed
// at that delay, a cycle later from window to window.
bool test_accept_at_free(const Options& options) {
  uint64_t seed = seed_of(options, 2201);
  Bench bench(options, seed);
  bench.reset(3);
  int W = bench.W(), C = bench.C();
  const int paced = 4, slow = 100;
  auto send = [&](int windows, uint64_t experiment_seed, const std::function<int(int)>& after_window) {
    int rounds = W + windows * C;
    int first = bench.planned_beats();
    bench.add_experiment(cqbp::make_experiment(bench.build(), rounds, 0.0, 0.0, experiment_seed), paced);
    for (int k = 0; k < windows; ++k) {
      bench.set_interval(first + bench.window_last_round(rounds, k) + 1, after_window(k));
    }
    bench.run(100000);
    return first + bench.window_last_round(rounds, 1);
  };

  int last = send(2, seed, [slow](int) { return slow; });
  if (!stimulus(bench, bench.free_cycles().size() >= 2, "ring frees of the measuring experiment")) {
    return finish(bench, "accept_at_free");
  }
  int delay = static_cast<int>(bench.free_cycles()[1] - bench.accept_cycle(last));
  std::printf("  accept_at_free: a window's free %d cycles after its last round\n", delay);
  if (!stimulus(bench, delay > 2 && delay < slow, "a free between two rounds")) return finish(bench, "accept_at_free");

  send(5, seed + 1, [delay](int k) { return delay + k - 2; });
  std::printf("  accept_at_free: %d rounds accepted in a free cycle\n", bench.accepts_at_free());
  stimulus(bench, bench.accepts_at_free() > 0, "a round accepted in the cycle of a ring free");
  return finish(bench, "accept_at_free");
}

// An OSD window whose commit waits for the segment ahead, held on m_frame.
// The commit must not start before that segment's status beat is taken. The
// first pass holds the segment past the bounds of the window's steps ahead
// of its commit, as given by its iterations and examined variables. If
// the solution stream ends while it is held, the passes after it release the
// segment so that the commit starts 2, 4 and 7 cycles after the stream's
// end. If the stream waits for the commit, no commit can start after its
// stream's end, and the test says so.
bool test_osd_commit_held(const Options& options) {
  uint64_t seed = seed_of(options, 2301);
  Bench bench(options, seed);
  bench.reset(3);
  cqbp::Settings settings = defaults(bench, 1);
  Found found;
  double rate = 0;
  auto consistent = [](const cqbp::WindowResult& r) { return r.final && r.osd_ran && r.reasons == 0; };
  if (!stimulus(bench, search_dense(bench, bench.W(), settings, seed * 1000, 40, consistent, found, &rate),
                "no single window with a consistent OSD")) {
    return finish(bench, "osd_commit_held");
  }
  describe("osd_commit_held", found, rate);
  write_settings(bench, settings);
  cqbp::Experiment lead = cqbp::make_experiment(bench.build(), 1, 0.0, 0.0, seed);

  // One pass, the segment ahead released `release` cycles after the OSD
  // window starts
  uint64_t start = 0;
  size_t streams = 0;
  bool ended_held = false;
  auto pass = [&](int release) {
    bench.hold_output(true);
    int window = bench.planned_segments() + 1;
    bench.add_experiment(lead, 0);
    bench.add_experiment(found.experiment, 0);
    streams = bench.sol_done_cycles().size();
    bench.at_window_start(window, [&bench, &start, &streams, &ended_held, release] {
      start = bench.cycle();
      bench.at_cycle(start + release, [&bench, &streams, &ended_held] {
        ended_held = bench.sol_done_cycles().size() > streams;
        bench.hold_output(false);
      });
    });
    bench.run(100000);
    bool ok = bench.sol_done_cycles().size() > streams && !bench.osd_commit_cycles().empty();
    if (ok && bench.osd_commit_cycles().back() < start + release) {
      bench.fail("OSD commit started " + std::to_string(bench.osd_commit_cycles().back() - start) +
                 " cycles after the window start, before the segment ahead was released");
    }
    return ok;
  };

  const cqbp::Build& build = bench.build();
  int held = (build.W + 4) + found.result.iterations * (build.W + 8) + 1 + (build.W + found.result.examined + 16) +
             (2 * build.K_MAX + 8) + (build.K_MAX + 8);
  if (!stimulus(bench, pass(held), "an OSD commit after the held segment")) return finish(bench, "osd_commit_held");
  int end = static_cast<int>(bench.sol_done_cycles().back() - start);
  int commit = static_cast<int>(bench.osd_commit_cycles().back() - start);
  int columns = 0;
  for (uint8_t bit : found.result.correction) columns += bit & 1;
  std::printf("  osd_commit_held: segment ahead released %d cycles after the window start, stream of %d columns "
              "ended %d cycles after it (%s), commit started %d cycles after it\n",
              held, columns, end, ended_held ? "while held" : "after the release", commit);
  if (!ended_held) {
    std::printf("  osd_commit_held: the solution stream waits for the commit, so no commit starts after its "
                "stream's end\n");
    return finish(bench, "osd_commit_held");
  }

  int delay = commit - held;
  for (int gap : {2, 4, 7}) {
    if (bench.stopped()) break;
    pass(std::max(0, end + gap - delay));
    int measured = static_cast<int>(bench.osd_commit_cycles().back() - bench.sol_done_cycles().back());
    std::printf("  osd_commit_held: aimed at %d cycles, commit started %d cycles after the stream's end\n", gap,
                measured);
  }
  stimulus(bench, bench.streams_before_start() > 0, "an OSD commit start 1 to 8 cycles after its stream's end");
  return finish(bench, "osd_commit_held");
}

// ============================================================================
// Reset and enable
// ============================================================================
// Resets at random points of a stream, each followed by an access on every
// port in the first cycle after it
bool reset_stream(const Options& options, uint64_t fallback, const std::string& name, int shortest, int longest) {
  uint64_t seed = seed_of(options, fallback);
  Bench bench(options, seed);
  auto length = [&bench, shortest, longest] { return shortest + bench.rng().below(longest - shortest + 1); };
  bench.reset(length());
  int W = bench.W();
  for (int trial = 0; trial < 5 && !bench.stopped(); ++trial) {
    bench.set_ready(trial % 2 ? ReadyMode::Random : ReadyMode::Always, 0.6);
    write_settings(bench, defaults(bench, trial == 2 ? 1 : 0));
    for (int e = 0; e < 2; ++e) {
      bench.add_experiment(cqbp::make_experiment(bench.build(), 2 * W + e, 0.015, 0.015, seed * 100 + trial * 10 + e),
                           trial % 3 == 0 ? kPaced / 8 : 0);
    }
    bench.run_cycles(300 + bench.rng().below(5000));
    std::printf("  reset %d at cycle %llu: %d rounds in, %d windows started, %d segments out\n", trial,
                static_cast<unsigned long long>(bench.cycle()), bench.accepted_beats(), bench.windows_started(),
                bench.segments_received());

    // Setup phase in the last reset cycle, then the first round and the
    // access phase in the first cycle after it
    bench.apb_write(bpreg::kScale, 1, 0);
    bench.reset(length(), true);
    bench.add_experiment(cqbp::make_experiment(bench.build(), W + trial, 0.01, 0.01, seed * 100 + trial * 10 + 5), 0);
    bench.run(200000);
    bench.apb_expect(bpreg::kScale, 0xffffffffu, 1, "SCALE written in the first cycle");
    bench.run_apb();
    if (!bench.starts().empty() && bench.starts()[0].settings.scale != 1) {
      bench.fail("the first window after reset did not sample the write of the first cycle");
    }
    bench.check_idle_registers();
  }
  bench.summary(name);
  return !bench.failed();
}

bool test_reset_mid_stream(const Options& options) { return reset_stream(options, 1601, "reset_mid_stream", 2, 5); }

bool test_reset_one_cycle(const Options& options) { return reset_stream(options, 1651, "reset_one_cycle", 1, 1); }

// Resets of one cycle while window 1 of an experiment runs BP, runs OSD and
// sends its segment, with a nonzero carry held in each case. STATUS is read
// just before each reset, and a full run follows it.
bool test_reset_one_cycle_steps(const Options& options) {
  const std::string name = "reset_one_cycle_steps";
  uint64_t seed = seed_of(options, 1661);
  Bench bench(options, seed);
  bench.reset(3);
  int W = bench.W();
  cqbp::Settings settings = defaults(bench, 2);

  // Window 1 runs OSD, with a carry into it and out of it
  cqbp::Experiment chosen;
  std::vector<cqbp::WindowResult> results;
  bool have = false;
  double rate = 0;
  for (size_t r = 0; r < kDense.size() && !have; ++r) {
    for (int t = 0; t < 40 && !have; ++t) {
      chosen = cqbp::make_experiment(bench.build(), 2 * W + bench.C(), kDense[r], kDense[r], seed * 1000 + t);
      results = bench.model().decode_experiment(chosen.rounds, settings);
      have = results.size() >= 3 && results[1].osd_ran && count_ones(results[0].carry) > 0 &&
             count_ones(results[1].carry) > 0;
      rate = kDense[r];
    }
  }
  if (!stimulus(bench, have, "an experiment whose window 1 runs OSD with a carry in and out")) {
    return finish(bench, name);
  }
  std::printf("  %s: noise at p = q = %g, window 1 of %zu: iterations %d, osd %d, reasons %u, carry in %d, "
              "carry out %d bits\n",
              name.c_str(), rate, results.size(), results[1].iterations, results[1].osd_ran, results[1].reasons,
              count_ones(results[0].carry), count_ones(results[1].carry));

  uint32_t status = 0;
  auto read_status = [&bench, &status] {
    bench.apb_read(bpreg::kStatus, [&status](uint32_t data, bool) { status = data; });
    return bench.run_apb();
  };
  auto started = [&bench](int windows) {
    return bench.run_until([&bench, windows] { return bench.windows_started() >= windows; }, 100000,
                           "a window start");
  };

  const char* steps[] = {"BP", "OSD", "the commit"};
  for (int step = 0; step < 3 && !bench.stopped(); ++step) {
    bench.set_ready(ReadyMode::Always);
    write_settings(bench, settings);
    int base = bench.planned_segments();
    bench.add_experiment(chosen, 0);
    bool reached = false;
    status = 0;
    if (step == 0) {
      // Loading takes at most W + 4 cycles and two iterations at least
      // 2 * (W + 8), so BP runs in the cycles read here
      reached = started(base + 2) && count_ones(bench.starts()[base + 1].carry) > 0;
      bench.run_cycles(W + 6);
      reached = reached && read_status() && (status & bpreg::kStatusBusy) && !(status & bpreg::kStatusOsd);
    } else if (step == 1) {
      reached = started(base + 2) && count_ones(bench.starts()[base + 1].carry) > 0;
      for (int poll = 0; poll < 2000 && reached && !(status & bpreg::kStatusOsd); ++poll) reached = read_status();
      bench.run_cycles(3);
      reached = reached && read_status() && (status & bpreg::kStatusOsd);
    } else {
      // Window 1 commits once segment 0 is out, and its segment is held
      // after two beats
      reached = bench.run_until(
          [&bench, base] { return bench.windows_started() >= base + 2 && bench.segments_received() >= base + 1; },
          100000, "segment 0");
      bench.hold_output(true);
      reached = reached && bench.run_until([&bench] { return bench.dut().m_frame_tvalid != 0; }, 100000,
                                           "the commit of window 1");
      bench.hold_output(false);
      bench.run_cycles(2);
      bench.hold_output(true);
      reached = reached && read_status() && (status & bpreg::kStatusBusy) && bench.dut().m_frame_tvalid &&
                bench.segments_received() == base + 1;
      bench.hold_output(false);
    }
    int carry = bench.windows_started() > base ? count_ones(bench.starts().back().carry) : 0;
    std::printf("  reset in %s at cycle %llu: STATUS 0x%08x, %d windows of the experiment started, %d segments "
                "out, carry of %d bits at the last window start\n",
                steps[step], static_cast<unsigned long long>(bench.cycle()), status, bench.windows_started() - base,
                bench.segments_received() - base, carry);
    if (!stimulus(bench, reached, std::string("window 1 in ") + steps[step] + " at the reset")) break;
    bench.reset(1);

    write_settings(bench, defaults(bench));
    bench.add_experiment(cqbp::make_experiment(bench.build(), 2 * W + step, 0.015, 0.015, seed * 100 + step), 0);
    bench.run(200000);
    bench.check_idle_registers();
  }
  bench.summary(name);
  return !bench.failed();
}

bool test_enable_toggle(const Options& options) {
  uint64_t seed = seed_of(options, 1701);
  Bench bench(options, seed);
  bench.reset(3);
  bench.set_ready(ReadyMode::Random, 0.8);
  int W = bench.W();
  for (int e = 0; e < 4; ++e) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), 2 * W + 2 * e, 0.01, 0.01, seed * 100 + e),
                         e % 2 ? kPaced / 4 : 0);
  }
  uint64_t when = bench.cycle();
  for (int t = 0; t < 8; ++t) {
    when += 200 + bench.rng().below(1500);
    bool osd = true;
    bench.at_cycle(when, [&bench, osd] { bench.apb_write(bpreg::kCtrl, ctrl_value(false, osd)); });
    when += 100 + bench.rng().below(3000);
    bench.at_cycle(when, [&bench, osd] { bench.apb_write(bpreg::kCtrl, ctrl_value(true, osd)); });
  }
  bench.run(1000000);
  return finish(bench, "enable_toggle");
}

// Counters cleared mid-stream, irq from both error bits
bool test_counters_irq(const Options& options) {
  uint64_t seed = seed_of(options, 1801);
  Bench bench(options, seed);
  bench.reset(3);
  bench.apb_write(bpreg::kIrqEnable, bpreg::kErrDecode);
  write_settings(bench, defaults(bench, 1, false));
  int W = bench.W();
  for (int e = 0; e < 4; ++e) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), W + 3 * e, 0.02, 0.02, seed * 100 + e), 0);
  }
  cqbp::Experiment single = cqbp::make_experiment(bench.build(), 2, 0.0, 0.0, seed);
  bench.add_experiment(closing(single.rounds, false, true), single.data_error_total, 0);
  uint64_t when = bench.cycle();
  for (int t = 0; t < 6; ++t) {
    when += 300 + bench.rng().below(1200);
    bench.at_cycle(when, [&bench] { bench.apb_write(bpreg::kCntClear, 1); });
    bench.at_cycle(when + 100, [&bench] { bench.apb_write(bpreg::kErrors, bpreg::kErrDecode); });
    bench.at_cycle(when + 200, [&bench] { bench.apb_write(bpreg::kIrqEnable, bench.rng().below(4)); });
  }
  bench.run(400000);
  stimulus(bench, bench.tally().unconverged > 0, "decode errors");
  return finish(bench, "counters_irq");
}

// ============================================================================
// Measured targets
// ============================================================================
void report_latency(Bench& bench, const char* name) {
  const Latency& l = bench.latency();
  std::printf("  %s: %d windows (%d final, %d ran OSD), worst window start to status beat %llu cycles (segment %d, "
              "bound 1400), worst last round to status beat %llu cycles (segment %d, bound 2400)\n",
              name, l.windows, l.final_windows, l.osd_windows, static_cast<unsigned long long>(l.start_to_status),
              l.worst_start_segment, static_cast<unsigned long long>(l.last_round_to_status), l.worst_round_segment);
}

// 40 windows at one round per 400 cycles, then back-to-back experiments of
// four rounds or more, s_syn_tready never low
bool test_perf_stream(const Options& options) {
  uint64_t seed = seed_of(options, 1901);
  Bench bench(options, seed);
  bench.reset(3);
  bench.require_ready_high(true);
  write_settings(bench, defaults(bench));
  int W = bench.W(), C = bench.C();
  int rounds = W + 39 * C;  // 40 windows
  bench.add_experiment(cqbp::make_experiment(bench.build(), rounds, 0.01, 0.01, seed), kPaced);
  bench.run(static_cast<uint64_t>(rounds) * kPaced + 200000);
  report_latency(bench, "perf_stream paced");
  int windows = bench.segments_received();
  stimulus(bench, windows >= 40, "40 windows");

  for (int e = 0; e < 24; ++e) {
    int length = 4 + bench.rng().below(2 * W - 3);
    bench.add_experiment(cqbp::make_experiment(bench.build(), length, 0.01, 0.01, seed * 100 + e), kPaced);
  }
  bench.run(4000000);
  report_latency(bench, "perf_stream with back-to-back experiments");
  std::printf("  perf_stream: %d windows bit-exact, %llu s_syn stall cycles\n", bench.windows_checked(),
              static_cast<unsigned long long>(bench.syn_stall_cycles()));
  return finish(bench, "perf_stream");
}

// Every window's status beat within 1,400 cycles of its start and 2,400 of
// its last round, with OSD forced to E_MAX in some windows
bool test_perf_latency(const Options& options) {
  uint64_t seed = seed_of(options, 2001);
  Bench bench(options, seed);
  bench.reset(3);
  bench.enforce_latency(true);
  int W = bench.W();

  // Windows that stop at E_MAX under a short limit
  std::vector<Found> dense;
  for (int f = 0; f < 4; ++f) {
    Found found;
    cqbp::Settings forced;
    if (search_row_exhaust(bench, seed * 1000 + f * 97, found, forced)) {
      dense.push_back(found);
      describe("E_MAX window", found, 0.0);
    }
  }
  stimulus(bench, dense.size() == 4, "windows stopping at E_MAX");

  // Windows running every BP iteration and then OSD with elimination, the
  // longest path of the cycle budget
  std::vector<Found> heavy;
  auto eliminated = [](const cqbp::WindowResult& r) { return r.osd_ran && !r.converged && !r.uncovered; };
  for (int f = 0; f < 4; ++f) {
    Found found;
    double rate = 0;
    if (search_dense(bench, 2 * W, defaults(bench), seed * 3000 + f * 89, 20, eliminated, found, &rate)) {
      heavy.push_back(found);
      describe("full BP and OSD window", found, rate);
    }
  }
  stimulus(bench, heavy.size() == 4, "windows running every iteration and OSD elimination");

  // Paced noise and the heavy windows at the maximum limit, then the dense
  // experiments at their short limit, then noise again, every experiment's
  // settings written before its first round
  int e = 0;
  for (int n = 0; n < 5; ++n) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), W + 3 * n + 1, 0.01, 0.01, seed * 100 + e++), kPaced);
  }
  for (const Found& found : heavy) bench.add_experiment(found.experiment, kPaced);
  for (const Found& found : dense) bench.add_experiment(found.experiment, kPaced);
  for (int n = 0; n < 5; ++n) {
    bench.add_experiment(cqbp::make_experiment(bench.build(), 2 * W - n, 0.01, 0.01, seed * 100 + e++), kPaced);
  }
  int dense_first = 0;
  for (int n = 0; n < 5; ++n) dense_first += W + 3 * n + 1;
  for (const Found& found : heavy) dense_first += static_cast<int>(found.experiment.rounds.size());
  ApbOp limit_write;
  limit_write.write = true;
  limit_write.addr = bpreg::kIterLimit;
  int noise_again = dense_first;
  for (const Found& found : dense) {
    limit_write.data = static_cast<uint32_t>(found.result.settings.limit);
    bench.apb_before_beat(noise_again, limit_write);
    noise_again += static_cast<int>(found.experiment.rounds.size());
  }
  limit_write.data = static_cast<uint32_t>(bench.I_MAX());
  bench.apb_before_beat(noise_again, limit_write);
  bench.run(4000000);
  int emax = 0;
  for (const cqbp::WindowResult& r : bench.expected()) emax += r.osd_ran && r.examined == bench.build().E_MAX;
  std::printf("  perf_latency: %d windows ran OSD to E_MAX\n", emax);
  stimulus(bench, emax >= 4, "windows ran OSD to E_MAX");
  report_latency(bench, "perf_latency");
  return finish(bench, "perf_latency");
}

// ============================================================================
// Registry
// ============================================================================
void register_tests() {
  auto& registry = test_registry();
  registry.push_back({"noise", test_noise, "default"});
  registry.push_back({"bp_first_iteration", test_bp_first_iteration, "default"});
  registry.push_back({"bp_at_limit", test_bp_at_limit, "default"});
  registry.push_back({"osd_limit_one", test_osd_limit_one, "default"});
  registry.push_back({"osd_consistent", test_osd_consistent, "default"});
  registry.push_back({"osd_inconsistent", test_osd_inconsistent, "default"});
  registry.push_back({"osd_uncovered_k", test_osd_uncovered_k, "default"});
  registry.push_back({"osd_row_limit", test_osd_row_limit, "default"});
  registry.push_back({"osd_disabled", test_osd_disabled, "default"});
  registry.push_back({"osd_final_fold", test_osd_final_fold, "default"});
  registry.push_back({"lengths", test_lengths, "default"});
  registry.push_back({"back_to_back", test_back_to_back, "default"});
  registry.push_back({"four_round_stream", test_four_round_stream, "default"});
  registry.push_back({"segment_wrap", test_segment_wrap, "default"});
  registry.push_back({"frame_hold", test_frame_hold, "default"});
  registry.push_back({"protocol_tuser", test_protocol_tuser, "default"});
  registry.push_back({"protocol_tlast", test_protocol_tlast, "default"});
  registry.push_back({"settings_mid_stream", test_settings_mid_stream, "default"});
  registry.push_back({"settings_at_start", test_settings_at_start, "default"});
  registry.push_back({"register_reset", test_register_reset, "default"});
  registry.push_back({"register_access", test_register_access, "default"});
  registry.push_back({"register_errors", test_register_errors, "default"});
  registry.push_back({"status_ring", test_status_ring, "default"});
  registry.push_back({"accept_at_free", test_accept_at_free, "default"});
  registry.push_back({"osd_commit_held", test_osd_commit_held, "default"});
  registry.push_back({"reset_mid_stream", test_reset_mid_stream, "default"});
  registry.push_back({"reset_one_cycle", test_reset_one_cycle, "default"});
  registry.push_back({"reset_one_cycle_steps", test_reset_one_cycle_steps, "default"});
  registry.push_back({"enable_toggle", test_enable_toggle, "default"});
  registry.push_back({"counters_irq", test_counters_irq, "default"});
  registry.push_back({"perf_stream", test_perf_stream, "perf"});
  registry.push_back({"perf_latency", test_perf_latency, "perf"});
}

void usage() {
  std::printf("usage: Vcq_bposd [+test=NAME[,NAME..]|all|perf] [+seed=N] [+watchdog=CYCLES] [+verbose]\n"
              "                 [+assert_continue] [+mutate] [+list] [+verilator+...]\n");
}

}  // namespace

// ============================================================================
// Command line
// ============================================================================
int main(int argc, char** argv) {
  register_tests();
  Options options;
  bool list = false;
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
    } else if (starts_with(body, "watchdog=")) {
      options.watchdog = std::atol(body.c_str() + 9);
    } else if (body == "assert_continue") {
      options.assert_continue = true;
    } else if (body == "mutate") {
      options.mutate = true;
    } else if (body == "verbose") {
      options.verbose = 1;
    } else if (body == "list") {
      list = true;
    } else if (body == "help" || body == "h") {
      usage();
      return 0;
    } else {
      std::printf("unknown argument %s\n", arg.c_str());
      usage();
      return 2;
    }
  }
  if (list) {
    for (const TestEntry& entry : test_registry()) std::printf("%s\n", entry.name.c_str());
    return 0;
  }

  // A name, a group, or a comma separated list
  std::vector<std::string> wanted;
  size_t start = 0;
  while (start <= options.test.size()) {
    size_t comma = options.test.find(',', start);
    if (comma == std::string::npos) comma = options.test.size();
    wanted.push_back(options.test.substr(start, comma - start));
    start = comma + 1;
  }
  std::vector<const TestEntry*> selected;
  for (const TestEntry& entry : test_registry()) {
    for (const std::string& name : wanted) {
      bool group = name == "all" ? entry.group == "default" : entry.group == name;
      if (entry.name == name || group) {
        selected.push_back(&entry);
        break;
      }
    }
  }
  if (selected.empty()) {
    std::printf("no test matches %s\n", options.test.c_str());
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  std::printf("build CODE=%d CHECK_TYPE=%d\n", CQ_BP_CODE, CQ_BP_CHECK_TYPE);
  int passed = 0, failed = 0;
  for (const TestEntry* entry : selected) {
    auto begin = std::chrono::steady_clock::now();
    std::printf("%s: start\n", entry->name.c_str());
    std::fflush(stdout);
    bool ok = entry->function(options);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::string seed = options.seed_given ? std::to_string(options.seed) : std::string("default");
    std::printf("%s %s (seed %s, %.1f s)\n", ok ? "PASS" : "FAIL", entry->name.c_str(), seed.c_str(), seconds);
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

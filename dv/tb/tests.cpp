// ============================================================================
// tests.cpp : named top-level decoder tests and the command line
// ============================================================================
#include <algorithm>
#include <chrono>
#include <dirent.h>
#include <fstream>
#include <sstream>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "bench.h"
#include "cq_regs.h"

namespace {

// ============================================================================
// Stimulus helpers
// ============================================================================
constexpr int kPaced = 400;  // one round per microsecond at 400 MHz

double rate(double given, double fallback) { return given >= 0.0 ? given : fallback; }

uint64_t seed_of(const Options& options, uint64_t fallback) { return options.seed_given ? options.seed : fallback; }

// Error pattern of one experiment, filled in by the directed tests
struct Pattern {
  Pattern(const cq::Geometry& geometry, int rounds)
      : data(rounds, std::vector<uint8_t>(geometry.num_qubits, 0)),
        meas(rounds, std::vector<uint8_t>(geometry.num_stabs, 0)) {}
  void flip_data(int round, int qubit) { data.at(round).at(qubit) ^= 1; }
  void flip_meas(int round, int stab) {
    if (round < static_cast<int>(meas.size()) - 1) meas.at(round).at(stab) ^= 1;
  }
  void noise(cq::Rng& rng, double p, double q) {
    for (size_t r = 0; r < data.size(); ++r) {
      for (auto& bit : data[r]) bit ^= rng.chance(p);
      if (r + 1 < data.size()) {
        for (auto& bit : meas[r]) bit ^= rng.chance(q);
      }
    }
  }
  cq::NoisyExperiment build(const cq::Geometry& geometry) const {
    return cq::make_experiment_from_errors(geometry, data, meas);
  }
  std::vector<std::vector<uint8_t>> data, meas;
};

// Stabilizers with a spatial boundary edge, and their boundary qubits
std::vector<std::pair<int, int>> boundary_edges(const cq::Geometry& geometry) {
  std::vector<std::pair<int, int>> edges;
  for (int s = 0; s < geometry.num_stabs; ++s) {
    for (int dir = 0; dir < 4; ++dir) {
      if (geometry.kind(s, dir) == cq::EDGE_BOUNDARY) edges.emplace_back(s, geometry.qubit(s, dir));
    }
  }
  return edges;
}

// Common ending of a stream test
bool finish(Bench& bench, const std::string& name, uint64_t max_cycles) {
  bench.run(max_cycles);
  if (!bench.failed()) bench.check_idle_registers();
  bench.summary(name);
  return !bench.failed();
}

// ============================================================================
// Tests
// ============================================================================
bool test_smoke(const Options& options) {
  Bench bench(options, seed_of(options, 11));
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  bench.reset(8);

  // Reset values and parameters
  bench.apb_expect(CQ_REG_ID, 0xffffffffu, CQ_ID_RESET, "ID");
  bench.apb_expect(CQ_REG_PARAMS, 0xffffffffu,
                   CQ_PARAMS_VALUE(CQ_D, CQ_NUM_ENGINES, CQ_RING_SLOTS, CQ_MAX_DEFECTS, CQ_CHECK_TYPE), "PARAMS");
  bench.apb_expect(CQ_REG_CTRL, 0xffffffffu, CQ_CTRL_RESET, "CTRL");
  bench.apb_expect(CQ_REG_WEIGHTS, 0xffffffffu, CQ_WEIGHTS_RESET, "WEIGHTS");
  bench.apb_expect(CQ_REG_ERRORS, 0xffffffffu, 0, "ERRORS");
  bench.apb_expect(CQ_REG_IRQ_ENABLE, 0xffffffffu, 0, "IRQ_ENABLE");
  bench.apb_expect(CQ_REG_CNT_SEGMENTS, 0xffffffffu, 0, "CNT_SEGMENTS");

  // Bad accesses change nothing
  bench.apb_write(CQ_REG_WEIGHTS, CQ_WEIGHTS_VALUE(5, 2), 1);
  bench.apb_write(CQ_REG_WEIGHTS, CQ_WEIGHTS_VALUE(2, 0), 1);
  bench.apb_expect(CQ_REG_WEIGHTS, 0xffffffffu, CQ_WEIGHTS_RESET, "WEIGHTS after a bad write");
  bench.apb_write(0x100, 0x1234, 1);
  bench.apb_read(0x0fc, nullptr, 1);
  bench.apb_write(CQ_REG_ID, 0, 0);
  bench.apb_expect(CQ_REG_ID, 0xffffffffu, CQ_ID_RESET, "ID after a write");
  bench.run_apb(200);

  // A few experiments, one paced
  uint64_t seed = seed_of(options, 11);
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 3 * d + 2, p, q, seed + 1), 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, d, p, q, seed + 2), 1, 4, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d + 1, p, q, seed + 3), 4, 1, kPaced);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 1, p, q, seed + 4), 3, 3, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 5 * d, 2 * p, 2 * q, seed + 5), 2, 2, 0);
  bench.set_ready(ReadyMode::Random, 0.6);
  bool pass = finish(bench, "smoke", 2000000);

  // Counter clear
  bench.apb_write(CQ_REG_CNT_CLEAR, CQ_CNT_CLEAR_ALL_MASK);
  bench.apb_expect(CQ_REG_CNT_SEGMENTS, 0xffffffffu, 0, "CNT_SEGMENTS after clear");
  bench.apb_expect(CQ_REG_CNT_INVALID, 0xffffffffu, 0, "CNT_INVALID after clear");
  bench.apb_expect(CQ_REG_CNT_OVERFLOW, 0xffffffffu, 0, "CNT_OVERFLOW after clear");
  bench.apb_expect(CQ_REG_CNT_STALL, 0xffffffffu, 0, "CNT_STALL after clear");
  bench.run_apb();
  return pass && !bench.failed();
}

// Random experiments at p = q = 1 %, paced or back to back
bool random_stream(const Options& options, const std::string& name, uint64_t seed, int total_rounds, int interval,
                   ReadyMode mode, bool vary_weights) {
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(mode, 0.7, 8000);
  int rounds = 0, experiment = 0;
  const int weights[][2] = {{2, 2}, {1, 1}, {4, 4}, {1, 4}, {4, 1}, {3, 2}};
  while (rounds < total_rounds) {
    int length = 1 + bench.rng().below(6 * d);
    if (bench.rng().chance(0.3)) length = 6 * d + bench.rng().below(4 * d);
    int w = vary_weights ? bench.rng().below(6) : 0;
    bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 1000 + experiment), weights[w][0],
                         weights[w][1], interval);
    rounds += length;
    ++experiment;
  }
  std::printf("  %s: %d experiments, %d rounds\n", name.c_str(), experiment, rounds);
  return finish(bench, name, 80ull * 1000 * 1000);
}

bool test_random_paced(const Options& options) {
  int rounds = options.rounds > 0 ? options.rounds : 12 * CQ_D;
  return random_stream(options, "random_paced", seed_of(options, 21), rounds, kPaced, ReadyMode::Random, false);
}

bool test_random_b2b(const Options& options) {
  int rounds = options.rounds > 0 ? options.rounds : 100 * CQ_D;
  return random_stream(options, "random_b2b", seed_of(options, 22), rounds, 0, ReadyMode::Bursty, true);
}

// Cycle budget at one round per microsecond with a free output, p = q = 1 %
bool test_budget(const Options& options) {
  uint64_t seed = seed_of(options, 23);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  int experiments = options.rounds > 0 ? options.rounds : 3;
  for (int e = 0; e < experiments; ++e) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, 10 * d + e * 5, p, q, seed * 100 + e), 2, 2, kPaced);
  }
  bool pass = finish(bench, "budget", 80ull * 1000 * 1000);
  const uint64_t limit = 30000;
  uint64_t worst = bench.core_latency("budget");
  if (worst > limit) {
    bench.fail("A_k ready to its status beat took " + std::to_string(worst) + " cycles, over the " +
               std::to_string(limit) + " cycle budget");
    pass = false;
  }
  return pass;
}

// Chains through the edges of core 1 (rounds 2D .. 3D-1) and core 0
bool test_core_edge_chain(const Options& options) {
  uint64_t seed = seed_of(options, 31);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  int rounds = 5 * d;
  cq::Rng& rng = bench.rng();
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.8);

  std::vector<Pattern> patterns;
  for (int variant = 0; variant < 8; ++variant) {
    Pattern pattern(geometry, rounds);
    int s = rng.below(geometry.num_stabs);
    switch (variant) {
      case 0:  // measurement error on the last round of core 0
        pattern.flip_meas(d - 1, s);
        break;
      case 1:  // the same at the last round of core 1
        pattern.flip_meas(3 * d - 1, s);
        break;
      case 2:  // time chain from core 1 into seam 1
        for (int r = 3 * d - 3; r <= 3 * d; ++r) pattern.flip_meas(r, s);
        break;
      case 3:  // time chain from seam 0 into core 1
        for (int r = 2 * d - 2; r <= 2 * d + 1; ++r) pattern.flip_meas(r, s);
        break;
      case 4: {  // diagonal chain, data error then measurement errors across the edge
        int q = geometry.stab_qubits(s).front();
        pattern.flip_data(3 * d - 1, q);
        pattern.flip_meas(3 * d - 1, s);
        pattern.flip_meas(3 * d, s);
        break;
      }
      case 5:  // last seam round below core 1
        pattern.flip_meas(2 * d - 1, s);
        pattern.flip_meas(2 * d - 1, (s + 1) % geometry.num_stabs);
        break;
      case 6:  // pairs on both edges of core 1 together with light noise
        pattern.flip_meas(3 * d - 1, s);
        pattern.flip_meas(2 * d - 1, s);
        pattern.noise(rng, 0.003, 0.003);
        break;
      default: {  // spatial chain in the last core round plus a time step out of the core
        std::vector<int> qubits = geometry.stab_qubits(s);
        for (int q : qubits) pattern.flip_data(3 * d - 1, q);
        pattern.flip_meas(3 * d - 1, s);
        break;
      }
    }
    patterns.push_back(pattern);
  }
  for (size_t i = 0; i < patterns.size(); ++i) {
    bench.add_experiment(patterns[i].build(geometry), 2, 2, 0);
  }
  // Same patterns with unequal weights, which moves the choice between space and time
  for (size_t i = 0; i < patterns.size(); ++i) {
    bench.add_experiment(patterns[i].build(geometry), i % 2 ? 1 : 4, i % 2 ? 4 : 1, 0);
  }
  return finish(bench, "core_edge_chain", 40ull * 1000 * 1000);
}

// Clusters at a spatial boundary and an open time edge of a window
bool test_corner_cluster(const Options& options) {
  uint64_t seed = seed_of(options, 41);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  int rounds = 5 * d;
  cq::Rng& rng = bench.rng();
  bench.reset(5);
  std::vector<std::pair<int, int>> edges = boundary_edges(geometry);

  // Window edges: top of A_0 (2D-1), bottom of A_1 (D), top of A_1 (4D-1), bottom of A_2 (3D)
  const int window_edges[] = {2 * d - 1, d, 4 * d - 1, 3 * d};
  const int weights[][2] = {{2, 2}, {1, 4}, {4, 1}, {3, 3}};
  int count = 0;
  for (int e = 0; e < 4; ++e) {
    int edge = window_edges[e];
    Pattern pattern(geometry, rounds);
    for (int k = 0; k < 3; ++k) {
      auto be = edges[rng.below(static_cast<int>(edges.size()))];
      switch (k) {
        case 0:  // boundary qubit error starting at the window edge
          pattern.flip_data(edge, be.second);
          break;
        case 1:  // measurement error on a boundary stabilizer at the edge
          pattern.flip_meas(edge, be.first);
          break;
        default:  // both, one round inside
          pattern.flip_data(edge - 1 >= 0 ? edge - 1 : edge, be.second);
          pattern.flip_meas(edge, be.first);
          break;
      }
    }
    for (int w = 0; w < 4; ++w) {
      bench.add_experiment(pattern.build(geometry), weights[w][0], weights[w][1], 0);
      ++count;
    }
  }
  // Corner stabilizers (two boundary edges) at every window edge
  for (int s = 0; s < geometry.num_stabs; ++s) {
    int boundary = 0;
    for (int dir = 0; dir < 4; ++dir) boundary += geometry.kind(s, dir) == cq::EDGE_BOUNDARY;
    if (boundary < 2) continue;
    Pattern pattern(geometry, rounds);
    for (int edge : window_edges) pattern.flip_meas(edge, s);
    bench.add_experiment(pattern.build(geometry), 2, 2, 0);
    ++count;
  }
  std::printf("  corner_cluster: %d experiments\n", count);
  return finish(bench, "corner_cluster", 40ull * 1000 * 1000);
}

// Final round at each position of the segment pattern (DR-02)
bool test_final_round_positions(const Options& options) {
  uint64_t seed = seed_of(options, 51);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.7);
  std::vector<int> lengths;
  for (int k = 0; k < 3; ++k) {
    int base = 2 * k * d;
    lengths.push_back(base + 1);              // first round of core k
    lengths.push_back(base + d);              // last core round
    lengths.push_back(base + d + 1);          // first seam round
    lengths.push_back(base + d + d / 2 + 1);  // mid seam
    lengths.push_back(base + 2 * d);          // last seam round
  }
  int e = 0;
  for (int length : lengths) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 100 + e), 2, 2, e % 3 == 2 ? kPaced : 0);
    ++e;
  }
  return finish(bench, "final_round_positions", 40ull * 1000 * 1000);
}

// Final seams of 1, 5 and D rounds after long experiments (DR-03)
bool test_final_seams(const Options& options) {
  uint64_t seed = seed_of(options, 61);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.8);
  const int lengths[] = {6 * d + 3, 7 * d + 1, 7 * d + 5, 8 * d, 9 * d + 1, 3 * d + 5, 4 * d};
  int e = 0;
  for (int length : lengths) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 100 + e), 2, 2, 0);
    ++e;
  }
  return finish(bench, "final_seams", 40ull * 1000 * 1000);
}

// Final seams right after reset, while the engines initialize (DR-03)
bool test_final_seams_after_reset(const Options& options) {
  uint64_t seed = seed_of(options, 62);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(3);
  const int lengths[] = {d + 1, d + 5, 2 * d, d + 1};
  int e = 0;
  for (int length : lengths) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 100 + e), 2, 2, 0);
    ++e;
  }
  bool pass = finish(bench, "final_seams_after_reset", 10ull * 1000 * 1000);

  // A second reset in the middle of initialization, then the same again
  Bench again(options, seed + 1);
  again.reset(3);
  again.run_cycles(static_cast<uint64_t>(d) * geometry.num_stabs);
  again.reset(2);
  e = 0;
  for (int length : lengths) {
    again.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 200 + e), 2, 2, 0);
    ++e;
  }
  pass &= finish(again, "final_seams_after_second_reset", 10ull * 1000 * 1000);
  return pass;
}

// A 20-round experiment, a long one, then many short ones ending in seams (DR-06)
bool test_short_after_long(const Options& options) {
  uint64_t seed = seed_of(options, 71);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.8);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 20, p, q, seed * 100), 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 10 * d + 4, p, q, seed * 100 + 1), 2, 2, 0);
  int loops = options.rounds > 0 ? options.rounds : 40;
  for (int e = 0; e < loops; ++e) {
    int length = d + 1 + bench.rng().below(d);
    bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 100 + 2 + e), 2, 2, 0);
  }
  return finish(bench, "short_after_long", 40ull * 1000 * 1000);
}

// Long output stalls across many short experiments (DR-07)
bool test_output_stall(const Options& options) {
  uint64_t seed = seed_of(options, 81);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  int loops = options.rounds > 0 ? options.rounds : 40;
  for (int e = 0; e < loops; ++e) {
    int length = 1 + bench.rng().below(3 * d);
    bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 100 + e), 2, 2, 0);
  }

  // Stalls of 20k to 60k cycles, with short open spells in between
  uint64_t t = 5000;
  for (int k = 0; k < 8; ++k) {
    uint64_t length = 20000 + static_cast<uint64_t>(bench.rng().below(40000));
    bench.at_cycle(t, [&bench, t, length]() { bench.stall_output_until(t + length); });
    t += length + 200 + static_cast<uint64_t>(bench.rng().below(3000));
  }
  bench.set_ready(ReadyMode::Random, 0.9);
  bool pass = finish(bench, "output_stall", 40ull * 1000 * 1000);
  if (bench.stall_cycles() == 0) {
    bench.fail("output stalls never held s_syn_tready low");
    pass = false;
  }
  return pass;
}

// STATUS ring occupancy: full while a stalled output holds the ring, never
// above the slot count, and with busy set whenever it is nonzero
bool test_ring_status(const Options& options) {
  uint64_t seed = seed_of(options, 231);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  const uint32_t slots = CQ_RING_SLOTS & (CQ_STATUS_RING_MASK >> CQ_STATUS_RING_SHIFT);
  bench.reset(5);
  int loops = options.rounds > 0 ? options.rounds : 3 * CQ_RING_SLOTS;
  for (int e = 0; e < loops; ++e) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d, p, q, seed * 100 + e), 2, 2, 0);
  }
  bench.set_ready(ReadyMode::Random, 0.9);

  // Field bounds on every read
  auto check = [&bench](uint32_t data, const std::string& when) {
    uint32_t ring = (data & CQ_STATUS_RING_MASK) >> CQ_STATUS_RING_SHIFT;
    if (ring > CQ_RING_SLOTS) {
      bench.fail("STATUS ring occupancy " + std::to_string(ring) + " above " + std::to_string(CQ_RING_SLOTS) + " " + when);
    }
    if (ring != 0 && !(data & CQ_STATUS_BUSY_MASK)) {
      bench.fail("STATUS busy clear with ring occupancy " + std::to_string(ring) + " " + when);
    }
    return ring;
  };

  // Output held from the first beat, sampled while held and after release
  uint64_t release = 60000 + 4000ull * d;
  bench.stall_output_until(release);
  for (uint64_t t = 2000; t < 2 * release; t += 1500) {
    bench.at_cycle(t, [&bench, check, t]() {
      bench.apb_read(CQ_REG_STATUS, [check, t](uint32_t data, bool) {
        check(data, "at cycle " + std::to_string(t));
      });
    });
  }
  uint64_t stalls_held = 0;
  bool read_full = false;
  bench.at_cycle(release - 1000, [&bench, check, slots, &stalls_held, &read_full]() {
    stalls_held = bench.stall_cycles();
    bench.apb_read(CQ_REG_STATUS, [&bench, check, slots, &read_full](uint32_t data, bool) {
      uint32_t ring = check(data, "with the output held");
      read_full = true;
      if (ring != slots) {
        bench.fail("STATUS ring occupancy " + std::to_string(ring) + " with the output held, expected " +
                   std::to_string(slots));
      }
    });
  });
  bool pass = finish(bench, "ring_status", 40ull * 1000 * 1000);
  if (stalls_held == 0) bench.fail("testbench plan: the held output never held s_syn_tready low");
  if (!read_full) bench.fail("testbench plan: STATUS was not read with the output held");
  return pass && !bench.failed();
}

// Segment densities that make the engines finish out of order (DR-01)
bool test_out_of_order(const Options& options) {
  uint64_t seed = seed_of(options, 91);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.9);
  for (int e = 0; e < 3; ++e) {
    int segments = 14 + e;
    int rounds = segments * d - (e == 1 ? d / 2 : 0);
    Pattern pattern(geometry, rounds);
    for (int segment = 0; segment < segments; ++segment) {
      double density = segment % 4 == 0 ? 0.025 : (segment % 4 == 2 ? 0.0 : 0.004);
      if (e == 2) density = rng.chance(0.5) ? 0.02 : 0.001;
      for (int r = segment * d; r < std::min(rounds, (segment + 1) * d); ++r) {
        for (int qubit = 0; qubit < geometry.num_qubits; ++qubit) {
          if (rng.chance(density)) pattern.flip_data(r, qubit);
        }
        for (int s = 0; s < geometry.num_stabs; ++s) {
          if (rng.chance(density)) pattern.flip_meas(r, s);
        }
      }
    }
    bench.add_experiment(pattern.build(geometry), 2, 2, 0);
  }
  bool pass = finish(bench, "out_of_order", 40ull * 1000 * 1000);
  uint32_t peak = 0;
  bench.apb_read(CQ_REG_PEAK_WAITING, [&peak](uint32_t data, bool) { peak = data; });
  bench.run_apb();
  std::printf("  out_of_order: PEAK_WAITING %u, %d engine results, %d finished behind a later segment\n", peak,
              bench.engine_results(), bench.out_of_order());
  if (bench.engine_results() < bench.segments_expected()) {
    bench.fail("the engine checkers reported " + std::to_string(bench.engine_results()) + " results for " +
               std::to_string(bench.segments_expected()) + " segments");
  } else if (CQ_NUM_ENGINES == 1) {
    std::printf("  out_of_order: one engine, so the finishing order is not checked\n");
  } else if (bench.out_of_order() == 0) {
    bench.fail("no engine finished out of order");
  }
  return pass && !bench.failed();
}

// Experiments of 1, D, D+1, D+3, 2D, 2D+1 and 3D rounds back to back
bool test_lengths(const Options& options) {
  uint64_t seed = seed_of(options, 101);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.7);
  const int lengths[] = {1, d, d + 1, d + 3, 2 * d, 2 * d + 1, 3 * d, 1, 1, 3 * d, d};
  int e = 0;
  for (int length : lengths) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 100 + e), 2, 2, 0);
    ++e;
  }
  return finish(bench, "lengths", 20ull * 1000 * 1000);
}

// Reset in mid traffic, then a beat in the first cycle. With setup_in_reset the
// APB setup phase is in the last reset cycle, so the access completes in the
// first cycle after reset, otherwise the access starts in that cycle.
bool reset_test(const Options& options, const std::string& name, uint64_t seed, bool setup_in_reset) {
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.7);
  for (int e = 0; e < 4; ++e) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, 3 * d + e, p, q, seed * 100 + e), 2, 2, 0);
  }
  bench.add_experiment(cq::make_noisy_experiment(geometry, 8 * d, p, q, seed * 100 + 9), 3, 1, 0);
  // Reset once half the beats are in, at a random cycle after that
  while (bench.accepted_beats() < bench.planned_beats() / 2 && !bench.failed() && bench.cycle() < 4000000) {
    bench.run_cycles(1);
  }
  bench.run_cycles(static_cast<uint64_t>(bench.rng().below(300)));
  std::printf("  %s: reset after %d of %d beats and %d segments\n", name.c_str(), bench.accepted_beats(),
              bench.planned_beats(), bench.segments_received());
  bool pass = !bench.failed();

  bench.clear_apb();
  auto check_id = [&bench](uint32_t data, bool) {
    if (data != CQ_ID_RESET) bench.fail("ID read right after reset");
  };
  if (setup_in_reset) bench.apb_read(CQ_REG_ID, check_id);
  bench.reset(4, setup_in_reset);
  if (!setup_in_reset) bench.apb_read(CQ_REG_ID, check_id);
  bench.check_first_cycle_after_reset();
  for (int e = 0; e < 3; ++e) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d + 3 + e, p, q, seed * 100 + 20 + e), 2, 2, 0);
  }
  bench.apb_expect(CQ_REG_WEIGHTS, 0xffffffffu, CQ_WEIGHTS_RESET, "WEIGHTS after reset");
  pass &= finish(bench, name, 20ull * 1000 * 1000);
  return pass;
}

bool test_reset_mid_traffic(const Options& options) {
  return reset_test(options, "reset_mid_traffic", seed_of(options, 111), false);
}

bool test_reset_apb_first_cycle(const Options& options) {
  return reset_test(options, "reset_apb_first_cycle", seed_of(options, 112), true);
}

// Resets at random points of mixed traffic, each followed by more traffic
bool test_reset_storm(const Options& options) {
  uint64_t seed = seed_of(options, 191);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  bench.reset(5);
  bench.set_ready(ReadyMode::Bursty, 0.7, 5000);
  int e = 0;
  for (int phase = 0; phase < 6; ++phase) {
    for (int k = 0; k < 4; ++k) {
      int length = 1 + rng.below(4 * d);
      double p = 0.003 + 0.02 * rng.uniform();
      bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, p, seed * 1000 + e), 1 + rng.below(4),
                           1 + rng.below(4), rng.chance(0.2) ? kPaced : 0);
      ++e;
    }
    if (phase == 5) break;

    // Reset after a random share of the beats, or while the output drains
    int stop = rng.below(bench.planned_beats() + 1);
    while (bench.accepted_beats() < stop && !bench.failed() && bench.cycle() < 20000000) bench.run_cycles(1);
    bench.run_cycles(static_cast<uint64_t>(rng.below(2000)));
    if (bench.failed()) break;
    int length = 1 + rng.below(6);
    std::printf("  reset_storm: reset %d of %d cycles after %d of %d beats and %d segments\n", phase, length,
                bench.accepted_beats(), bench.planned_beats(), bench.segments_received());
    bench.clear_apb();
    bench.reset(length, rng.chance(0.5));
  }
  return finish(bench, "reset_storm", 40ull * 1000 * 1000);
}

// Closing beats with tuser and tlast unequal, errors and the interrupt
bool test_protocol(const Options& options) {
  uint64_t seed = seed_of(options, 121);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.apb_write(CQ_REG_IRQ_ENABLE, CQ_ERR_PROTOCOL_MASK);
  bench.run_apb();

  bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d + 2, p, q, seed * 100), 2, 2, 0);
  cq::NoisyExperiment user_only = cq::make_noisy_experiment(geometry, 3 * d + 4, p, q, seed * 100 + 1);
  user_only.beats.back().tlast = false;
  bench.add_experiment(user_only, 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 4 * d + 1, p, q, seed * 100 + 2), 2, 2, 0);
  cq::NoisyExperiment last_only = cq::make_noisy_experiment(geometry, d + 3, p, q, seed * 100 + 3);
  last_only.beats.back().tuser = false;
  bench.add_experiment(last_only, 2, 2, 0);
  cq::NoisyExperiment short_user = cq::make_noisy_experiment(geometry, 1, p, q, seed * 100 + 4);
  short_user.beats.back().tlast = false;
  bench.add_experiment(short_user, 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d, p, q, seed * 100 + 5), 2, 2, 0);
  bool pass = finish(bench, "protocol", 20ull * 1000 * 1000);

  bench.step();
  if (!bench.failed() && !bench.irq()) {
    bench.fail("irq low with ERRORS.protocol and its enable set");
  }
  bench.apb_write(CQ_REG_ERRORS, CQ_ERR_PROTOCOL_MASK);
  bench.apb_expect(CQ_REG_ERRORS, CQ_ERR_PROTOCOL_MASK, 0, "ERRORS after clear");
  bench.run_apb();
  bench.step();
  if (bench.irq()) bench.fail("irq high after ERRORS was cleared");
  return pass && !bench.failed();
}

// Enable cleared and set in the middle of an experiment
bool test_enable_toggle(const Options& options) {
  uint64_t seed = seed_of(options, 131);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.8);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 5 * d + 3, p, q, seed * 100), 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 3 * d, p, q, seed * 100 + 1), 2, 2, 0);

  // Off after round 2D+4 for 30k cycles, off again at the experiment boundary
  std::vector<int> stops = {2 * d + 4, 5 * d + 3};
  for (int beat : stops) {
    bench.at_accept(beat, [&bench]() {
      bench.apb_write(CQ_REG_CTRL, 0);
      uint64_t now = bench.cycle();
      bench.at_cycle(now + 30000, [&bench]() { bench.apb_write(CQ_REG_CTRL, CQ_CTRL_ENABLE_MASK); });
    });
  }
  return finish(bench, "enable_toggle", 20ull * 1000 * 1000);
}

// Weight write during an experiment takes effect at the next one
bool test_weight_write(const Options& options) {
  uint64_t seed = seed_of(options, 141);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.015), q = rate(options.q, 0.015);
  bench.reset(5);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 4 * d, p, q, seed * 100), 2, 2, 0);
  ApbOp op;
  op.write = true;
  op.addr = CQ_REG_WEIGHTS;
  op.data = CQ_WEIGHTS_VALUE(4, 1);
  bench.apb_before_beat(2 * d, op);
  bench.set_plan_weights(4, 1);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 3 * d + 2, p, q, seed * 100 + 1), 4, 1, 0);
  op.data = CQ_WEIGHTS_VALUE(1, 3);
  bench.apb_before_beat(4 * d + 1, op);
  bench.set_plan_weights(1, 3);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d, p, q, seed * 100 + 2), 1, 3, 0);
  return finish(bench, "weight_write", 20ull * 1000 * 1000);
}

// Segment bank and window overflow, with the neighbour reason
bool test_overflow(const Options& options) {
  uint64_t seed = seed_of(options, 151);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  bench.reset(5);
  double heavy = 0.25;
  // Heavy core 1 only, then heavy everywhere, then a clean experiment
  Pattern pattern(geometry, 5 * d);
  cq::Rng& rng = bench.rng();
  for (int r = 2 * d; r < 3 * d; ++r) {
    for (int s = 0; s < geometry.num_stabs; ++s) {
      if (rng.chance(heavy)) pattern.flip_meas(r, s);
    }
  }
  bench.add_experiment(pattern.build(geometry), 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 4 * d + 2, heavy, heavy, seed * 100 + 1), 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 3 * d, 0.01, 0.01, seed * 100 + 2), 2, 2, 0);
  bench.apb_write(CQ_REG_IRQ_ENABLE, CQ_ERR_OVERFLOW_MASK | CQ_ERR_BANK_MASK);
  bool pass = finish(bench, "overflow", 40ull * 1000 * 1000);
  bench.step();
  if (pass && CQ_MAX_DEFECTS < 3 * d * geometry.num_stabs && !bench.irq()) {
    bench.fail("irq low with ERRORS.overflow or ERRORS.bank enabled");
  }
  bench.apb_write(CQ_REG_ERRORS, CQ_ERR_ALL_MASK);
  bench.run_apb();
  bench.step();
  if (bench.irq()) bench.fail("irq high after ERRORS was cleared");
  return pass && !bench.failed();
}

// More than 2^16 segments, so the sequence number wraps
bool test_seq_wrap(const Options& options) {
  uint64_t seed = seed_of(options, 171);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.95);
  int target = options.rounds > 0 ? options.rounds : 66000;
  int segments = 0, e = 0;
  while (segments < target) {
    // Mostly one-round experiments, some with a seam, a few long ones
    int length = 1;
    if (rng.chance(0.2)) length = d + 1 + rng.below(d);
    if (rng.chance(0.01)) length = 5 * d + rng.below(3 * d);
    bench.add_experiment(cq::make_noisy_experiment(geometry, length, p, q, seed * 1000000 + e), 2, 2, 0);
    segments += (length + d - 1) / d;
    ++e;
  }
  std::printf("  seq_wrap: %d experiments, %d segments\n", e, segments);
  return finish(bench, "seq_wrap", 400ull * 1000 * 1000);
}

// One directed case file: distance, rounds, weights and the faults
struct CaseFile {
  int d = -1, rounds = 0, ws = 2, wt = 2;
  std::vector<std::pair<int, int>> data, meas;
};

// Reads a case file, or returns false with the reason in error
bool read_case(const std::string& folder, const std::string& name, CaseFile* file, std::string* error) {
  std::ifstream in(folder + "/" + name);
  if (!in) {
    *error = name + " cannot be read from " + folder;
    return false;
  }
  std::string line;
  int line_number = 0;
  while (std::getline(in, line)) {
    ++line_number;
    std::istringstream fields(line);
    std::string key;
    if (!(fields >> key) || key[0] == '#') continue;
    int a = 0, b = 0;
    bool ok = true;
    if (key == "d") {
      ok = static_cast<bool>(fields >> file->d);
    } else if (key == "rounds") {
      ok = static_cast<bool>(fields >> file->rounds);
    } else if (key == "weights") {
      ok = static_cast<bool>(fields >> file->ws >> file->wt);
    } else if (key == "data") {
      ok = static_cast<bool>(fields >> a >> b);
      file->data.emplace_back(a, b);
    } else if (key == "meas") {
      ok = static_cast<bool>(fields >> a >> b);
      file->meas.emplace_back(a, b);
    } else {
      ok = false;
    }
    if (!ok) {
      *error = name + ":" + std::to_string(line_number) + ": cannot parse \"" + line + "\"";
      return false;
    }
  }
  return true;
}

// Error pattern of a case file, or false with the reason in error
bool case_pattern(const cq::Geometry& geometry, const std::string& name, const CaseFile& file, Pattern* pattern,
                  std::string* error) {
  for (const auto& flip : file.data) {
    if (flip.first >= file.rounds || flip.second >= geometry.num_qubits) {
      *error = name + ": data flip out of range";
      return false;
    }
    pattern->flip_data(flip.first, flip.second);
  }
  for (const auto& flip : file.meas) {
    if (flip.first >= file.rounds - 1 || flip.second >= geometry.num_stabs) {
      *error = name + ": measurement flip out of range or in the final round";
      return false;
    }
    pattern->flip_meas(flip.first, flip.second);
  }
  return true;
}

// Directed error patterns from case files, those written for this build's D
bool test_cases(const Options& options) {
  Bench bench(options, seed_of(options, 181));
  const cq::Geometry& geometry = bench.geometry();
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.8);
  if (options.cases.empty()) {
    bench.fail("no case folder given (+cases=DIR)");
    return false;
  }
  std::vector<std::string> files;
  if (DIR* folder = opendir(options.cases.c_str())) {
    while (dirent* entry = readdir(folder)) {
      std::string name = entry->d_name;
      if (name.size() > 5 && name.compare(name.size() - 5, 5, ".case") == 0) files.push_back(name);
    }
    closedir(folder);
  } else {
    bench.fail("case folder " + options.cases + " cannot be read");
    return false;
  }
  std::sort(files.begin(), files.end());

  int used = 0;
  for (const std::string& name : files) {
    CaseFile file;
    std::string error;
    if (!read_case(options.cases, name, &file, &error)) {
      bench.fail(error);
      return false;
    }
    if (file.d != geometry.d) continue;
    Pattern pattern(geometry, file.rounds);
    if (!case_pattern(geometry, name, file, &pattern, &error)) {
      bench.fail(error);
      return false;
    }
    std::printf("  cases: %s\n", name.c_str());
    bench.add_experiment(pattern.build(geometry), file.ws, file.wt, 0);
    ++used;
  }
  if (used == 0) {
    bench.fail("no case file for D=" + std::to_string(geometry.d) + " in " + options.cases);
    return false;
  }
  return finish(bench, "cases", 20ull * 1000 * 1000);
}

// Everything at once: lengths, noise, weights, protocol faults, enable, reads, backpressure
bool test_mixed(const Options& options) {
  uint64_t seed = seed_of(options, 161);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  cq::Rng& rng = bench.rng();
  bench.reset(3 + rng.below(5));
  bench.set_ready(ReadyMode::Bursty, 0.7, 3000 + rng.below(20000));
  if (rng.chance(0.5)) bench.set_valid_gaps(0.2);
  int total = options.rounds > 0 ? options.rounds : 50 * d;
  bool protocol_faults = false;
  int rounds = 0, e = 0;
  while (rounds < total) {
    int length = 1 + rng.below(rng.chance(0.7) ? 3 * d : 10 * d);
    double p = rate(options.p, 0.002 + 0.025 * rng.uniform());
    cq::NoisyExperiment experiment = cq::make_noisy_experiment(geometry, length, p, p, seed * 1000 + e);
    if (rng.chance(0.08)) {
      if (rng.chance(0.5)) {
        experiment.beats.back().tuser = false;
      } else {
        experiment.beats.back().tlast = false;
      }
      protocol_faults = true;
    }
    int ws = rng.chance(0.5) ? 2 : 1 + rng.below(4), wt = rng.chance(0.5) ? 2 : 1 + rng.below(4);
    int first = bench.planned_beats();
    bench.add_experiment(experiment, ws, wt, rng.chance(0.15) ? kPaced : 0);

    // Enable off for a while, somewhere in this experiment
    if (rng.chance(0.15)) {
      int beat = first + rng.below(length);
      uint64_t hold = 100 + rng.below(20000);
      bench.at_accept(beat, [&bench, hold]() {
        bench.apb_write(CQ_REG_CTRL, 0);
        uint64_t now = bench.cycle();
        bench.at_cycle(now + hold, [&bench]() { bench.apb_write(CQ_REG_CTRL, CQ_CTRL_ENABLE_MASK); });
      });
    }

    // Status reads in passing
    if (rng.chance(0.3)) {
      int beat = first + rng.below(length);
      bench.at_accept(beat, [&bench]() {
        bench.apb_read(CQ_REG_STATUS, nullptr);
        bench.apb_read(CQ_REG_CNT_SEGMENTS, nullptr);
      });
    }
    rounds += length;
    ++e;
  }
  std::printf("  mixed: %d experiments, %d rounds%s\n", e, rounds, protocol_faults ? ", with protocol faults" : "");
  return finish(bench, "mixed", 200ull * 1000 * 1000);
}

// ============================================================================
// Invalid segments and registers
// ============================================================================
std::string hex_word(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

// Measurement errors on every other round from first, two detectors each,
// until count detectors are placed or the rounds run out
int dense_rounds(Pattern& pattern, int num_stabs, int first, int last, int count, int stab_offset) {
  int placed = 0;
  for (int r = first; r + 1 <= last && placed + 2 <= count; r += 2) {
    for (int k = 0; k < num_stabs && placed + 2 <= count; ++k) {
      pattern.flip_meas(r, (k + stab_offset) % num_stabs);
      placed += 2;
    }
  }
  return placed;
}

// Neighbour rule on the received status words alone: a seam carries exactly
// the neighbour reason when A_k or A_(k+1) of its own experiment is invalid,
// and no window ever carries it otherwise. Returns the neighbour segments seen.
int check_neighbour_rule(Bench& bench) {
  std::vector<std::vector<uint32_t>> experiments(1);
  int neighbours = 0;
  for (const std::vector<uint32_t>& words : bench.received_segments()) {
    uint32_t status = words.back();
    int index = static_cast<int>(status & CQ_FRAME_INDEX_MASK);
    if (index != static_cast<int>(experiments.back().size())) {
      bench.fail("status " + hex_word(status) + ": segment index " + std::to_string(index) + ", expected " +
                 std::to_string(experiments.back().size()));
      return neighbours;
    }
    experiments.back().push_back(status);
    if (status & CQ_FRAME_LAST_MASK) experiments.emplace_back();
  }
  experiments.pop_back();  // open or empty

  auto invalid = [](uint32_t status) { return (status & CQ_FRAME_VALID_MASK) == 0; };
  auto reasons = [](uint32_t status) { return (status & CQ_FRAME_REASON_MASK) >> CQ_FRAME_REASON_SHIFT; };
  for (size_t e = 0; e < experiments.size(); ++e) {
    const std::vector<uint32_t>& statuses = experiments[e];
    for (size_t n = 0; n < statuses.size(); ++n) {
      uint32_t status = statuses[n];
      bool seam = n % 2 == 1;
      std::string where = "experiment " + std::to_string(e) + " segment " + std::to_string(n) + " status " +
                          hex_word(status);
      if (seam != ((status & CQ_FRAME_SEAM_MASK) != 0)) bench.fail(where + ": seam bit wrong");
      bool neighbour_expected = seam && (invalid(statuses[n - 1]) || (n + 1 < statuses.size() && invalid(statuses[n + 1])));
      if (neighbour_expected) {
        ++neighbours;
        if (reasons(status) != CQ_REASON_NEIGHBOUR) bench.fail(where + ": neighbour reason alone expected");
      } else if (reasons(status) & CQ_REASON_NEIGHBOUR) {
        bench.fail(where + ": neighbour reason without an invalid A window of the same experiment");
      }
    }
  }
  return neighbours;
}

// Reasons of every received segment, one line per experiment
void print_reasons(const Bench& bench, const std::string& name) {
  std::string line;
  int experiment = 0;
  for (const std::vector<uint32_t>& words : bench.received_segments()) {
    uint32_t status = words.back();
    line += " " + std::to_string((status & CQ_FRAME_REASON_MASK) >> CQ_FRAME_REASON_SHIFT);
    if (status & CQ_FRAME_LAST_MASK) {
      std::printf("  %s: experiment %d reasons by segment:%s\n", name.c_str(), experiment, line.c_str());
      line.clear();
      ++experiment;
    }
  }
}

// Windows of the model log with the given reason bits
int logged_windows(const Bench& bench, uint8_t reason) {
  int count = 0;
  for (const cq::WindowLog& window : bench.window_log()) count += (window.result.reason & reason) != 0;
  return count;
}

// Overflow in the last A window of one experiment and in A_0 of the next, the
// output stalled across both boundaries (DR-08)
bool test_overflow_boundary(const Options& options) {
  uint64_t seed = seed_of(options, 201);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  int stabs = geometry.num_stabs;
  double p = rate(options.p, 0.002), q = rate(options.q, 0.002);
  int fill = 3 * CQ_MAX_DEFECTS / 4;
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.8);

  // Each pair of dense segments lies under the bank limit and over the window limit
  struct Plan {
    int rounds;
    int dense[2];
    int overflow_k;
    int interval;
  };
  // Experiment 2 is paced, so that experiment 1 has left the ring before its
  // stall and experiment 3 finds the slots for its A_0
  const Plan plans[] = {
      {5 * d + 2, {4, 5}, 2, 0},       // last A window with a two-round seam above
      {3 * d + 4, {0, 1}, 0, 0},       // A_0
      {4 * d + 3, {3, 4}, 2, kPaced},  // last A window closed in its core
      {2 * d, {0, 1}, 0, 0},           // A_0 of a two-segment experiment
      {3 * d + 1, {-1, -1}, -1, 0},
  };
  const int experiments = static_cast<int>(sizeof(plans) / sizeof(plans[0]));
  std::vector<int> first_beat;
  for (int e = 0; e < experiments; ++e) {
    const Plan& plan = plans[e];
    Pattern pattern(geometry, plan.rounds);
    cq::Rng noise(seed * 100 + e);
    if (plan.overflow_k < 0) {
      pattern.noise(noise, rate(options.p, 0.01), rate(options.q, 0.01));
    } else {
      pattern.noise(noise, p, q);
    }
    // The second dense segment holds just enough to pass the limit, which
    // keeps the next window light
    int count = fill;
    for (int segment : plan.dense) {
      if (segment < 0) continue;
      int first = segment * d;
      int last = std::min(plan.rounds - 1, first + d - 1);
      dense_rounds(pattern, stabs, first, last, count, 7 * e);
      count = CQ_MAX_DEFECTS - fill + CQ_MAX_DEFECTS / 8;
    }
    first_beat.push_back(bench.planned_beats());
    bench.add_experiment(pattern.build(geometry), 2, 2, plan.interval);
  }

  // Output stalls from inside the last segments of experiments 0 and 2 until
  // long after the next experiment's A_0 is done. A stall starts once every
  // earlier experiment has left the ring, so the next A_0 finds its slots.
  uint64_t hold = 20000 + 4000ull * d;
  std::vector<uint64_t> stall_end(experiments, 0);
  for (int e : {0, 2}) {
    for (int beat = first_beat[e] + plans[e].rounds - 2 * d; beat < first_beat[e + 1]; ++beat) {
      bench.at_accept(beat, [&bench, &stall_end, hold, e]() {
        int earlier = 0;
        for (const cq::SegmentOut& segment : bench.expected_segments()) earlier += segment.experiment < e;
        if (stall_end[e] != 0 || bench.segments_received() < earlier) return;
        stall_end[e] = bench.cycle() + hold;
        bench.stall_output_until(stall_end[e]);
      });
    }

    // The next A_0 must have all its rounds in while the output is stalled
    int next_ready = first_beat[e + 1] + std::min(plans[e + 1].rounds, 2 * d) - 1;
    bench.at_accept(next_ready, [&bench, &stall_end, e]() {
      if (bench.cycle() >= stall_end[e]) {
        bench.fail("testbench plan: A_0 of experiment " + std::to_string(e + 1) + " became ready outside the stall");
      }
    });
  }

  // The plan must give exactly the overflow reason where intended
  bench.prepare();
  for (int e = 0; e < experiments; ++e) {
    if (plans[e].overflow_k < 0) continue;
    bool found = false;
    for (const cq::WindowLog& window : bench.window_log()) {
      if (window.experiment != e || window.is_b || window.k != plans[e].overflow_k) continue;
      found = true;
      if (window.result.reason != cq::R_OVERFLOW) {
        bench.fail("testbench plan: A_" + std::to_string(window.k) + " of experiment " + std::to_string(e) +
                   " has reasons " + std::to_string(window.result.reason) + " instead of overflow alone (" +
                   std::to_string(window.defects.size()) + " defects, limit " + std::to_string(CQ_MAX_DEFECTS) + ")");
      }
    }
    if (!found) bench.fail("testbench plan: no A_" + std::to_string(plans[e].overflow_k) + " in experiment " + std::to_string(e));
  }
  if (logged_windows(bench, cq::R_BANK) != 0) bench.fail("testbench plan: a dense segment is over the bank limit");
  if (bench.failed()) return false;

  bool pass = finish(bench, "overflow_boundary", 40ull * 1000 * 1000);
  int neighbours = check_neighbour_rule(bench);
  print_reasons(bench, "overflow_boundary");
  if (neighbours < 5) bench.fail("only " + std::to_string(neighbours) + " neighbour segments, 5 planned");
  if (bench.stall_cycles() == 0) bench.fail("the output stalls never held s_syn_tready low");
  return pass && !bench.failed();
}

// Register values expected after reset
void expect_reset_values(Bench& bench, const std::string& when) {
  const struct {
    uint32_t addr, value;
    const char* name;
  } registers[] = {
      {CQ_REG_ID, CQ_ID_RESET, "ID"},
      {CQ_REG_PARAMS, CQ_PARAMS_VALUE(CQ_D, CQ_NUM_ENGINES, CQ_RING_SLOTS, CQ_MAX_DEFECTS, CQ_CHECK_TYPE), "PARAMS"},
      {CQ_REG_CTRL, CQ_CTRL_RESET, "CTRL"},
      {CQ_REG_WEIGHTS, CQ_WEIGHTS_RESET, "WEIGHTS"},
      {CQ_REG_STATUS, CQ_STATUS_RESET, "STATUS"},
      {CQ_REG_ERRORS, CQ_ERRORS_RESET, "ERRORS"},
      {CQ_REG_IRQ_ENABLE, CQ_IRQ_ENABLE_RESET, "IRQ_ENABLE"},
      {CQ_REG_CNT_CLEAR, 0, "CNT_CLEAR"},
      {CQ_REG_CNT_SEGMENTS, CQ_CNT_RESET, "CNT_SEGMENTS"},
      {CQ_REG_CNT_INVALID, CQ_CNT_RESET, "CNT_INVALID"},
      {CQ_REG_CNT_OVERFLOW, CQ_CNT_RESET, "CNT_OVERFLOW"},
      {CQ_REG_CNT_STALL, CQ_CNT_RESET, "CNT_STALL"},
      {CQ_REG_PEAK_WAITING, CQ_PEAK_WAITING_RESET, "PEAK_WAITING"},
  };
  for (const auto& reg : registers) bench.apb_expect(reg.addr, 0xffffffffu, reg.value, std::string(reg.name) + " " + when);
  bench.run_apb(2000);
}

// irq a few cycles after IRQ_ENABLE is written
bool irq_with_enable(Bench& bench, uint32_t enable) {
  bench.apb_write(CQ_REG_IRQ_ENABLE, enable);
  bench.run_apb();
  bench.step();
  bench.step();
  return bench.irq();
}

// Counters against the model, reset values, weight checks, W1C and irq
bool test_registers(const Options& options) {
  uint64_t seed = seed_of(options, 211);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  int stabs = geometry.num_stabs;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  uint64_t tag_pass = 3ull * d * stabs + 500;
  bench.reset(5);

  // Reset values, STATUS once the engines have written their tags
  bench.apb_read(CQ_REG_STATUS, [](uint32_t data, bool) {
    std::printf("  registers: STATUS %s in the first access after reset\n", hex_word(data).c_str());
  });
  bench.run_apb();
  bench.run_cycles(tag_pass);
  expect_reset_values(bench, "after reset");

  // Weights outside 1 to 4 in either field answer pslverr and change nothing
  const uint32_t weights = CQ_WEIGHTS_VALUE(3, 1);
  bench.apb_write(CQ_REG_WEIGHTS, weights);
  bench.apb_expect(CQ_REG_WEIGHTS, 0xffffffffu, weights, "WEIGHTS after a write of 3/1");
  for (uint32_t bad : {0u, 5u, 7u}) {
    bench.apb_write(CQ_REG_WEIGHTS, CQ_WEIGHTS_VALUE(bad, 2), 1);
    bench.apb_write(CQ_REG_WEIGHTS, CQ_WEIGHTS_VALUE(4, bad), 1);
    bench.apb_write(CQ_REG_WEIGHTS, CQ_WEIGHTS_VALUE(bad, bad), 1);
    bench.apb_expect(CQ_REG_WEIGHTS, 0xffffffffu, weights, "WEIGHTS after a write with weight " + std::to_string(bad));
  }
  bench.apb_write(CQ_REG_IRQ_ENABLE, CQ_ERR_ALL_MASK);
  bench.apb_expect(CQ_REG_IRQ_ENABLE, CQ_ERR_ALL_MASK, CQ_ERR_ALL_MASK, "IRQ_ENABLE after a write of 0xf");
  bench.apb_write(CQ_REG_IRQ_ENABLE, 0);
  bench.apb_expect(CQ_REG_IRQ_ENABLE, 0xffffffffu, 0, "IRQ_ENABLE after a write of 0");
  bench.run_apb();

  // Mixed run at the weights above: valid, overflow with neighbours, bank,
  // protocol, and a long output stall
  bench.set_plan_weights(3, 1);
  bench.set_ready(ReadyMode::Random, 0.7);
  int fill = 3 * CQ_MAX_DEFECTS / 4;
  bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d + 3, p, q, seed * 100), 3, 1, 0);
  Pattern overflow(geometry, 3 * d + 4);
  dense_rounds(overflow, stabs, 0, d - 1, fill, 0);
  dense_rounds(overflow, stabs, d, 2 * d - 1, fill, 5);
  int overflow_first = bench.planned_beats();
  bench.add_experiment(overflow.build(geometry), 3, 1, 0);
  Pattern bank(geometry, 2 * d + 1);
  dense_rounds(bank, stabs, 0, d - 1, CQ_MAX_DEFECTS + 8, 3);
  bench.add_experiment(bank.build(geometry), 3, 1, 0);
  cq::NoisyExperiment protocol = cq::make_noisy_experiment(geometry, d + 3, p, q, seed * 100 + 1);
  protocol.beats.back().tlast = false;
  bench.add_experiment(protocol, 3, 1, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 4 * d, p, q, seed * 100 + 2), 3, 1, 0);
  uint64_t hold = 20000 + 2000ull * d;
  bench.at_accept(overflow_first, [&bench, hold]() { bench.stall_output_until(bench.cycle() + hold); });

  // Counts from the model
  bench.prepare();
  uint32_t segments = 0, invalid = 0, neighbour = 0;
  for (const cq::SegmentOut& segment : bench.expected_segments()) {
    ++segments;
    invalid += segment.reason != 0;
    neighbour += (segment.reason & cq::R_NEIGHBOUR) != 0;
  }
  uint32_t overflowed = static_cast<uint32_t>(logged_windows(bench, cq::R_OVERFLOW));
  int banked = logged_windows(bench, cq::R_BANK), protocol_windows = logged_windows(bench, cq::R_PROTOCOL);
  std::printf("  registers: model gives %u segments, %u invalid, %u neighbour, %u windows overflowed, %d bank, %d protocol\n",
              segments, invalid, neighbour, overflowed, banked, protocol_windows);
  if (invalid == segments || overflowed == 0 || neighbour == 0 || banked == 0 || protocol_windows == 0) {
    bench.fail("testbench plan: the mixed run lacks a valid, overflowed, neighbour, bank or protocol segment");
    return false;
  }

  bool pass = finish(bench, "registers", 40ull * 1000 * 1000);
  bench.apb_expect(CQ_REG_CNT_SEGMENTS, 0xffffffffu, segments, "CNT_SEGMENTS against the model");
  bench.apb_expect(CQ_REG_CNT_INVALID, 0xffffffffu, invalid, "CNT_INVALID against the model");
  bench.apb_expect(CQ_REG_CNT_OVERFLOW, 0xffffffffu, overflowed, "CNT_OVERFLOW against the model");
  uint64_t stalls = bench.stall_cycles();
  bench.apb_expect(CQ_REG_CNT_STALL, 0xffffffffu, static_cast<uint32_t>(stalls), "CNT_STALL against the harness");
  const uint32_t all_errors = CQ_ERR_OVERFLOW_MASK | CQ_ERR_BANK_MASK | CQ_ERR_PROTOCOL_MASK;
  bench.apb_expect(CQ_REG_ERRORS, 0xffffffffu, all_errors, "ERRORS after the mixed run");
  bench.apb_read(CQ_REG_PEAK_WAITING, [](uint32_t data, bool) {
    std::printf("  registers: PEAK_WAITING %u after the mixed run\n", data);
  });
  bench.run_apb();
  std::printf("  registers: %llu stall cycles\n", static_cast<unsigned long long>(stalls));
  if (stalls == 0) bench.fail("the output stall never held s_syn_tready low");
  if (check_neighbour_rule(bench) == 0) bench.fail("no neighbour segment received");

  // irq for each error source alone, then masked
  for (int bit = 0; bit < 4; ++bit) {
    bool expect = ((all_errors >> bit) & 1) != 0;
    if (irq_with_enable(bench, 1u << bit) != expect) {
      bench.fail("irq " + std::string(expect ? "low" : "high") + " with IRQ_ENABLE bit " + std::to_string(bit) +
                 " alone and ERRORS " + hex_word(all_errors));
    }
  }
  if (irq_with_enable(bench, 0)) bench.fail("irq high with IRQ_ENABLE clear");
  if (!irq_with_enable(bench, CQ_ERR_ALL_MASK)) bench.fail("irq low with every enable set");

  // ERRORS is write one to clear, bit by bit
  bench.apb_write(CQ_REG_ERRORS, 0);
  bench.apb_expect(CQ_REG_ERRORS, 0xffffffffu, all_errors, "ERRORS after a write of 0");
  uint32_t left = all_errors;
  for (uint32_t bit : {CQ_ERR_BANK_MASK, CQ_ERR_INTERNAL_MASK, CQ_ERR_OVERFLOW_MASK, CQ_ERR_PROTOCOL_MASK}) {
    bench.apb_write(CQ_REG_ERRORS, bit);
    left &= ~bit;
    bench.apb_expect(CQ_REG_ERRORS, 0xffffffffu, left, "ERRORS after a write of " + hex_word(bit));
    bench.run_apb();
    if (irq_with_enable(bench, bit)) bench.fail("irq high from ERRORS bit " + hex_word(bit) + " after its clear");
    bool expect = left != 0;
    if (irq_with_enable(bench, CQ_ERR_ALL_MASK) != expect) {
      bench.fail("irq " + std::string(expect ? "low" : "high") + " with ERRORS " + hex_word(left) + " and every enable set");
    }
  }

  // Every register back to its reset value after a reset in a busy state
  cq::NoisyExperiment closing = cq::make_noisy_experiment(geometry, 1, p, q, seed * 100 + 3);
  closing.beats.back().tlast = false;
  bench.add_experiment(closing, 3, 1, 0);
  bench.run(1000000);
  bench.apb_write(CQ_REG_IRQ_ENABLE, CQ_ERR_PROTOCOL_MASK | CQ_ERR_OVERFLOW_MASK);
  bench.apb_write(CQ_REG_WEIGHTS, CQ_WEIGHTS_VALUE(4, 3));
  bench.apb_write(CQ_REG_CTRL, 0);
  bench.run_apb();
  bench.step();
  if (!bench.irq()) bench.fail("irq low with ERRORS.protocol and its enable set before the reset");
  bench.reset(4);
  bench.step();
  if (bench.irq()) bench.fail("irq high after reset");
  bench.run_cycles(tag_pass);
  expect_reset_values(bench, "after a reset with counters, errors and enables set");

  // Traffic resumes at the reset weights
  bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d + 1, p, q, seed * 100 + 4), 2, 2, 0);
  pass &= finish(bench, "registers after reset", 10ull * 1000 * 1000);
  return pass && !bench.failed();
}

// Resets with a beat offered from the first reset cycle on, the output held
// low and an APB access pending, each into a busy block: mid segment with a
// frame word waiting, while a peel runs, and idle. Round 0 of a new experiment
// is offered in the first cycle after each reset.
bool test_reset_first_beat(const Options& options) {
  uint64_t seed = seed_of(options, 241);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);
  bench.set_reset_probe(true);
  bench.check_first_cycle_after_reset();
  const char* phases[] = {"mid segment with a frame word waiting", "while a peel runs", "idle"};
  bool pass = true;
  for (int phase = 0; phase < 3; ++phase) {
    // Traffic to reset into
    if (phase < 2) {
      for (int e = 0; e < 3; ++e) {
        bench.add_experiment(cq::make_noisy_experiment(geometry, 4 * d + e, 2 * p, 2 * q, seed * 100 + 10 * phase + e), 2,
                             2, 0);
      }
      if (phase == 0) bench.stall_output_until(~0ull);
      bool reached = false;
      uint64_t limit = bench.cycle() + 4000000;
      while (!reached && !bench.failed() && bench.cycle() < limit) {
        bench.run_cycles(1);
        if (phase == 0) {
          reached = bench.accepted_beats() >= 3 * d + d / 2 && bench.frame_valid();
        } else {
          reached = bench.peels_active() > 0 && bench.accepted_beats() > 0;
        }
      }
      if (!reached) {
        bench.fail(std::string("testbench plan: no reset point ") + phases[phase]);
        return false;
      }
      bench.stall_output_until(0);
    }
    std::printf("  reset_first_beat: reset %s at cycle %llu after %d beats\n", phases[phase],
                static_cast<unsigned long long>(bench.cycle()), bench.accepted_beats());
    bench.clear_apb();
    bench.reset(3 + phase);

    // Round 0 of the next experiment, in the first cycle after reset
    bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d + 5, p, q, seed * 100 + 50 + phase), 2, 2, 0);
    bench.add_experiment(cq::make_noisy_experiment(geometry, d + 2, p, q, seed * 100 + 60 + phase), 2, 2, 0);
    pass &= finish(bench, std::string("reset_first_beat ") + phases[phase], 20ull * 1000 * 1000);
    if (bench.accepted_beats() == 0 || bench.accept_cycle(0) != bench.reset_end_cycle()) {
      bench.fail(std::string("round 0 after the reset ") + phases[phase] + " was not accepted in the first cycle");
      pass = false;
    }
  }
  return pass && !bench.failed();
}

// A reset of exactly one cycle in mid traffic, with a segment open, a peel
// running and a frame word waiting on a stalled output. In that one reset
// cycle the bound checkers still sample the busy state, which a longer reset
// has cleared by its last cycle. Round 0 of a new experiment is offered in
// the first cycle after it, and the experiments after it are checked.
bool test_reset_one_cycle(const Options& options) {
  uint64_t seed = seed_of(options, 271);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  double p = rate(options.p, 0.01), q = rate(options.q, 0.01);
  bench.reset(5);

  // Traffic to reset into
  for (int e = 0; e < 3; ++e) {
    bench.add_experiment(cq::make_noisy_experiment(geometry, 8 * d + e, 2 * p, 2 * q, seed * 100 + e), 2, 2, 0);
  }
  bench.stall_output_until(~0ull);
  bool reached = false;
  uint64_t limit = bench.cycle() + 4000000;
  while (!reached && !bench.failed() && bench.cycle() < limit) {
    bench.run_cycles(1);
    reached = bench.accepted_beats() > 2 * d && bench.accepted_beats() < bench.planned_beats() &&
              bench.frame_valid() && bench.peels_active() > 0;
  }
  if (!reached) {
    bench.fail("testbench plan: no reset point with a peel running and a frame word waiting");
    return false;
  }
  std::printf("  reset_one_cycle: reset at cycle %llu after %d of %d beats, %d segments out, %d peels running\n",
              static_cast<unsigned long long>(bench.cycle()), bench.accepted_beats(), bench.planned_beats(),
              bench.segments_received(), bench.peels_active());
  bool pass = !bench.failed();

  bench.stall_output_until(0);
  bench.set_ready(ReadyMode::Random, 0.7);
  bench.clear_apb();
  bench.reset(1);
  bench.check_first_cycle_after_reset();
  bench.apb_expect(CQ_REG_WEIGHTS, 0xffffffffu, CQ_WEIGHTS_RESET, "WEIGHTS after reset");
  bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d + 5, p, q, seed * 100 + 10), 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, d + 2, p, q, seed * 100 + 11), 2, 2, 0);
  pass &= finish(bench, "reset_one_cycle", 20ull * 1000 * 1000);
  if (bench.accepted_beats() == 0 || bench.accept_cycle(0) != bench.reset_end_cycle()) {
    bench.fail("round 0 after the reset was not accepted in the first cycle");
    pass = false;
  }
  return pass && !bench.failed();
}

// Windows at the defect limit and one past it: an A window and a B window
// holding exactly MAX_DEFECTS defects, and an A window holding one more
bool test_defect_limit(const Options& options) {
  uint64_t seed = seed_of(options, 251);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  int stabs = geometry.num_stabs;
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.8);

  // Pairs of detectors on alternate rounds of one segment
  int pairs_per_segment = ((d - 1) / 2) * stabs;
  if (2 * pairs_per_segment < CQ_MAX_DEFECTS) {
    std::printf("  defect_limit: a segment of D=%d holds at most %d detectors in pairs, under the limit of %d, so no "
                "window reaches the limit in this build\n", d, 2 * pairs_per_segment, CQ_MAX_DEFECTS);
    return true;
  }

  // A_1 at the limit, core 1 dense
  Pattern at_limit(geometry, 5 * d);
  dense_rounds(at_limit, stabs, 2 * d, 3 * d - 1, CQ_MAX_DEFECTS, 0);
  bench.add_experiment(at_limit.build(geometry), 2, 2, 0);

  // B_0 at the limit, seam 0 dense and the experiment closed in core 1
  Pattern seam_limit(geometry, 3 * d);
  dense_rounds(seam_limit, stabs, d, 2 * d - 1, CQ_MAX_DEFECTS, 3);
  bench.add_experiment(seam_limit.build(geometry), 2, 2, 0);

  // A_1 one past the limit: core 1 dense and one boundary detector in seam 1
  Pattern past_limit(geometry, 5 * d);
  dense_rounds(past_limit, stabs, 2 * d, 3 * d - 1, CQ_MAX_DEFECTS, 5);
  past_limit.flip_data(3 * d, boundary_edges(geometry).front().second);
  bench.add_experiment(past_limit.build(geometry), 2, 2, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 2 * d + 1, 0.01, 0.01, seed * 100), 2, 2, 0);

  // The plan must give these counts in the model
  bench.prepare();
  struct Want {
    int experiment;
    bool is_b;
    int k;
    size_t defects;
    const char* what;
  };
  const Want wants[] = {
      {0, false, 1, static_cast<size_t>(CQ_MAX_DEFECTS), "A_1 at the limit"},
      {1, true, 0, static_cast<size_t>(CQ_MAX_DEFECTS), "B_0 at the limit"},
      {1, false, 0, static_cast<size_t>(CQ_MAX_DEFECTS), "A_0 at the limit"},
      {2, false, 1, static_cast<size_t>(CQ_MAX_DEFECTS) + 1, "A_1 one past the limit"},
  };
  for (const Want& want : wants) {
    bool found = false;
    for (const cq::WindowLog& window : bench.window_log()) {
      if (window.experiment != want.experiment || window.is_b != want.is_b || window.k != want.k) continue;
      found = true;
      uint8_t reason = want.defects > static_cast<size_t>(CQ_MAX_DEFECTS) ? cq::R_OVERFLOW : 0;
      if (window.defects.size() != want.defects || window.result.reason != reason) {
        bench.fail(std::string("testbench plan: ") + want.what + " has " + std::to_string(window.defects.size()) +
                   " defects and reasons " + std::to_string(window.result.reason));
      }
    }
    if (!found) bench.fail(std::string("testbench plan: no window for ") + want.what);
  }
  if (logged_windows(bench, cq::R_BANK) != 0) bench.fail("testbench plan: a segment is over the bank limit");
  if (bench.failed()) return false;
  return finish(bench, "defect_limit", 40ull * 1000 * 1000);
}

// B_0 one defect past the limit of 32 at D = 5: its seam holds fewer detectors
// than the limit, and the artificial defects of A_0 and A_1, both valid, land
// on clear seam nodes. A clean experiment follows.
bool test_seam_overflow(const Options& options) {
  const std::string name = "seam_overflow_d5.case";
  uint64_t seed = seed_of(options, 261);
  Bench bench(options, seed);
  const cq::Geometry& geometry = bench.geometry();
  int d = geometry.d;
  if (CQ_D != 5 || CQ_MAX_DEFECTS != 32) {
    bench.fail(name + " is written for D=5 and MAX_DEFECTS=32, and this build has D=" + std::to_string(CQ_D) +
               " and MAX_DEFECTS=" + std::to_string(CQ_MAX_DEFECTS));
    return false;
  }
  if (options.cases.empty()) {
    bench.fail("no case folder given (+cases=DIR)");
    return false;
  }
  CaseFile file;
  std::string error;
  if (!read_case(options.cases, name, &file, &error)) {
    bench.fail(error);
    return false;
  }
  if (file.d != d || file.rounds != 3 * d) {
    bench.fail(name + ": expected D=5 and three segments");
    return false;
  }
  Pattern pattern(geometry, file.rounds);
  if (!case_pattern(geometry, name, file, &pattern, &error)) {
    bench.fail(error);
    return false;
  }
  cq::NoisyExperiment experiment = pattern.build(geometry);
  bench.reset(5);
  bench.set_ready(ReadyMode::Random, 0.8);
  bench.add_experiment(experiment, file.ws, file.wt, 0);
  bench.add_experiment(cq::make_noisy_experiment(geometry, 3 * d + 2, 0.01, 0.01, seed * 100), 2, 2, 0);

  // Seam detectors under the limit, so the overflow comes from the artificial defects
  std::vector<std::vector<uint8_t>> detectors = cq::detectors_of(geometry, experiment.beats);
  int seam_detectors = 0;
  for (int r = d; r < 2 * d; ++r) {
    seam_detectors += static_cast<int>(std::count(detectors[r].begin(), detectors[r].end(), 1));
  }

  // The plan must overflow B_0 alone
  bench.prepare();
  const cq::WindowLog* a0 = nullptr;
  const cq::WindowLog* b0 = nullptr;
  const cq::WindowLog* a1 = nullptr;
  int invalid = 0;
  for (const cq::WindowLog& window : bench.window_log()) {
    invalid += window.result.reason != 0;
    if (window.experiment != 0) continue;
    if (!window.is_b && window.k == 0) a0 = &window;
    if (window.is_b && window.k == 0) b0 = &window;
    if (!window.is_b && window.k == 1) a1 = &window;
  }
  if (!a0 || !b0 || !a1) {
    bench.fail("testbench plan: " + name + " lacks A_0, B_0 or A_1");
    return false;
  }
  size_t loaded = b0->defects.size();
  std::printf("  seam_overflow: seam 0 holds %d detectors, B_0 loads %zu defects, A_0 %zu and A_1 %zu\n",
              seam_detectors, loaded, a0->defects.size(), a1->defects.size());
  if (seam_detectors > CQ_MAX_DEFECTS || loaded != static_cast<size_t>(CQ_MAX_DEFECTS) + 1 ||
      b0->result.reason != cq::R_OVERFLOW || a0->result.reason != 0 || a1->result.reason != 0 || invalid != 1) {
    bench.fail("testbench plan: " + name + " does not overflow B_0 alone past the limit by one artificial defect");
    return false;
  }

  bool pass = finish(bench, "seam_overflow", 10ull * 1000 * 1000);

  // Status words of the three segments on the port
  const std::vector<std::vector<uint32_t>>& received = bench.received_segments();
  if (received.size() < 3) {
    bench.fail("fewer than three segments received");
    return false;
  }
  for (int n = 0; n < 3; ++n) {
    uint32_t status = received[n].back();
    bool valid = (status & CQ_FRAME_VALID_MASK) != 0;
    uint32_t reason = (status & CQ_FRAME_REASON_MASK) >> CQ_FRAME_REASON_SHIFT;
    bool seam = n == 1;
    if (valid == seam || reason != (seam ? CQ_REASON_OVERFLOW : 0u)) {
      bench.fail("segment " + std::to_string(n) + " status " + hex_word(status) + ": expected " +
                 (seam ? "invalid with the overflow reason alone" : "valid"));
    }
  }
  return pass && !bench.failed();
}

}  // namespace

// ============================================================================
// Registry and command line
// ============================================================================
namespace {

void register_tests() {
  auto& tests = test_registry();
  tests.push_back({"smoke", test_smoke, "smoke"});
  tests.push_back({"random_paced", test_random_paced, "default"});
  tests.push_back({"random_b2b", test_random_b2b, "default"});
  tests.push_back({"budget", test_budget, "default"});
  tests.push_back({"core_edge_chain", test_core_edge_chain, "default"});
  tests.push_back({"corner_cluster", test_corner_cluster, "default"});
  tests.push_back({"final_round_positions", test_final_round_positions, "default"});
  tests.push_back({"final_seams", test_final_seams, "default"});
  tests.push_back({"final_seams_after_reset", test_final_seams_after_reset, "default"});
  tests.push_back({"short_after_long", test_short_after_long, "default"});
  tests.push_back({"output_stall", test_output_stall, "default"});
  tests.push_back({"ring_status", test_ring_status, "default"});
  tests.push_back({"out_of_order", test_out_of_order, "default"});
  tests.push_back({"lengths", test_lengths, "default"});
  tests.push_back({"reset_mid_traffic", test_reset_mid_traffic, "default"});
  tests.push_back({"reset_apb_first_cycle", test_reset_apb_first_cycle, "default"});
  tests.push_back({"reset_storm", test_reset_storm, "default"});
  tests.push_back({"protocol", test_protocol, "default"});
  tests.push_back({"enable_toggle", test_enable_toggle, "default"});
  tests.push_back({"weight_write", test_weight_write, "default"});
  tests.push_back({"overflow", test_overflow, "default"});
  tests.push_back({"mixed", test_mixed, "default"});
  tests.push_back({"seq_wrap", test_seq_wrap, "long"});
  tests.push_back({"cases", test_cases, "default"});
  tests.push_back({"overflow_boundary", test_overflow_boundary, "limits"});
  tests.push_back({"registers", test_registers, "limits"});
  tests.push_back({"reset_first_beat", test_reset_first_beat, "default"});
  tests.push_back({"reset_one_cycle", test_reset_one_cycle, "default"});
  tests.push_back({"defect_limit", test_defect_limit, "default"});
  tests.push_back({"seam_overflow", test_seam_overflow, "limits"});
}

void usage() {
  std::printf("usage: tb [+test=NAME|all|smoke] [+seed=N] [+rounds=N] [+p=X] [+q=X] [+watchdog=N] [+verbose] [+list]\n");
}

}  // namespace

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
    } else if (starts_with(body, "rounds=")) {
      options.rounds = std::atoi(body.c_str() + 7);
    } else if (starts_with(body, "p=")) {
      options.p = std::atof(body.c_str() + 2);
    } else if (starts_with(body, "q=")) {
      options.q = std::atof(body.c_str() + 2);
    } else if (starts_with(body, "watchdog=")) {
      options.watchdog = std::atol(body.c_str() + 9);
    } else if (body == "assert_continue") {
      options.assert_continue = true;
    } else if (starts_with(body, "cases=")) {
      options.cases = body.substr(6);
    } else if (body == "mutate") {
      options.mutate = true;
    } else if (body == "verbose") {
      options.verbose = 1;
    } else if (body == "list") {
      list = true;
    } else if (body == "help" || body == "h") {
      usage();
      return 0;
    } else if (!starts_with(arg, "+") && !starts_with(arg, "-")) {
      options.test = arg;
    } else {
      std::printf("unknown argument %s\n", arg.c_str());
      usage();
      return 2;
    }
  }
  if (list) {
    for (const TestEntry& entry : test_registry()) std::printf("%s %s\n", entry.name.c_str(), entry.group.c_str());
    return 0;
  }

  // Selection: a name, a group, or a comma separated list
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
      bool group = name == "all" ? entry.group == "default" || entry.group == "smoke" : entry.group == name;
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

  return run_selected(selected, options, options);
}

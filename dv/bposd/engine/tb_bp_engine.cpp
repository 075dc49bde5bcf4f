// ============================================================================
// tb_bp_engine.cpp : BP engine against the reference model's BP
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <type_traits>
#include <vector>

#include "Vcq_bp_engine.h"
#include "cq_bp_model.h"
#include "verilated.h"

#ifndef CQ_CODE
#define CQ_CODE 0
#endif
#ifndef CQ_CHECK_TYPE
#define CQ_CHECK_TYPE 0
#endif

namespace {

// ============================================================================
// Wide port access
// ============================================================================
template <typename T>
int get_bit(const T& word, int bit) {
  return (word[bit / 32] >> (bit % 32)) & 1u;
}

// Ports of up to 64 bits are plain integers, wider ones are word arrays.
template <typename T>
void set_bits(T& word, const std::vector<uint8_t>& bits, int offset, int count) {
  if constexpr (std::is_integral_v<T>) {
    word = 0;
    for (int i = 0; i < count; ++i)
      if (bits[offset + i]) word |= T(1) << i;
  } else {
    for (int w = 0; w < (count + 31) / 32; ++w) word[w] = 0;
    for (int i = 0; i < count; ++i)
      if (bits[offset + i]) word[i / 32] |= 1u << (i % 32);
  }
}

template <typename T>
int get_byte(const T& word, int index) {
  return int8_t((word[index / 4] >> (8 * (index % 4))) & 0xffu);
}

// ============================================================================
// Bench
// ============================================================================
struct Window {
  std::vector<uint8_t> delta;  // W*M, zero past R
  int rounds = 0;
  bool final = false;
  cqbp::Settings settings;
  std::string kind;
};

class Bench {
 public:
  Bench(const cqbp::Build& build, VerilatedContext* context)
      : build_(build), model_(build), top_(new Vcq_bp_engine(context)) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->det_we = 0;
    top_->start = 0;
    top_->post_rd_en = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }

  // Load, start, wait for done and compare. Returns the failure count.
  int run(const Window& window, std::mt19937_64& rng, int* cycles_out) {
    const int W = build_.W, M = build_.M(), V = build_.V();
    const int limit = window.settings.limit;

    // settings, steady from the load on
    top_->rounds = window.rounds;
    top_->final_window = window.final;
    top_->llr_data = window.settings.llr_data;
    top_->llr_meas = window.settings.llr_meas;
    top_->limit = limit;
    top_->scale = window.settings.scale;

    // an idle read of the posterior port beside the load
    for (int u = 0; u < W; ++u) {
      top_->det_we = 1;
      top_->det_round = u;
      set_bits(top_->det_bits, window.delta, u * M, M);
      top_->post_rd_en = rng() & 1;
      top_->post_rd_round = rng() % W;
      tick();
    }
    top_->det_we = 0;
    top_->post_rd_en = 0;
    for (int gap = rng() % 3; gap > 0; --gap) tick();

    top_->start = 1;
    tick();
    top_->start = 0;
    const uint64_t started = cycle_;
    const uint64_t watchdog = uint64_t(limit) * (W + 8) + 64;
    while (!top_->done) {
      tick();
      if (cycle_ - started > watchdog) {
        std::printf("FAIL %s: no done after %llu cycles\n", window.kind.c_str(),
                    (unsigned long long)(cycle_ - started));
        return 1;
      }
    }
    const int cycles = int(cycle_ - started);
    *cycles_out = cycles;

    int failures = 0;
    auto fail = [&](const char* what) {
      if (failures++ < 4)
        std::printf("FAIL %s R=%d final=%d limit=%d scale=%d llr=%d/%d: %s\n", window.kind.c_str(),
                    window.rounds, window.final, limit, window.settings.scale,
                    window.settings.llr_data, window.settings.llr_meas, what);
    };

    const int iterations = top_->iterations;
    const bool converged = top_->converged;
    std::vector<uint8_t> decisions(W * V);
    for (int v = 0; v < W * V; ++v) decisions[v] = get_bit(top_->decisions, v);
    for (int d = 0; d < W * M; ++d)
      if (get_bit(top_->detectors, d) != window.delta[d]) {
        fail("detectors differ from the load");
        break;
      }

    // checks without the model
    if (iterations < 1 || iterations > limit) fail("iterations outside 1 .. limit");
    if (converged && !meets_detectors(window, decisions)) fail("converged with an unmet detector");
    if (cycles > limit * (W + 8) + 1) fail("start to done past limit * (W + 8)");
    const bool quiet = std::none_of(window.delta.begin(), window.delta.end(), [](uint8_t b) { return b; });
    if (quiet && (!converged || iterations != 1 ||
                  std::any_of(decisions.begin(), decisions.end(), [](uint8_t b) { return b; })))
      fail("window without defects did not converge at iteration 1 with zero decisions");

    // model
    const cqbp::BpResult expect = model_.run_bp(window.delta, window.rounds, window.final, window.settings);
    if (iterations != expect.iterations || converged != expect.converged) {
      char text[128];
      std::snprintf(text, sizeof text, "iterations %d converged %d, model %d %d", iterations, converged,
                    expect.iterations, expect.converged);
      fail(text);
    }
    for (int v = 0; v < W * V; ++v)
      if (decisions[v] != expect.decisions[v]) {
        char text[96];
        std::snprintf(text, sizeof text, "decision of variable %d is %d, model %d", v, decisions[v],
                      expect.decisions[v]);
        fail(text);
        break;
      }

    // posteriors through the read port
    for (int u = 0; u < W; ++u) {
      top_->post_rd_en = 1;
      top_->post_rd_round = u;
      tick();
      top_->post_rd_en = 0;
      top_->eval();
      for (int j = 0; j < V; ++j) {
        const int got = get_byte(top_->post_rd_data, j);
        const int want = expect.posteriors[u * V + j];
        if (got != want) {
          char text[96];
          std::snprintf(text, sizeof text, "posterior of variable %d is %d, model %d", u * V + j, got,
                        want);
          fail(text);
          u = W;
          break;
        }
      }
    }
    return failures;
  }

  const cqbp::Model& model() const { return model_; }

 private:
  bool meets_detectors(const Window& window, const std::vector<uint8_t>& x) const {
    const int M = build_.M(), N = build_.N(), V = build_.V();
    for (int u = 0; u < window.rounds; ++u)
      for (int c = 0; c < M; ++c) {
        int parity = window.delta[u * M + c] ^ x[u * V + N + c];
        for (int p = 0; p < 6; ++p) parity ^= x[u * V + model_.edge_qubit(c, p)];
        if (u > 0) parity ^= x[(u - 1) * V + N + c];
        if (parity) return false;
      }
    return true;
  }

  cqbp::Build build_;
  cqbp::Model model_;
  std::unique_ptr<Vcq_bp_engine> top_;
  uint64_t cycle_ = 0;
};

// ============================================================================
// Windows
// ============================================================================
// Sparse windows take their detectors from random data and measurement
// errors, dense ones are random detector bits, quiet ones have none.
Window make_window(const cqbp::Build& build, const cqbp::Model& model, std::mt19937_64& rng,
                   int index) {
  const int W = build.W, M = build.M(), N = build.N();
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Window window;
  window.delta.assign(W * M, 0);

  const int shape = rng() % 4;
  window.final = shape == 0 || (shape == 1 && (rng() & 1));
  window.rounds = shape == 0 ? 1 + int(rng() % W) : W;

  cqbp::Settings& s = window.settings;
  if (rng() % 3 == 0) {
    s.llr_data = 1 + int(rng() % 127);
    s.llr_meas = 1 + int(rng() % 127);
  } else {
    s.llr_data = 18;
    s.llr_meas = 18;
  }
  s.scale = int(rng() % 5);
  s.limit = (rng() % 3 == 0) ? build.I_MAX() : 1 + int(rng() % build.I_MAX());
  s.osd = false;

  const int kind = index % 8 == 0 ? 0 : (index % 8 < 6 ? 1 : 2);
  const int R = window.rounds;
  if (kind == 0) {
    window.kind = "quiet";
  } else if (kind == 1) {
    window.kind = "sparse";
    const double p = 0.0005 + 0.01 * unit(rng);
    for (int u = 0; u < R; ++u) {
      for (int q = 0; q < N; ++q)
        if (unit(rng) < p)
          for (int t = 0; t < 3; ++t) window.delta[u * M + model.qubit_check(q, t)] ^= 1;
      for (int c = 0; c < M; ++c)
        if (unit(rng) < p && !(window.final && u == R - 1)) {
          window.delta[u * M + c] ^= 1;
          if (u + 1 < R) window.delta[(u + 1) * M + c] ^= 1;
        }
    }
    // a carry left from the window before
    if (rng() % 4 == 0)
      for (int c = 0; c < M; ++c)
        if (unit(rng) < p) window.delta[c] ^= 1;
  } else {
    window.kind = "dense";
    const double density = 0.05 + 0.45 * unit(rng);
    for (int d = 0; d < R * M; ++d) window.delta[d] = unit(rng) < density;
  }
  return window;
}

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  int seed = 1;
  int cases = 200;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::atoi(argv[i] + 6);
    if (!std::strncmp(argv[i], "+cases=", 7)) cases = std::atoi(argv[i] + 7);
  }

  const cqbp::Build build = cqbp::default_build(CQ_CODE, CQ_CHECK_TYPE);
  Bench bench(build, context.get());
  std::mt19937_64 rng(0x5eed0000u + seed);

  // Iteration period from the outside: the start-to-done time of an
  // n-iteration run less that of a one-iteration run, over n - 1.
  int passed = 0, failed = 0, converged = 0;
  int worst_cycles = 0, one_cycles = 0;
  std::vector<std::pair<int, int>> runs;  // iterations, cycles
  for (int index = 0; index < cases; ++index) {
    const Window window = make_window(build, bench.model(), rng, index);
    int cycles = 0;
    const int failures = bench.run(window, rng, &cycles);
    (failures ? failed : passed)++;
    const cqbp::BpResult expect =
        bench.model().run_bp(window.delta, window.rounds, window.final, window.settings);
    converged += expect.converged;
    runs.emplace_back(expect.iterations, cycles);
    if (expect.iterations == 1) one_cycles = std::max(one_cycles, cycles);
    if (expect.iterations == build.I_MAX()) worst_cycles = std::max(worst_cycles, cycles);
  }
  int worst_period = 0;
  for (const auto& [iterations, cycles] : runs)
    if (iterations > 1 && one_cycles > 0)
      worst_period = std::max(worst_period, (cycles - one_cycles + iterations - 2) / (iterations - 1));

  std::printf("code %d check type %d seed %d: %d windows, %d converged in the model\n", CQ_CODE,
              CQ_CHECK_TYPE, seed, cases, converged);
  std::printf("cycles start to done: one iteration %d, %d iterations %d (bound %d); "
              "worst iteration period %d (bound %d)\n",
              one_cycles, build.I_MAX(), worst_cycles, build.I_MAX() * (build.W + 8), worst_period,
              build.W + 8);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

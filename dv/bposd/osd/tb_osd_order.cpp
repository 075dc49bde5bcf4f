// ============================================================================
// tb_osd_order.cpp : OSD order and eliminate pair against the reference model
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcq_osd_bench.h"
#include "cq_bp_model.h"
#include "verilated.h"

#ifndef CQ_CODE
#define CQ_CODE 0
#endif
#ifndef CQ_CHECK_TYPE
#define CQ_CHECK_TYPE 0
#endif
#ifndef CQ_K_MAX
#define CQ_K_MAX 0
#endif
#ifndef CQ_R_MAX
#define CQ_R_MAX 0
#endif
#ifndef CQ_E_MAX
#define CQ_E_MAX 0
#endif

namespace {

cqbp::Build make_build() {
  cqbp::Build build = cqbp::default_build(CQ_CODE, CQ_CHECK_TYPE);
  if (CQ_K_MAX) build.K_MAX = CQ_K_MAX;
  if (CQ_R_MAX) build.R_MAX = CQ_R_MAX;
  if (CQ_E_MAX) build.E_MAX = CQ_E_MAX;
  return build;
}

template <typename Wide>
void set_bit(Wide& wide, int bit, bool value) {
  uint32_t mask = 1u << (bit % 32);
  if (value)
    wide[bit / 32] |= mask;
  else
    wide[bit / 32] &= ~mask;
}

// ============================================================================
// Windows
// ============================================================================
struct Window {
  int rounds = 1;
  bool final = false;
  std::vector<int8_t> posteriors;  // W*V, values past the window are noise
  std::vector<uint8_t> delta;      // W*M, zero past R for the model
  std::vector<uint8_t> noise;      // W*M, detector bits past R driven to the unit
};

// Posterior shapes: uniform, reliable with a few likely errors, a few
// repeated values (long runs in one bin), almost all at +127, and a planted
// error set whose detectors form delta, with the errors and some noise
// given negative posteriors as BP would.
constexpr int kShapes = 5;

Window make_window(std::mt19937_64& rng, const cqbp::Build& b, const cqbp::Model& model, int shape) {
  Window w;
  int vr = b.V(), m = b.M();
  w.rounds = 1 + static_cast<int>(rng() % b.W);
  w.final = w.rounds < b.W ? true : (rng() % 3 == 0);
  w.posteriors.resize(b.W * vr);
  int values[3] = {static_cast<int>(rng() % 255) - 127, static_cast<int>(rng() % 255) - 127,
                   static_cast<int>(rng() % 255) - 127};
  int rate = 1 + static_cast<int>(rng() % 12);
  for (int v = 0; v < b.W * vr; ++v) {
    int p;
    switch (shape) {
      case 0: p = static_cast<int>(rng() % 255) - 127; break;
      case 1:
        p = static_cast<int>(rng() % 100) < rate ? static_cast<int>(rng() % 140) - 127
                                                : 20 + static_cast<int>(rng() % 108);
        break;
      case 2: p = values[rng() % 3]; break;
      default: p = rng() % 50 == 0 ? static_cast<int>(rng() % 255) - 127 : 127; break;
    }
    w.posteriors[v] = static_cast<int8_t>(p);
  }
  int density = static_cast<int>(rng() % 35);
  w.delta.assign(b.W * m, 0);
  w.noise.assign(b.W * m, 0);
  for (int d = 0; d < b.W * m; ++d) {
    bool bit = static_cast<int>(rng() % 100) < density;
    if (d < w.rounds * m)
      w.delta[d] = bit;
    else
      w.noise[d] = bit;
  }
  if (shape == 4) {
    std::fill(w.delta.begin(), w.delta.end(), 0);
    int per_mille = 2 + static_cast<int>(rng() % 25);
    for (int v = 0; v < w.rounds * vr; ++v) {
      if (!model.in_window(v, w.rounds, w.final)) continue;
      bool error = static_cast<int>(rng() % 1000) < per_mille;
      bool noise = static_cast<int>(rng() % 1000) < per_mille;
      int p = error ? static_cast<int>(rng() % 120) - 110
                    : (noise ? static_cast<int>(rng() % 60) - 30 : 10 + static_cast<int>(rng() % 118));
      w.posteriors[v] = static_cast<int8_t>(p);
      if (error)
        for (int d : model.variable_detectors(v, w.rounds, w.final)) w.delta[d] ^= 1;
    }
  }
  return w;
}

// ============================================================================
// Bench
// ============================================================================
struct Stats {
  int windows = 0, uncovered = 0, consistent = 0, inconsistent = 0;
  int stop[3] = {0, 0, 0};
  int max_order = 0, max_elim = 0, max_sol = 0, max_overhead = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const cqbp::Build& build)
      : build_(build), model_(build), dut_(new Vcq_osd_bench(context)), rng_(7) {
    dut_->rst_n = 0;
    idle();
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_n = 1;
    tick();
  }
  ~Bench() { dut_->final(); }

  void idle() {
    dut_->start = 0;
    dut_->elim_start = 0;
    dut_->sol_start = 0;
  }

  // The posterior word of a read appears one cycle after post_rd_en, and
  // noise is driven in every other cycle.
  void tick() {
    bool read = dut_->post_rd_en;
    int round = dut_->post_rd_round;
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    int vr = build_.V();
    for (int j = 0; j < vr; ++j) {
      uint8_t p = read && window_ ? static_cast<uint8_t>(window_->posteriors[round * vr + j])
                                  : static_cast<uint8_t>(rng_());
      for (int bit = 0; bit < 8; ++bit) set_bit(dut_->post_rd_data, 8 * j + bit, (p >> bit) & 1);
    }
    dut_->eval();
  }

  std::string run(const Window& w, Stats& stats) {
    char text[256];
    const cqbp::Build& b = build_;
    window_ = &w;
    cqbp::OsdResult expect = model_.run_osd(w.posteriors, w.delta, w.rounds, w.final);

    for (int d = 0; d < b.W * b.M(); ++d) set_bit(dut_->detectors, d, w.delta[d] | w.noise[d]);
    dut_->rounds = w.rounds;
    dut_->final_window = w.final;
    dut_->start = 1;
    tick();
    idle();

    // Order, with the fills collected as they come
    struct FillSeen {
      int rows[3];
      int valid, fresh, syn;
    };
    std::vector<FillSeen> fills;
    int cycles = 1;
    while (!dut_->done) {
      if (dut_->fill_valid) {
        FillSeen f;
        int rw = 0;
        while ((1 << rw) < b.R_MAX) ++rw;
        for (int e = 0; e < 3; ++e) f.rows[e] = (dut_->fill_row >> (e * rw)) & ((1 << rw) - 1);
        f.valid = dut_->fill_row_valid;
        f.fresh = dut_->fill_row_new;
        f.syn = dut_->fill_row_syn;
        fills.push_back(f);
      }
      tick();
      if (++cycles > 4 * (b.W + b.E_MAX + 16)) return "order never finished";
    }
    if (dut_->fill_valid) return "fill in the done cycle";
    if (cycles > b.W + b.E_MAX + 16) {
      snprintf(text, sizeof(text), "order took %d cycles, bound %d", cycles, b.W + b.E_MAX + 16);
      return text;
    }
    stats.max_order = std::max(stats.max_order, cycles);
    stats.max_overhead = std::max(stats.max_overhead, cycles - static_cast<int>(dut_->examined));

    if (static_cast<int>(dut_->candidates) != expect.candidates ||
        static_cast<int>(dut_->rows_used) != expect.rows || static_cast<int>(dut_->examined) != expect.examined ||
        static_cast<int>(dut_->stop_reason) != expect.stop || static_cast<bool>(dut_->uncovered) != expect.uncovered) {
      snprintf(text, sizeof(text),
               "counts: candidates %d/%d rows %d/%d examined %d/%d stop %d/%d uncovered %d/%d (got/expected)",
               dut_->candidates, expect.candidates, dut_->rows_used, expect.rows, dut_->examined, expect.examined,
               dut_->stop_reason, expect.stop, dut_->uncovered, expect.uncovered);
      return text;
    }
    if (static_cast<int>(fills.size()) != expect.candidates) return "fill count differs from candidates";

    // Fills and the candidate list
    int next_row = 0;
    for (int k = 0; k < expect.candidates; ++k) {
      int v = expect.candidate_vars[k];
      dut_->cand_index = k;
      dut_->eval();
      if (static_cast<int>(dut_->cand_var) != v) {
        snprintf(text, sizeof(text), "candidate %d: variable %d, expected %d", k, dut_->cand_var, v);
        return text;
      }
      std::vector<int> dets = model_.variable_detectors(v, w.rounds, w.final);
      const FillSeen& f = fills[k];
      for (int e = 0; e < 3; ++e) {
        int row = expect.candidate_rows[3 * k + e];
        bool valid = (f.valid >> e) & 1;
        if (valid != (row >= 0) || (valid && f.rows[e] != row)) {
          snprintf(text, sizeof(text), "candidate %d entry %d: row %d valid %d, expected row %d", k, e, f.rows[e],
                   valid, row);
          return text;
        }
        if (!valid) continue;
        bool fresh = row == next_row;
        if (fresh) ++next_row;
        if (((f.fresh >> e) & 1) != fresh) return "candidate " + std::to_string(k) + ": new flag differs";
        bool syn = fresh && w.delta[dets[e]];
        if (((f.syn >> e) & 1) != syn) return "candidate " + std::to_string(k) + ": syndrome bit differs";
      }
    }

    ++stats.windows;
    ++stats.stop[expect.stop];
    if (expect.uncovered) {
      ++stats.uncovered;
      return "";
    }

    // Elimination
    tick();
    dut_->elim_start = 1;
    tick();
    idle();
    cycles = 1;
    while (!dut_->elim_done) {
      tick();
      if (++cycles > 4 * b.K_MAX + 64) return "eliminate never finished";
    }
    stats.max_elim = std::max(stats.max_elim, cycles);
    if (static_cast<bool>(dut_->consistent) != expect.consistent) {
      snprintf(text, sizeof(text), "consistent %d, expected %d", dut_->consistent, expect.consistent);
      return text;
    }
    if (!expect.consistent) {
      ++stats.inconsistent;
      return "";
    }
    ++stats.consistent;
    tick();
    dut_->sol_start = 1;
    tick();
    idle();
    std::vector<int> got;
    cycles = 1;
    for (;;) {
      if (dut_->sol_valid) got.push_back(dut_->sol_column);
      if (dut_->sol_done) break;
      tick();
      if (++cycles > 4 * b.K_MAX + 64) return "solution never finished";
    }
    stats.max_sol = std::max(stats.max_sol, cycles);
    std::sort(got.begin(), got.end());
    if (got != expect.solution_columns) return "solution columns differ";
    tick();
    return "";
  }

 private:
  cqbp::Build build_;
  cqbp::Model model_;
  std::unique_ptr<Vcq_osd_bench> dut_;
  std::mt19937_64 rng_;
  const Window* window_ = nullptr;
};

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int windows = 250;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 10);
    if (!strncmp(argv[i], "+windows=", 9)) windows = atoi(argv[i] + 9);
  }
  cqbp::Build build = make_build();
  std::mt19937_64 rng(seed);
  Bench bench(context.get(), build);
  cqbp::Model model(build);

  Stats stats;
  int failures = 0;
  for (int n = 0; n < windows; ++n) {
    Window w = make_window(rng, build, model, n % kShapes);
    std::string error = bench.run(w, stats);
    if (!error.empty() && ++failures <= 10)
      printf("FAIL window %d (R %d, final %d, shape %d): %s\n", n, w.rounds, w.final, n % kShapes,
             error.c_str());
  }
  printf("order CODE %d CHECK_TYPE %d K_MAX %d R_MAX %d E_MAX %d seed %llu: %d windows\n", build.code,
         build.check_type, build.K_MAX, build.R_MAX, build.E_MAX, static_cast<unsigned long long>(seed), windows);
  printf("outcomes: stop exhausted %d, K %d, E %d; uncovered %d, consistent %d, inconsistent %d\n", stats.stop[0],
         stats.stop[1], stats.stop[2], stats.uncovered, stats.consistent, stats.inconsistent);
  printf("cycles: order max %d (bound %d, at most %d over the examined count), eliminate max %d (bound %d), "
         "solution max %d (bound %d)\n",
         stats.max_order, build.W + build.E_MAX + 16, stats.max_overhead, stats.max_elim, 2 * build.K_MAX + 8,
         stats.max_sol, build.K_MAX + 8);
  if (failures) {
    printf("FAIL: %d of %d windows\n", failures, windows);
    return 1;
  }
  printf("PASS\n");
  return 0;
}

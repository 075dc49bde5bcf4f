// ============================================================================
// tb_osd_elim.cpp : OSD elimination array against a GF(2) reference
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

#include "Vcq_osd_elim.h"
#include "verilated.h"

#ifndef CQ_K_MAX
#define CQ_K_MAX 128
#endif
#ifndef CQ_R_MAX
#define CQ_R_MAX 256
#endif

namespace {

constexpr int kKMax = CQ_K_MAX;
constexpr int kRMax = CQ_R_MAX;
constexpr int kRowBits = [] {
  int bits = 0;
  while ((1 << bits) < kRMax) ++bits;
  return bits;
}();

// ============================================================================
// Fills
// ============================================================================
struct Fill {
  int rows[3];
  bool valid[3];
  bool is_new[3];
  bool syn[3];
};

struct Problem {
  std::vector<Fill> fills;
  int rows_used = 0;
};

// Candidates are drawn as sets of one to three detectors from a pool, and
// rows are given as the order unit gives them: a new detector takes the next
// free row, and a candidate whose new detectors would pass R_MAX is skipped.
// With a planted error set the syndrome is consistent by construction.
Problem make_problem(std::mt19937_64& rng, int pool, int attempts, bool planted, int density, bool wide) {
  Problem problem;
  std::vector<int> row_of(pool, -1);
  std::vector<int> plant(pool, 0);
  std::vector<std::vector<int>> columns;
  std::vector<bool> random_syn(pool);
  for (int d = 0; d < pool; ++d) random_syn[d] = (rng() % 100) < static_cast<uint64_t>(density);

  for (int a = 0; a < attempts && static_cast<int>(problem.fills.size()) < kKMax; ++a) {
    int count = std::min(pool, wide && rng() % 4 ? 3 : 1 + static_cast<int>(rng() % 3));
    std::vector<int> dets;
    while (static_cast<int>(dets.size()) < count) {
      int d = static_cast<int>(rng() % pool);
      if (std::find(dets.begin(), dets.end(), d) == dets.end()) dets.push_back(d);
    }
    std::sort(dets.begin(), dets.end());
    int fresh = 0;
    for (int d : dets) fresh += (row_of[d] < 0);
    if (problem.rows_used + fresh > kRMax) continue;
    columns.push_back(dets);
    if (planted && rng() % 4 == 0)
      for (int d : dets) plant[d] ^= 1;
    Fill fill{};
    for (int e = 0; e < count; ++e) {
      int d = dets[e];
      fill.valid[e] = true;
      if (row_of[d] < 0) {
        row_of[d] = problem.rows_used++;
        fill.is_new[e] = true;
      }
      fill.rows[e] = row_of[d];
    }
    problem.fills.push_back(fill);
  }

  // Syndrome bits are known only after every plant, so they are filled in last
  for (Fill& fill : problem.fills) {
    for (int e = 0; e < 3; ++e) {
      if (!fill.valid[e] || !fill.is_new[e]) continue;
      int d = static_cast<int>(std::find(row_of.begin(), row_of.end(), fill.rows[e]) - row_of.begin());
      fill.syn[e] = planted ? plant[d] : random_syn[d];
    }
  }
  return problem;
}

// ============================================================================
// Reference elimination
// ============================================================================
// Written from the specification text: for each candidate column in
// ascending order, the lowest row that is not yet a pivot and has a one in
// that column becomes its pivot and is XORed, syndrome included, into every
// other row with a one there.
struct Expected {
  bool consistent = true;
  std::vector<int> solution;  // candidate numbers by pivot row
  std::vector<int> pivot_of_row;
};

Expected eliminate(const Problem& problem) {
  int rows = problem.rows_used;
  int cols = static_cast<int>(problem.fills.size());
  std::vector<std::vector<uint8_t>> a(rows, std::vector<uint8_t>(cols + 1, 0));
  for (int k = 0; k < cols; ++k) {
    const Fill& fill = problem.fills[k];
    for (int e = 0; e < 3; ++e) {
      if (!fill.valid[e]) continue;
      a[fill.rows[e]][k] = 1;
      if (fill.is_new[e]) a[fill.rows[e]][cols] = fill.syn[e];
    }
  }
  std::vector<int> pivot(rows, -1);
  for (int k = 0; k < cols; ++k) {
    int p = -1;
    for (int r = 0; r < rows; ++r) {
      if (pivot[r] < 0 && a[r][k]) {
        p = r;
        break;
      }
    }
    if (p < 0) continue;
    pivot[p] = k;
    for (int r = 0; r < rows; ++r) {
      if (r != p && a[r][k])
        for (int c = 0; c <= cols; ++c) a[r][c] ^= a[p][c];
    }
  }
  Expected expected;
  expected.pivot_of_row = pivot;
  for (int r = 0; r < rows; ++r) {
    if (pivot[r] < 0 && a[r][cols]) expected.consistent = false;
    if (pivot[r] >= 0 && a[r][cols]) expected.solution.push_back(pivot[r]);
  }
  return expected;
}

// The solution, applied to the original columns, must give the syndrome
bool solves(const Problem& problem, const std::vector<int>& solution) {
  std::vector<uint8_t> syndrome(problem.rows_used, 0), parity(problem.rows_used, 0);
  for (const Fill& fill : problem.fills)
    for (int e = 0; e < 3; ++e)
      if (fill.valid[e] && fill.is_new[e]) syndrome[fill.rows[e]] = fill.syn[e];
  for (int k : solution)
    for (int e = 0; e < 3; ++e)
      if (problem.fills[k].valid[e]) parity[problem.fills[k].rows[e]] ^= 1;
  return syndrome == parity;
}

// ============================================================================
// Bench
// ============================================================================
class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vcq_osd_elim(context)) {
    dut_->rst_n = 0;
    idle();
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_n = 1;
    tick();
  }
  ~Bench() { dut_->final(); }

  void idle() {
    dut_->clear = 0;
    dut_->fill_valid = 0;
    dut_->fill_row = 0;
    dut_->fill_row_valid = 0;
    dut_->fill_row_new = 0;
    dut_->fill_row_syn = 0;
    dut_->start = 0;
    dut_->candidates = 0;
    dut_->sol_start = 0;
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    ++cycle_;
  }

  // Returns an error text, empty on a match
  std::string run(const Problem& problem, const Expected& expected, std::mt19937_64& rng) {
    char text[256];
    idle();
    dut_->clear = 1;
    tick();
    idle();
    for (const Fill& fill : problem.fills) {
      int gap = static_cast<int>(rng() % 4) == 0 ? static_cast<int>(rng() % 3) : 0;
      for (int i = 0; i < gap; ++i) tick();
      uint32_t rows = 0, valid = 0, fresh = 0, syn = 0;
      for (int e = 0; e < 3; ++e) {
        rows |= static_cast<uint32_t>(fill.valid[e] ? fill.rows[e] : rng() % kRMax) << (e * kRowBits);
        valid |= fill.valid[e] << e;
        fresh |= (fill.valid[e] ? fill.is_new[e] : rng() & 1) << e;
        syn |= (fill.valid[e] && fill.is_new[e] ? fill.syn[e] : rng() & 1) << e;
      }
      dut_->fill_valid = 1;
      dut_->fill_row = rows;
      dut_->fill_row_valid = valid;
      dut_->fill_row_new = fresh;
      dut_->fill_row_syn = syn;
      tick();
      idle();
    }
    dut_->start = 1;
    dut_->candidates = static_cast<uint32_t>(problem.fills.size());
    tick();
    idle();
    dut_->candidates = static_cast<uint32_t>(problem.fills.size());
    int cycles = 1;
    while (!dut_->done) {
      tick();
      if (++cycles > 4 * kKMax + 64) return "eliminate never finished";
    }
    if (cycles > 2 * kKMax + 8) {
      snprintf(text, sizeof(text), "eliminate took %d cycles, bound %d", cycles, 2 * kKMax + 8);
      return text;
    }
    max_elim_ = std::max(max_elim_, cycles);
    if (static_cast<bool>(dut_->consistent) != expected.consistent) {
      snprintf(text, sizeof(text), "consistent %d, expected %d", dut_->consistent, expected.consistent);
      return text;
    }
    if (!expected.consistent && rng() % 2) return "";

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
      if (++cycles > 4 * kKMax + 64) return "solution stream never finished";
    }
    if (cycles > kKMax + 8) {
      snprintf(text, sizeof(text), "solution took %d cycles, bound %d", cycles, kKMax + 8);
      return text;
    }
    max_sol_ = std::max(max_sol_, cycles);
    tick();
    if (dut_->sol_valid || dut_->sol_done) return "solution stream kept going after sol_done";
    if (got != expected.solution) {
      std::string msg = "solution differs: got";
      for (int k : got) msg += " " + std::to_string(k);
      msg += ", expected";
      for (int k : expected.solution) msg += " " + std::to_string(k);
      return msg;
    }
    if (expected.consistent && !solves(problem, got)) return "solution does not give the syndrome";
    return "";
  }

  int max_elim() const { return max_elim_; }
  int max_sol() const { return max_sol_; }

 private:
  std::unique_ptr<Vcq_osd_elim> dut_;
  uint64_t cycle_ = 0;
  int max_elim_ = 0;
  int max_sol_ = 0;
};

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int windows = 400;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 10);
    if (!strncmp(argv[i], "+windows=", 9)) windows = atoi(argv[i] + 9);
  }
  std::mt19937_64 rng(seed);
  Bench bench(context.get());

  int failures = 0, consistent = 0, full_k = 0, full_r = 0, empty = 0;
  for (int w = 0; w < windows; ++w) {
    // Pool sizes from far below R_MAX (dependent columns) to far above it
    // (row limit), and attempts up to twice K_MAX as in the examined limit.
    int shape = w % 6;
    int pool = shape == 0 ? 1 + static_cast<int>(rng() % 8)
               : shape == 1 ? kRMax / 4 + static_cast<int>(rng() % (kRMax / 4))
               : shape == 2 ? kRMax / 2 + static_cast<int>(rng() % kRMax)
                            : kRMax + static_cast<int>(rng() % (2 * kRMax));
    int attempts = w % 17 == 0 ? 0 : 1 + static_cast<int>(rng() % (2 * kKMax));
    // Every sixth window tries far more candidates, mostly of three fresh
    // detectors, so that the rows run up to R_MAX and the array's last rows
    // are used.
    if (shape == 5) {
      pool = 8 * kRMax;
      attempts = 6 * kKMax;
    }
    bool planted = (w % 3) != 0;
    int density = static_cast<int>(rng() % 60);
    Problem problem = make_problem(rng, pool, attempts, planted, density, shape == 5);
    Expected expected = eliminate(problem);
    consistent += expected.consistent;
    full_k += static_cast<int>(problem.fills.size()) == kKMax;
    full_r += problem.rows_used == kRMax;
    empty += problem.fills.empty();
    std::string error = bench.run(problem, expected, rng);
    if (!error.empty()) {
      if (++failures <= 10)
        printf("FAIL window %d (K %zu, rows %d): %s\n", w, problem.fills.size(), problem.rows_used,
               error.c_str());
    }
  }
  printf("elim K_MAX %d R_MAX %d seed %llu: %d windows, %d consistent, %d at K_MAX, %d at R_MAX, %d empty\n",
         kKMax, kRMax, static_cast<unsigned long long>(seed), windows, consistent, full_k, full_r, empty);
  printf("elim cycles: eliminate max %d (bound %d), solution max %d (bound %d)\n", bench.max_elim(),
         2 * kKMax + 8, bench.max_sol(), kKMax + 8);
  if (failures) {
    printf("FAIL: %d of %d windows\n", failures, windows);
    return 1;
  }
  printf("PASS\n");
  return 0;
}

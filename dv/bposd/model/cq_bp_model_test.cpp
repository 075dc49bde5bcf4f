// ============================================================================
// cq_bp_model_test.cpp : self-checks and figures of the BP+OSD model
// ============================================================================
#include <sched.h>

#include <algorithm>
#include <atomic>
#include <chrono>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "cq_bp_model.h"

using namespace cqbp;

namespace {

// ----------------------------------------------------------------------------
// Tally
// ----------------------------------------------------------------------------
int g_passed = 0;
int g_failed = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    ++g_passed;
  } else {
    ++g_failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

int finish() {
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}

std::string fmt(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string fmt(const char* pattern, ...) {
  char buffer[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(buffer, sizeof buffer, pattern, args);
  va_end(args);
  return buffer;
}

std::string name(const Build& b) { return fmt("code%d/%s", b.code, b.check_type ? "x" : "z"); }

using Bits = std::vector<uint8_t>;

const char* g_logicals_path = "rtl/cq_bp_logicals.vh";

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
int threads() {
  if (const char* env = std::getenv("THREADS")) return std::max(1, std::atoi(env));
  cpu_set_t set;
  if (sched_getaffinity(0, sizeof set, &set) == 0) return std::max(1, CPU_COUNT(&set));
  return 1;
}

// Runs body(i) for i in [0, count) over the worker threads
template <typename Body>
void parallel_for(int count, Body body) {
  std::atomic<int> next(0);
  std::vector<std::thread> pool;
  for (int t = 0; t < threads(); ++t)
    pool.emplace_back([&] {
      for (int i = next++; i < count; i = next++) body(i);
    });
  for (auto& th : pool) th.join();
}

// Window syndrome of a correction, from the definitions of section 3
Bits window_syndrome(const Model& model, const Bits& x, int rounds, bool final) {
  const Build& b = model.build();
  int m = b.M(), n = b.N(), vr = b.V();
  Bits s(size_t(rounds) * m, 0);
  for (int u = 0; u < rounds; ++u) {
    for (int q = 0; q < n; ++q)
      if (x[u * vr + q])
        for (int t = 0; t < 3; ++t) s[u * m + model.qubit_check(q, t)] ^= 1;
    for (int c = 0; c < m; ++c) {
      if (!x[u * vr + n + c]) continue;
      s[u * m + c] ^= 1;
      if (u + 1 < rounds) s[(u + 1) * m + c] ^= 1;
      if (final && u == rounds - 1) s[u * m + c] ^= 2;  // marks a variable outside the window
    }
  }
  return s;
}

bool window_satisfied(const Model& model, const WindowResult& w) {
  Bits s = window_syndrome(model, w.correction, w.rounds, w.final);
  for (size_t d = 0; d < s.size(); ++d)
    if (s[d] != w.delta[d]) return false;
  return true;
}

int rank_of(std::vector<Bits> rows) {
  int rank = 0;
  size_t cols = rows.empty() ? 0 : rows[0].size();
  for (size_t c = 0; c < cols && rank < int(rows.size()); ++c) {
    size_t sel = rank;
    while (sel < rows.size() && !rows[sel][c]) ++sel;
    if (sel == rows.size()) continue;
    std::swap(rows[rank], rows[sel]);
    for (size_t r = 0; r < rows.size(); ++r)
      if (int(r) != rank && rows[r][c])
        for (size_t k = 0; k < cols; ++k) rows[r][k] ^= rows[rank][k];
    ++rank;
  }
  return rank;
}

std::vector<Round> zero_rounds(const Build& b, int count, bool tuser = true, bool tlast = true) {
  std::vector<Round> rounds(count);
  for (auto& r : rounds) r.raw.assign(b.M(), 0);
  rounds.back().tuser = tuser;
  rounds.back().tlast = tlast;
  return rounds;
}

// Transcription of the include's wiring functions, used only as a cross-check
int include_edge_qubit(const Build& b, int check, int position) {
  auto mono_x = [](int poly, int term) { return poly == 0 ? (term == 0 ? 3 : 0) : (term == 0 ? 0 : term); };
  auto mono_y = [](int poly, int term) { return poly == 0 ? (term == 0 ? 0 : term) : (term == 0 ? 3 : 0); };
  int block = position / 3;
  int poly = b.check_type == 1 ? block : 1 - block;
  int l = b.l(), md = b.m(), gi, gj;
  if (b.check_type == 1) {
    gi = (check / md + mono_x(poly, position % 3)) % l;
    gj = (check % md + mono_y(poly, position % 3)) % md;
  } else {
    gi = (check / md - mono_x(poly, position % 3) + l) % l;
    gj = (check % md - mono_y(poly, position % 3) + md) % md;
  }
  return block * b.M() + gi * md + gj;
}

int include_qubit_check(const Build& b, int qubit, int t) {
  auto mono_x = [](int poly, int term) { return poly == 0 ? (term == 0 ? 3 : 0) : (term == 0 ? 0 : term); };
  auto mono_y = [](int poly, int term) { return poly == 0 ? (term == 0 ? 0 : term) : (term == 0 ? 3 : 0); };
  int block = qubit / b.M();
  int poly = b.check_type == 1 ? block : 1 - block;
  int l = b.l(), md = b.m(), gi, gj;
  int local = qubit % b.M();
  if (b.check_type == 1) {
    gi = (local / md - mono_x(poly, t) + l) % l;
    gj = (local % md - mono_y(poly, t) + md) % md;
  } else {
    gi = (local / md + mono_x(poly, t)) % l;
    gj = (local % md + mono_y(poly, t)) % md;
  }
  return gi * md + gj;
}

std::vector<Build> all_builds() {
  std::vector<Build> out;
  for (int code = 0; code < 2; ++code)
    for (int type = 0; type < 2; ++type) out.push_back(default_build(code, type));
  return out;
}

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
void test_sizes() {
  Build b0 = default_build(0, 0), b1 = default_build(1, 0);
  check(b0.M() == 72 && b0.N() == 144 && b0.V() == 216 && b0.F() == 5, "code0 sizes");
  check(b1.M() == 36 && b1.N() == 72 && b1.V() == 108 && b1.F() == 3, "code1 sizes");
  check(b0.fixed_cycles() == 715 && b0.I_MAX() == 34, fmt("code0 fixed %d, I_MAX %d", b0.fixed_cycles(), b0.I_MAX()));
  check(b1.fixed_cycles() == 381 && b1.I_MAX() == 63, fmt("code1 fixed %d, I_MAX %d", b1.fixed_cycles(), b1.I_MAX()));
}

// ----------------------------------------------------------------------------
// Wiring
// ----------------------------------------------------------------------------
void test_wiring(const Build& b) {
  Model model(b);
  int m = b.M(), n = b.N();
  std::string tag = name(b);

  Bits hz_rows;
  auto hx = check_matrix(b, 1), hz = check_matrix(b, 0);
  bool orthogonal = true;
  for (int i = 0; i < m; ++i)
    for (int j = 0; j < m; ++j) {
      int dot = 0;
      for (int q = 0; q < n; ++q) dot ^= hx[i][q] & hz[j][q];
      orthogonal &= dot == 0;
    }
  check(orthogonal, tag + " H_X H_Z^T = 0");

  bool weights = true;
  for (auto* h : {&hx, &hz}) {
    for (int c = 0; c < m; ++c) weights &= std::count((*h)[c].begin(), (*h)[c].end(), 1) == 6;
    for (int q = 0; q < n; ++q) {
      int w = 0;
      for (int c = 0; c < m; ++c) w += (*h)[c][q];
      weights &= w == 3;
    }
  }
  check(weights, tag + " row weight 6, column weight 3");

  bool inverse = true, include = true;
  for (int q = 0; q < n; ++q)
    for (int t = 0; t < 3; ++t) {
      int c = model.qubit_check(q, t);
      inverse &= c >= 0 && model.edge_qubit(c, model.qubit_edge(q, t)) == q;
      include &= c == include_qubit_check(b, q, t);
    }
  for (int c = 0; c < m; ++c)
    for (int e = 0; e < 6; ++e) include &= model.edge_qubit(c, e) == include_edge_qubit(b, c, e);
  check(inverse, tag + " qubit_check inverts edge_qubit");
  check(include, tag + " wiring equals the include's functions");

  // rank, so k = N - 2 rank = 12
  int rank = rank_of(hx);
  check(rank_of(hz) == rank && n - 2 * rank == 12, fmt("%s ranks %d %d", tag.c_str(), rank, rank_of(hz)));
}

// ----------------------------------------------------------------------------
// Logical operators
// ----------------------------------------------------------------------------
void test_logicals(const Build& b) {
  Model model(b);
  std::string tag = name(b);
  const auto& rows = model.logicals();
  check(rows.size() == 12, tag + " 12 logicals");

  auto other = check_matrix(b, 1 - b.check_type), own = check_matrix(b, b.check_type);
  bool kernel = true;
  for (const auto& l : rows)
    for (const auto& h : other) {
      int dot = 0;
      for (int q = 0; q < b.N(); ++q) dot ^= l[q] & h[q];
      kernel &= dot == 0;
    }
  check(kernel, tag + " logicals in the kernel of the other type");

  std::vector<Bits> stacked = own;
  stacked.insert(stacked.end(), rows.begin(), rows.end());
  check(rank_of(stacked) == rank_of(own) + 12, tag + " logicals independent modulo the row space");

  // pairing with the other type's logicals
  Build dual = b;
  dual.check_type = 1 - b.check_type;
  auto duals = compute_logicals(dual);
  std::vector<Bits> pairing(12, Bits(12, 0));
  for (int i = 0; i < 12 && i < int(rows.size()); ++i)
    for (int j = 0; j < 12 && j < int(duals.size()); ++j)
      for (int q = 0; q < b.N(); ++q) pairing[i][j] ^= rows[i][q] & duals[j][q];
  check(rank_of(pairing) == 12, tag + " pairing with the other type's logicals has rank 12");

  std::vector<Bits> table;
  std::vector<char> error;
  bool read = read_logicals_vh(g_logicals_path, b.code, b.check_type, table, &error);
  check(read, tag + " read " + g_logicals_path + (read ? "" : std::string(": ") + error.data()));
  if (read) check(table == rows, tag + " logical table equals the generated include");
}

// ----------------------------------------------------------------------------
// BP arithmetic
// ----------------------------------------------------------------------------
void test_bp_numbers(const Build& b) {
  Model model(b);
  std::string tag = name(b);
  int n = b.N(), vr = b.V();

  // no defects: every message is S(18) = 13 at scale 2
  Bits delta(size_t(b.W) * b.M(), 0);
  BpResult r = model.run_bp(delta, b.W, false, Settings());
  bool values = r.converged && r.iterations == 1;
  for (int u = 0; u < b.W; ++u) {
    for (int q = 0; q < n; ++q) values &= r.posteriors[u * vr + q] == 18 + 3 * 13;
    for (int c = 0; c < b.M(); ++c)
      values &= r.posteriors[u * vr + n + c] == (u + 1 < b.W ? 18 + 2 * 13 : 18 + 13);
  }
  check(values, tag + " zero syndrome posteriors 57, 44 and 31 after one iteration");

  // final window: m(R-1) is outside, its posterior and decision are zero
  BpResult f = model.run_bp(delta, 4, true, Settings());
  bool outside = true;
  for (int c = 0; c < b.M(); ++c) outside &= f.posteriors[3 * vr + n + c] == 0;
  for (int v = 4 * vr; v < b.W * vr; ++v) outside &= f.posteriors[v] == 0 && f.decisions[v] == 0;
  check(outside && f.converged, tag + " final window variables outside are zero");

  // scale 0 and LLR 40: messages clamp at 31
  Settings s;
  s.scale = 0;
  s.llr_data = 40;
  s.llr_meas = 5;
  BpResult g = model.run_bp(delta, b.W, false, s);
  bool clamp = g.converged;
  for (int u = 0; u < b.W; ++u) {
    for (int q = 0; q < n; ++q) clamp &= g.posteriors[u * vr + q] == 40 + 3 * 5;
    // round 0 has no position 6, so its position 7 takes min2 = 31 of the absent edge
    int expect = u == 0 ? 5 + 31 + 5 : (u + 1 < b.W ? 5 + 5 + 5 : 5 + 5);
    for (int c = 0; c < b.M(); ++c) clamp &= g.posteriors[u * vr + n + c] == expect;
  }
  check(clamp, tag + " clamped data messages, absent position 6 in round 0");

  // one data error in round 1 is found by BP
  int q0 = 5;
  Bits d2(size_t(b.W) * b.M(), 0);
  for (int t = 0; t < 3; ++t) d2[b.M() + model.qubit_check(q0, t)] = 1;
  BpResult e = model.run_bp(d2, b.W, false, Settings());
  int set = std::count(e.decisions.begin(), e.decisions.end(), 1);
  check(e.converged && set == 1 && e.decisions[vr + q0], fmt("%s single data error, %d iterations", tag.c_str(), e.iterations));
}

// ----------------------------------------------------------------------------
// Window formation
// ----------------------------------------------------------------------------
void test_windows(const Build& b) {
  Model model(b);
  std::string tag = name(b);
  bool all = true;
  for (int count = 1; count <= 3 * b.W; ++count) {
    auto windows = model.decode_experiment(zero_rounds(b, count));
    int t_final = count - 1;
    int finals = 0;
    std::vector<int> committed(count, 0);
    bool ok = !windows.empty();
    for (size_t k = 0; k < windows.size(); ++k) {
      const auto& w = windows[k];
      ok &= w.window == int(k) && w.first_round == int(k) * b.C && w.segment() == int(k % 32);
      bool should_final = w.first_round + b.W - 1 >= t_final;
      ok &= w.final == should_final;
      ok &= w.rounds == (w.final ? t_final - w.first_round + 1 : b.W);
      ok &= w.final == (k + 1 == windows.size());
      finals += w.final;
      int span = w.final ? w.rounds : b.C;
      for (int u = 0; u < span; ++u) ++committed[w.first_round + u];
      ok &= int(w.beats.size()) == b.F() + 1;
      ok &= ((w.status() >> ST_LAST) & 1) == unsigned(w.final);
      ok &= ((w.status() >> ST_VALID) & 1) && w.converged && w.iterations == 1;
    }
    ok &= finals == 1;
    for (int t = 0; t < count; ++t) ok &= committed[t] == 1;
    if (!ok) std::printf("  %s windows wrong for %d rounds\n", tag.c_str(), count);
    all &= ok;
  }
  check(all, tag + " lengths 1 to 3W: one final window, every round committed once");

  // open stream: only complete windows, none final
  auto open = model.decode_experiment(zero_rounds(b, 2 * b.W + 1, false, false));
  bool ok = open.size() == size_t((2 * b.W + 1 - b.W) / b.C + 1);
  for (const auto& w : open) ok &= !w.final && w.rounds == b.W && w.first_round + b.W <= 2 * b.W + 1;
  check(ok, fmt("%s open stream gives %zu complete windows", tag.c_str(), open.size()));

  // back-to-back experiments restart the window count and the detectors
  auto stream = zero_rounds(b, b.W + 1);
  auto second = zero_rounds(b, 2);
  stream.insert(stream.end(), second.begin(), second.end());
  auto two = model.decode_experiment(stream);
  ok = two.size() == 3 && two[2].experiment == 1 && two[2].window == 0 && two[2].final && two[2].sequence == 2;
  check(ok, tag + " second experiment starts at window 0");

  // segment index modulo 32
  int count = 34 * b.C + b.W;
  auto longer = model.decode_experiment(zero_rounds(b, count));
  ok = longer.size() > 33;
  for (const auto& w : longer) ok &= (w.status() >> ST_SEGMENT_LO) == unsigned(w.window % 32);
  check(ok, fmt("%s segment field modulo 32 over %zu windows", tag.c_str(), longer.size()));

  // protocol reason on the closing beat with one flag
  for (int flag = 0; flag < 2; ++flag) {
    auto rounds = zero_rounds(b, b.W + 2, flag == 0, flag == 1);
    auto ws = model.decode_experiment(rounds);
    bool good = ws.size() == 2 && ws[0].reasons == 0 && ws[1].reasons == REASON_PROTOCOL;
    good &= ((ws[1].status() >> ST_VALID) & 1) == 0 && ((ws[1].status() >> ST_REASON_LO) & 31) == REASON_PROTOCOL;
    good &= ((ws[1].status() >> ST_LAST) & 1) == 1;
    check(good, fmt("%s protocol reason with only %s set", tag.c_str(), flag == 0 ? "tuser" : "tlast"));
  }
}

// ----------------------------------------------------------------------------
// Random experiments
// ----------------------------------------------------------------------------
struct Tally {
  int experiments = 0, windows = 0, osd = 0, invalid = 0, unsatisfied = 0, syndrome = 0, carry = 0;
  int beats = 0, frames = 0;
};

void run_random(const Model& model, const Settings& s, int count, int rounds, double p, uint64_t seed, Tally& t) {
  const Build& b = model.build();
  for (int e = 0; e < count; ++e) {
    Experiment x = make_experiment(b, rounds, p, p, seed + e);
    auto ws = model.decode_experiment(x.rounds, s);
    ++t.experiments;
    bool valid = true;
    Bits previous(b.M(), 0);
    for (const auto& w : ws) {
      ++t.windows;
      t.osd += w.osd_ran;
      valid &= w.valid();
      if ((w.converged || w.consistent) && !window_satisfied(model, w)) ++t.unsatisfied;
      if (w.osd_ran && w.consistent && w.reasons) ++t.unsatisfied;
      if (!w.valid() && (std::count(w.frame.begin(), w.frame.end(), 1) || w.flips)) ++t.frames;

      // carry into round 0
      Bits det0(b.M());
      int r0 = w.first_round;
      for (int c = 0; c < b.M(); ++c)
        det0[c] = x.rounds[r0].raw[c] ^ (r0 > 0 ? x.rounds[r0 - 1].raw[c] : 0) ^ previous[c];
      if (!std::equal(det0.begin(), det0.end(), w.delta.begin())) ++t.carry;
      previous = w.carry;

      // beats carry the frame and fields
      auto expect = model.beats(w.frame, Model::status_word(w.flips, w.final, w.converged, w.osd_ran, w.reasons,
                                                           w.iterations, w.window));
      bool tail_zero = (expect[b.F() - 1] >> (b.N() % 32 ? b.N() % 32 : 32)) == 0 || b.N() % 32 == 0;
      if (expect != w.beats || !tail_zero || w.flips != model.logical_flips(w.frame)) ++t.beats;
    }
    t.invalid += !valid;
    if (valid) {
      Bits total = total_frame(b, ws);
      Bits syn = x.final_syndrome_after(total);
      if (std::count(syn.begin(), syn.end(), 1)) ++t.syndrome;
    }
  }
}

void test_random(const Build& b) {
  Model model(b);
  std::string tag = name(b);

  struct Case {
    const char* label;
    Settings s;
    double p;
    int count, rounds;
  };
  Settings normal, forced, off, forced_off;
  forced.limit = 1;
  off.osd = false;
  forced_off.limit = 1;
  forced_off.osd = false;
  Case cases[] = {
      {"default", normal, 0.02, 12, 3 * b.W + 1},
      {"limit 1", forced, 0.01, 12, 2 * b.W + 3},
      {"OSD off", off, 0.02, 12, 2 * b.W},
      {"limit 1, OSD off", forced_off, 0.01, 6, b.W + 2},
  };
  for (const auto& c : cases) {
    Tally t;
    run_random(model, c.s, c.count, c.rounds, c.p, 1000 + b.code * 100 + b.check_type * 10, t);
    std::string label = tag + " " + c.label;
    check(t.unsatisfied == 0, fmt("%s: %d converged or consistent windows miss a detector", label.c_str(), t.unsatisfied));
    check(t.syndrome == 0, fmt("%s: %d valid experiments leave a final syndrome", label.c_str(), t.syndrome));
    check(t.carry == 0, fmt("%s: %d windows with a wrong carry", label.c_str(), t.carry));
    check(t.beats == 0 && t.frames == 0, fmt("%s: %d beat and %d invalid-frame mismatches", label.c_str(), t.beats, t.frames));
    if (c.s.limit == 1 && c.s.osd) check(t.osd > 0, fmt("%s: OSD ran in %d of %d windows", label.c_str(), t.osd, t.windows));
    std::printf("  %s: %d experiments, %d windows, %d ran OSD, %d experiments invalid\n", label.c_str(),
                t.experiments, t.windows, t.osd, t.invalid);
  }

  // OSD off: an unconverged window is invalid with the unconverged reason
  {
    Settings s = off;
    s.limit = 1;
    bool good = true;
    int seen = 0;
    for (int e = 0; e < 6; ++e) {
      Experiment x = make_experiment(b, b.W + 3, 0.02, 0.02, 77 + e);
      for (const auto& w : model.decode_experiment(x.rounds, s)) {
        if (w.converged) continue;
        ++seen;
        good &= !w.osd_ran && w.reasons == REASON_UNCONVERGED && w.iterations == 1;
        good &= std::count(w.frame.begin(), w.frame.end(), 1) == 0 && w.flips == 0;
        Bits carry(b.M(), 0);
        if (!w.final)
          for (int c = 0; c < b.M(); ++c) carry[c] = w.correction[(b.C - 1) * b.V() + b.N() + c];
        good &= w.carry == carry;
      }
    }
    check(good && seen > 0, fmt("%s OSD off: %d unconverged windows report the unconverged reason", tag.c_str(), seen));
  }

  // single errors decode to the error itself
  {
    bool good = true;
    Rng rng(5 + b.code);
    for (int trial = 0; trial < 20; ++trial) {
      int rounds = 1 + rng.below(2 * b.W);
      std::vector<Bits> data(rounds, Bits(b.N(), 0)), meas(rounds, Bits(b.M(), 0));
      if (trial % 2 == 0 || rounds == 1) data[rng.below(rounds)][rng.below(b.N())] = 1;
      else meas[rng.below(rounds - 1)][rng.below(b.M())] = 1;
      Experiment x = make_experiment_from_errors(b, data, meas);
      auto ws = model.decode_experiment(x.rounds);
      bool valid = true;
      for (const auto& w : ws) valid &= w.valid();
      Bits total = total_frame(b, ws);
      good &= valid && total == x.data_error_total && x.logical_flips_after(total) == 0;
      ReferenceResult ref = model.decode_reference(x.rounds);
      good &= ref.frame == x.data_error_total;
    }
    check(good, tag + " single errors corrected exactly, zero logical parity");
  }

  // the reference decoder leaves no final syndrome
  {
    int bad = 0, osd = 0;
    for (int e = 0; e < 4; ++e) {
      Experiment x = make_experiment(b, 2 * b.W, 0.02, 0.02, 300 + e);
      ReferenceResult ref = model.decode_reference(x.rounds);
      osd += ref.osd_ran;
      Bits syn = x.final_syndrome_after(ref.frame);
      bad += std::count(syn.begin(), syn.end(), 1) != 0 || (ref.osd_ran && !ref.consistent);
    }
    check(bad == 0, fmt("%s reference decoder: %d experiments leave a final syndrome (%d ran OSD)", tag.c_str(), bad, osd));
  }
}

// ----------------------------------------------------------------------------
// OSD limits on constructed windows
// ----------------------------------------------------------------------------
void test_osd_limits(const Build& b) {
  Model model(b);
  std::string tag = name(b);
  int m = b.M(), vr = b.V(), w = b.W;

  // Disjoint data variables in the last rounds exhaust R_MAX, then every
  // variable of round 0 needs a new row and is skipped up to E_MAX.
  {
    std::vector<int8_t> post(size_t(w) * vr, 127);
    std::vector<uint8_t> used(size_t(w) * m, 0);
    int rows = 0, taken = 0;
    auto take = [&](int v, const std::vector<int>& dets) {
      for (int d : dets)
        if (used[d]) return;
      if (rows + int(dets.size()) > b.R_MAX) return;
      for (int d : dets) used[d] = 1;
      post[v] = -127;
      rows += int(dets.size());
      ++taken;
    };
    take((w - 1) * vr + b.N(), model.variable_detectors((w - 1) * vr + b.N(), w, false));
    for (int u = w - 1; u >= 1; --u)
      for (int q = 0; q < b.N(); ++q) take(u * vr + q, model.variable_detectors(u * vr + q, w, false));
    for (int u = w - 1; u >= 1; --u)
      for (int c = 0; c < m; ++c) take(u * vr + b.N() + c, model.variable_detectors(u * vr + b.N() + c, w, false));
    Bits delta(size_t(w) * m, 0);
    delta[0] = 1;
    OsdResult o = model.run_osd(post, delta, w, false);
    bool good = o.stop == STOP_E && o.examined == b.E_MAX && o.candidates == taken && o.candidates < b.K_MAX;
    good &= o.rows == rows && o.rows == b.R_MAX && o.uncovered && o.reason == REASON_ROW_LIMIT && !o.consistent;
    check(good, fmt("%s rows exhausted by %d candidates (%d rows): stop %d, examined %d, reason %u", tag.c_str(),
                    o.candidates, o.rows, o.stop, o.examined, o.reason));
  }

  // K_MAX candidates from round 1 leave a round-0 defect uncovered
  {
    std::vector<int8_t> post(size_t(w) * vr, 127);
    for (int q = 0; q < b.N(); ++q) post[vr + q] = -100;
    Bits delta(size_t(w) * m, 0);
    delta[3] = 1;
    OsdResult o = model.run_osd(post, delta, w, false);
    bool good = o.stop == STOP_K && o.candidates == b.K_MAX && o.examined == b.K_MAX && o.uncovered;
    good &= o.reason == REASON_K_LIMIT && o.candidate_vars.front() == vr && o.candidate_vars.back() == vr + b.K_MAX - 1;
    check(good, fmt("%s K limit: stop %d, candidates %d, reason %u", tag.c_str(), o.stop, o.candidates, o.reason));
  }

  // every variable examined without reaching a limit, defect covered: consistent
  {
    Build small = b;
    small.W = 2;
    small.C = 1;
    small.K_MAX = 2 * b.K_MAX;
    small.E_MAX = 2 * small.K_MAX;
    Model tiny(small);
    Bits delta(size_t(2) * m, 0);
    for (int t = 0; t < 3; ++t) delta[tiny.qubit_check(7, t)] ^= 1;
    std::vector<int8_t> post(size_t(2) * vr, 10);
    post[7] = 0;
    OsdResult o = tiny.run_osd(post, delta, 1, true);
    bool good = o.stop == STOP_EXHAUSTED && o.examined == b.N() && o.consistent && !o.uncovered && o.reason == 0;
    good &= o.candidate_vars.front() == 7 && o.solution_columns == std::vector<int>{0} && o.solution[7] == 1;
    check(good, fmt("%s exhausted scan of a one-round final window, stop %d, examined %d", tag.c_str(), o.stop,
                    o.examined));
  }

  // a single candidate that cannot explain the defect is inconsistent
  {
    Build one = b;
    one.K_MAX = 1;
    one.E_MAX = 2;
    Model tiny(one);
    Bits delta(size_t(w) * m, 0);
    delta[tiny.qubit_check(9, 0)] = 1;
    std::vector<int8_t> post(size_t(w) * vr, 50);
    post[9] = -3;
    OsdResult o = tiny.run_osd(post, delta, w, false);
    bool good = o.stop == STOP_K && o.candidates == 1 && o.rows == 3 && !o.uncovered && !o.consistent;
    good &= o.reason == REASON_INCONSISTENT && o.pivot_row.size() == 1 && o.pivot_row[0] == 0;
    check(good, fmt("%s inconsistent single candidate, rows %d, reason %u", tag.c_str(), o.rows, o.reason));
  }

  // bins order ties by variable, and the non-window measurement is never examined
  {
    std::vector<int8_t> post(size_t(w) * vr, 0);
    Bits delta(size_t(w) * m, 0);
    OsdResult o = model.run_osd(post, delta, 2, true);
    bool good = o.examined == std::min(b.E_MAX, 2 * vr - m) || o.candidates == b.K_MAX;
    for (size_t k = 1; k < o.candidate_vars.size(); ++k) good &= o.candidate_vars[k] > o.candidate_vars[k - 1];
    for (int v : o.candidate_vars) good &= model.in_window(v, 2, true);
    check(good && o.consistent, tag + " equal bins taken in variable order");
  }
}

// ----------------------------------------------------------------------------
// Accuracy against the whole-experiment reference
// ----------------------------------------------------------------------------
struct Outcome {
  bool windowed_fail = false, reference_fail = false;
};

Outcome decode_one(const Model& model, int rounds, double p, uint64_t seed) {
  const Build& b = model.build();
  Experiment x = make_experiment(b, rounds, p, p, seed);
  Outcome out;
  auto ws = model.decode_experiment(x.rounds);
  bool valid = true;
  for (const auto& w : ws) valid &= w.valid();
  Bits total = total_frame(b, ws);
  Bits residual(b.N());
  for (int q = 0; q < b.N(); ++q) residual[q] = total[q] ^ x.data_error_total[q];
  out.windowed_fail = !valid || model.logical_flips(residual) != 0;

  ReferenceResult ref = model.decode_reference(x.rounds);
  for (int q = 0; q < b.N(); ++q) residual[q] = ref.frame[q] ^ x.data_error_total[q];
  Bits syn = model.syndrome(residual);
  out.reference_fail = (ref.osd_ran && !ref.consistent) || std::count(syn.begin(), syn.end(), 1) ||
                       model.logical_flips(residual) != 0;
  return out;
}

int run_accuracy(int argc, char** argv) {
  // arguments: code [max_experiments] [max_seconds], both check types
  int code = argc > 2 ? std::atoi(argv[2]) : 0;
  long cap = argc > 3 ? std::atol(argv[3]) : 2000000;
  double seconds = argc > 4 ? std::atof(argv[4]) : 3600;
  const int rounds = 36, need = 100, chunk = 240;
  const double p = 0.01, target = 1.25;
  for (int type = 0; type < 2; ++type) {
    Build b = default_build(code, type);
    Model model(b);
    auto begin = std::chrono::steady_clock::now();
    uint64_t base = 0x5eed0000ull + uint64_t(code) * 0x1000000ull + uint64_t(type) * 0x100000000ull;

    long done = 0, windowed = 0, reference = 0;
    double elapsed = 0;
    while (reference < need && done < cap && elapsed < seconds) {
      std::vector<Outcome> out(chunk);
      parallel_for(chunk, [&](int i) { out[i] = decode_one(model, rounds, p, base + uint64_t(done + i)); });
      for (const auto& o : out) {
        windowed += o.windowed_fail;
        reference += o.reference_fail;
      }
      done += chunk;
      elapsed = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
      if (done % (chunk * 20) == 0)
        std::printf("  progress %s: %ld experiments, windowed %ld, reference %ld failures, %.0f s\n",
                    name(b).c_str(), done, windowed, reference, elapsed);
      std::fflush(stdout);
    }
    double rw = double(windowed) / double(done), rr = double(reference) / double(done);
    double ratio = reference ? double(windowed) / double(reference) : 0;
    std::printf("  %s p = q = %.3f, %d rounds: %ld experiments, windowed %ld (%.3e), reference %ld (%.3e), "
                "ratio %.3f, %.0f s\n",
                name(b).c_str(), p, rounds, done, windowed, rw, reference, rr, ratio, elapsed);
    check(reference >= need, fmt("%s reference failures %ld of the %d needed", name(b).c_str(), reference, need));
    check(reference > 0 && ratio <= target,
          fmt("%s windowed/reference ratio %.3f against %.2f", name(b).c_str(), ratio, target));
  }
  return finish();
}

// ----------------------------------------------------------------------------
// OSD limit rate
// ----------------------------------------------------------------------------
int run_osd_rate(int argc, char** argv) {
  int windows_needed = argc > 2 ? std::atoi(argv[2]) : 3000;
  const int rounds = 36;
  const double p = 0.01, target = 1e-3;
  for (int type = 0; type < 2; ++type) {
    Build b = default_build(0, type);
    Model model(b);
    struct Count {
      long windows = 0, osd = 0, converged = 0, k_limit = 0, row_limit = 0, inconsistent = 0, unconverged = 0;
    };
    const int chunk = 120;
    Count total;
    long experiments = 0;
    while (total.windows < windows_needed) {
      std::vector<Count> counts(chunk);
      parallel_for(chunk, [&](int i) {
        Experiment x = make_experiment(b, rounds, p, p, 0xabc000ull + uint64_t(type) * 0x10000000ull + uint64_t(experiments + i));
        for (const auto& w : model.decode_experiment(x.rounds)) {
          Count& c = counts[i];
          ++c.windows;
          c.osd += w.osd_ran;
          c.converged += w.converged;
          c.k_limit += (w.reasons & REASON_K_LIMIT) != 0;
          c.row_limit += (w.reasons & REASON_ROW_LIMIT) != 0;
          c.inconsistent += (w.reasons & REASON_INCONSISTENT) != 0;
          c.unconverged += (w.reasons & REASON_UNCONVERGED) != 0;
        }
      });
      for (const auto& c : counts) {
        total.windows += c.windows;
        total.osd += c.osd;
        total.converged += c.converged;
        total.k_limit += c.k_limit;
        total.row_limit += c.row_limit;
        total.inconsistent += c.inconsistent;
        total.unconverged += c.unconverged;
      }
      experiments += chunk;
    }
    double rate = double(total.k_limit + total.row_limit) / double(total.windows);
    std::printf("  %s p = q = %.3f: %ld experiments, %ld windows, %ld converged, %ld ran OSD, invalid by K limit %ld, "
                "row limit %ld, inconsistent %ld, unconverged %ld; limit rate %.2e\n",
                name(b).c_str(), p, experiments, total.windows, total.converged, total.osd, total.k_limit,
                total.row_limit, total.inconsistent, total.unconverged, rate);
    check(rate <= target, fmt("%s windows invalid by a limit %.2e against %.0e", name(b).c_str(), rate, target));
  }
  return finish();
}

}  // namespace

// ----------------------------------------------------------------------------
// Entry
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  std::string mode = argc > 1 ? argv[1] : "test";
  if (const char* env = std::getenv("CQ_BP_LOGICALS")) g_logicals_path = env;
  if (mode == "accuracy") return run_accuracy(argc, argv);
  if (mode == "osd-limits") return run_osd_rate(argc, argv);
  if (mode != "test") {
    std::printf("unknown mode %s\n", mode.c_str());
    return 2;
  }
  test_sizes();
  for (const Build& b : all_builds()) {
    test_wiring(b);
    test_logicals(b);
    test_bp_numbers(b);
    test_windows(b);
    test_osd_limits(b);
    test_random(b);
  }
  return finish();
}

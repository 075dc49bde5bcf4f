// ============================================================================
// cq_bp_window.cpp : integer min-sum BP and OSD-0 on one window
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <numeric>

#include "cq_bp_model.h"

namespace cqbp {

namespace {

int clamp(int x, int lo, int hi) { return x < lo ? lo : (x > hi ? hi : x); }

}  // namespace

// ----------------------------------------------------------------------------
// Window variables
// ----------------------------------------------------------------------------
bool Model::in_window(int v, int rounds, bool final) const {
  int u = v / build_.V(), j = v % build_.V();
  if (u >= rounds) return false;
  return !(final && u == rounds - 1 && j >= build_.N());
}

int Model::bin(int p) const {
  int b = (p + 64) >> 3;
  return b < 0 ? 0 : (b > 15 ? 15 : b);
}

std::vector<int> Model::variable_detectors(int v, int rounds, bool /*final*/) const {
  int n = build_.N(), m = build_.M(), vr = build_.V();
  int u = v / vr, j = v % vr;
  std::vector<int> dets;
  if (j < n) {
    for (int t = 0; t < 3; ++t) dets.push_back(u * m + qubit_check(j, t));
  } else {
    dets.push_back(u * m + (j - n));
    if (u < rounds - 1) dets.push_back((u + 1) * m + (j - n));
  }
  std::sort(dets.begin(), dets.end());
  return dets;
}

int Model::resolve_limit(int limit) const { return limit <= 0 ? build_.I_MAX() : limit; }

// ----------------------------------------------------------------------------
// Belief propagation
// ----------------------------------------------------------------------------
BpResult Model::run_bp(const std::vector<uint8_t>& delta, int rounds, bool final, const Settings& s) const {
  return bp(delta, rounds, final, s, build_.W);
}

BpResult Model::bp(const std::vector<uint8_t>& delta, int rounds, bool final, const Settings& s,
                   int slots) const {
  const int n = build_.N(), m = build_.M(), vr = build_.V();
  const int dets = rounds * m;
  const int k = 8 - s.scale;
  const int limit = resolve_limit(s.limit);

  // edge positions of every detector
  std::vector<int> var(dets * 8, -1);
  for (int u = 0; u < rounds; ++u)
    for (int c = 0; c < m; ++c) {
      int* p = &var[(u * m + c) * 8];
      for (int e = 0; e < 6; ++e) p[e] = u * vr + edge_qubit(c, e);
      if (u > 0) p[6] = (u - 1) * vr + n + c;
      if (!(final && u == rounds - 1)) p[7] = u * vr + n + c;
    }

  std::vector<int> lambda(slots * vr, 0);
  for (int v = 0; v < rounds * vr; ++v)
    if (in_window(v, rounds, final)) lambda[v] = (v % vr) < n ? s.llr_data : s.llr_meas;

  std::vector<int> post_old(lambda), post(slots * vr, 0);
  std::vector<int> r_old(dets * 8, 0), r_new(dets * 8, 0);
  BpResult out;
  out.decisions.assign(slots * vr, 0);

  for (int it = 1; it <= limit; ++it) {
    // check update
    for (int d = 0; d < dets; ++d) {
      const int* p = &var[d * 8];
      int mag[8], sign[8];
      int parity = delta[d] & 1;
      for (int pos = 0; pos < 8; ++pos) {
        int q = p[pos] < 0 ? 31 : clamp(post_old[p[pos]] - r_old[d * 8 + pos], -31, 31);
        sign[pos] = q < 0;
        mag[pos] = std::abs(q);
        parity ^= sign[pos];
      }
      int idx = 0;
      for (int pos = 1; pos < 8; ++pos)
        if (mag[pos] < mag[idx]) idx = pos;
      int min1 = mag[idx], min2 = 31;
      for (int pos = 0; pos < 8; ++pos)
        if (pos != idx) min2 = std::min(min2, mag[pos]);
      for (int pos = 0; pos < 8; ++pos) {
        int a = (k * (pos == idx ? min2 : min1)) / 8;
        r_new[d * 8 + pos] = (parity ^ sign[pos]) ? -a : a;
      }
    }

    // posteriors
    std::vector<int> sum(lambda);
    for (int d = 0; d < dets; ++d)
      for (int pos = 0; pos < 8; ++pos)
        if (var[d * 8 + pos] >= 0) sum[var[d * 8 + pos]] += r_new[d * 8 + pos];
    for (int v = 0; v < slots * vr; ++v) {
      bool inside = v < rounds * vr && in_window(v, rounds, final);
      post[v] = inside ? clamp(sum[v], -127, 127) : 0;
      out.decisions[v] = inside && post[v] < 0;
    }

    // convergence
    bool ok = true;
    for (int d = 0; d < dets && ok; ++d) {
      int parity = 0;
      for (int pos = 0; pos < 8; ++pos)
        if (var[d * 8 + pos] >= 0) parity ^= out.decisions[var[d * 8 + pos]];
      ok = parity == (delta[d] & 1);
    }
    out.iterations = it;
    if (ok) {
      out.converged = true;
      break;
    }
    post_old.swap(post);
    post = post_old;
    r_old.swap(r_new);
  }

  out.posteriors.assign(slots * vr, 0);
  for (int v = 0; v < slots * vr; ++v) out.posteriors[v] = int8_t(post[v]);
  return out;
}

// ----------------------------------------------------------------------------
// OSD-0 with bins and limits
// ----------------------------------------------------------------------------
OsdResult Model::run_osd(const std::vector<int8_t>& posteriors, const std::vector<uint8_t>& delta, int rounds,
                         bool final) const {
  return osd(posteriors, delta, rounds, final, build_.W, build_.K_MAX, build_.R_MAX, build_.E_MAX);
}

OsdResult Model::osd(const std::vector<int8_t>& posteriors, const std::vector<uint8_t>& delta, int rounds,
                     bool final, int slots, int k_max, int r_max, int e_max) const {
  const int vr = build_.V(), m = build_.M();
  const int dets = rounds * m;
  OsdResult out;
  out.solution.assign(slots * vr, 0);

  // scan order (bin, v)
  std::vector<std::vector<int>> bins(16);
  for (int v = 0; v < rounds * vr; ++v)
    if (in_window(v, rounds, final)) bins[bin(posteriors[v])].push_back(v);

  // candidates and row map
  std::vector<int> row_of(dets, -1);
  std::vector<int> row_det;
  bool stopped = false;
  for (int b = 0; b < 16 && !stopped; ++b)
    for (int v : bins[b]) {
      std::vector<int> dv = variable_detectors(v, rounds, final);
      int fresh = 0;
      for (int d : dv) fresh += row_of[d] < 0;
      ++out.examined;
      if (int(row_det.size()) + fresh <= r_max) {
        for (int d : dv)
          if (row_of[d] < 0) {
            row_of[d] = int(row_det.size());
            row_det.push_back(d);
          }
        out.candidate_vars.push_back(v);
        for (int e = 0; e < 3; ++e) out.candidate_rows.push_back(e < int(dv.size()) ? row_of[dv[e]] : -1);
        ++out.candidates;
      }
      if (out.candidates == k_max || out.examined == e_max) {
        stopped = true;
        break;
      }
    }
  out.rows = int(row_det.size());
  out.stop = out.candidates == k_max ? STOP_K : (out.examined == e_max ? STOP_E : STOP_EXHAUSTED);

  // coverage
  for (int d = 0; d < dets; ++d)
    if ((delta[d] & 1) && row_of[d] < 0) out.uncovered = true;
  if (out.uncovered) {
    out.reason = out.stop == STOP_K ? REASON_K_LIMIT : REASON_ROW_LIMIT;
    return out;
  }

  // array, column k in bit k, syndrome in bit K
  const int cols = out.candidates;
  const int words = (cols + 1 + 63) / 64;
  std::vector<uint64_t> a(size_t(out.rows) * words, 0);
  auto bit = [&](int r, int c) { return (a[size_t(r) * words + c / 64] >> (c % 64)) & 1; };
  auto set = [&](int r, int c) { a[size_t(r) * words + c / 64] |= uint64_t(1) << (c % 64); };
  for (int r = 0; r < out.rows; ++r)
    if (delta[row_det[r]] & 1) set(r, cols);
  for (int c = 0; c < cols; ++c)
    for (int e = 0; e < 3; ++e)
      if (out.candidate_rows[c * 3 + e] >= 0) set(out.candidate_rows[c * 3 + e], c);

  // Gauss-Jordan
  std::vector<uint8_t> is_pivot(out.rows, 0);
  out.pivot_row.assign(cols, -1);
  for (int c = 0; c < cols; ++c) {
    int pr = -1;
    for (int r = 0; r < out.rows && pr < 0; ++r)
      if (!is_pivot[r] && bit(r, c)) pr = r;
    if (pr < 0) continue;
    is_pivot[pr] = 1;
    out.pivot_row[c] = pr;
    for (int r = 0; r < out.rows; ++r)
      if (r != pr && bit(r, c))
        for (int w = 0; w < words; ++w) a[size_t(r) * words + w] ^= a[size_t(pr) * words + w];
  }
  out.consistent = true;
  for (int r = 0; r < out.rows; ++r)
    if (!is_pivot[r] && bit(r, cols)) out.consistent = false;
  if (!out.consistent) {
    out.reason = REASON_INCONSISTENT;
    return out;
  }

  // solution
  for (int c = 0; c < cols; ++c)
    if (out.pivot_row[c] >= 0 && bit(out.pivot_row[c], cols)) {
      out.solution_columns.push_back(c);
      out.solution[out.candidate_vars[c]] = 1;
    }
  return out;
}

}  // namespace cqbp

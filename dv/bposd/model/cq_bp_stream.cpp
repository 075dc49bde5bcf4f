// ============================================================================
// cq_bp_stream.cpp : windows, carry, commit, beats and the reference decoder
// ============================================================================
#include <algorithm>
#include <numeric>

#include "cq_bp_model.h"

namespace cqbp {

// ----------------------------------------------------------------------------
// Beats
// ----------------------------------------------------------------------------
uint32_t Model::status_word(unsigned flips, bool last, bool converged, bool osd_ran, unsigned reasons,
                            int iterations, int segment) {
  uint32_t w = flips & 0xfffu;
  w |= uint32_t(reasons == 0) << ST_VALID;
  w |= uint32_t(last) << ST_LAST;
  w |= uint32_t(converged) << ST_CONVERGED;
  w |= uint32_t(osd_ran) << ST_OSD_RAN;
  w |= uint32_t(reasons & 0x1fu) << ST_REASON_LO;
  w |= uint32_t(iterations & 0x3f) << ST_ITER_LO;
  w |= uint32_t(segment & 0x1f) << ST_SEGMENT_LO;
  return w;
}

std::vector<uint32_t> Model::beats(const std::vector<uint8_t>& frame, uint32_t status) const {
  std::vector<uint32_t> out(build_.F() + 1, 0);
  for (int q = 0; q < build_.N(); ++q)
    if (frame[q] & 1) out[q / 32] |= uint32_t(1) << (q % 32);
  out.back() = status;
  return out;
}

// ----------------------------------------------------------------------------
// Windows of a stream
// ----------------------------------------------------------------------------
std::vector<WindowResult> Model::decode_experiment(const std::vector<Round>& rounds, const Settings& s) const {
  return decode_experiment(rounds, [&](int) { return s; });
}

std::vector<WindowResult> Model::decode_experiment(const std::vector<Round>& rounds,
                                                   const std::function<Settings(int)>& settings) const {
  const int m = build_.M(), n = build_.N(), vr = build_.V();
  const int w = build_.W, cw = build_.C;
  std::vector<WindowResult> out;
  int sequence = 0, experiment = 0;

  size_t first = 0;
  while (first < rounds.size()) {
    // one experiment, closed or open at the end of the stream
    size_t end = first;
    while (end < rounds.size() && !rounds[end].tuser && !rounds[end].tlast) ++end;
    bool closed = end < rounds.size();
    int count = int((closed ? end + 1 : end) - first);
    bool protocol = closed && rounds[end].tuser != rounds[end].tlast;

    std::vector<uint8_t> det(size_t(count) * m, 0);
    for (int t = 0; t < count; ++t)
      for (int c = 0; c < m; ++c) {
        uint8_t prev = t > 0 ? rounds[first + t - 1].raw[c] & 1 : 0;
        det[size_t(t) * m + c] = (rounds[first + t].raw[c] & 1) ^ prev;
      }

    int last = count - 1;  // T when closed
    std::vector<uint8_t> carry(m, 0);
    for (int k = 0;; ++k) {
      int start = k * cw;
      bool final = closed && start + w - 1 >= last;
      if (!final && start + w - 1 >= count) break;
      int r = final ? last - start + 1 : w;

      WindowResult res;
      res.sequence = sequence;
      res.experiment = experiment;
      res.window = k;
      res.first_round = start;
      res.rounds = r;
      res.final = final;
      res.settings = settings(sequence++);
      res.settings.limit = resolve_limit(res.settings.limit);

      res.delta.assign(size_t(w) * m, 0);
      for (int u = 0; u < r; ++u)
        for (int c = 0; c < m; ++c) res.delta[u * m + c] = det[size_t(start + u) * m + c];
      if (k > 0)
        for (int c = 0; c < m; ++c) res.delta[c] ^= carry[c];

      // decode
      BpResult bpr = bp(res.delta, r, final, res.settings, w);
      res.iterations = bpr.iterations;
      res.converged = bpr.converged;
      res.posteriors = bpr.posteriors;
      res.correction = bpr.decisions;
      if (!bpr.converged && res.settings.osd) {
        OsdResult o = run_osd(bpr.posteriors, res.delta, r, final);
        res.osd_ran = true;
        res.candidates = o.candidates;
        res.rows_used = o.rows;
        res.examined = o.examined;
        res.stop_reason = o.stop;
        res.uncovered = o.uncovered;
        res.consistent = o.consistent;
        if (o.consistent) res.correction = o.solution;
        res.reasons |= o.reason;
      } else if (!bpr.converged) {
        res.reasons |= REASON_UNCONVERGED;
      }
      if (final && protocol) res.reasons |= REASON_PROTOCOL;

      // commit
      int committed = final ? r : cw;
      res.frame.assign(n, 0);
      for (int u = 0; u < committed; ++u)
        for (int q = 0; q < n; ++q) res.frame[q] ^= res.correction[u * vr + q];
      res.carry.assign(m, 0);
      if (!final)
        for (int c = 0; c < m; ++c) res.carry[c] = res.correction[(cw - 1) * vr + n + c];
      carry = res.carry;
      if (!res.valid()) std::fill(res.frame.begin(), res.frame.end(), 0);
      res.flips = res.valid() ? logical_flips(res.frame) : 0;
      res.beats = beats(res.frame, status_word(res.flips, final, res.converged, res.osd_ran, res.reasons,
                                               res.iterations, res.segment()));
      out.push_back(res);
      if (final) break;
    }

    first = closed ? end + 1 : end;
    ++experiment;
  }
  return out;
}

std::vector<uint8_t> total_frame(const Build& b, const std::vector<WindowResult>& windows, int experiment) {
  std::vector<uint8_t> total(b.N(), 0);
  for (const auto& w : windows)
    if (w.experiment == experiment)
      for (int q = 0; q < b.N(); ++q) total[q] ^= w.frame[q];
  return total;
}

// ----------------------------------------------------------------------------
// Whole-experiment reference
// ----------------------------------------------------------------------------
ReferenceResult Model::decode_reference(const std::vector<Round>& rounds, const Settings& s) const {
  const int m = build_.M(), n = build_.N(), vr = build_.V();
  const int r = int(rounds.size());
  const int dets = r * m;
  ReferenceResult out;
  out.frame.assign(n, 0);

  std::vector<uint8_t> delta(dets, 0);
  for (int t = 0; t < r; ++t)
    for (int c = 0; c < m; ++c)
      delta[t * m + c] = (rounds[t].raw[c] ^ (t > 0 ? rounds[t - 1].raw[c] : 0)) & 1;

  BpResult bpr = bp(delta, r, true, s, r);
  out.iterations = bpr.iterations;
  out.converged = bpr.converged;
  std::vector<uint8_t> x = bpr.decisions;

  if (!bpr.converged && s.osd) {
    out.osd_ran = true;

    // every window variable in ascending (P, v)
    std::vector<int> order;
    for (int v = 0; v < r * vr; ++v)
      if (in_window(v, r, true)) order.push_back(v);
    std::stable_sort(order.begin(), order.end(),
                     [&](int a, int b) { return bpr.posteriors[a] < bpr.posteriors[b]; });

    // dense rows over columns in scan order, syndrome kept apart
    const int cols = int(order.size());
    const int words = (cols + 63) / 64;
    std::vector<uint64_t> a(size_t(dets) * words, 0);
    std::vector<uint8_t> syn(delta);
    for (int c = 0; c < cols; ++c)
      for (int d : variable_detectors(order[c], r, true)) a[size_t(d) * words + c / 64] ^= uint64_t(1) << (c % 64);

    // Gauss-Jordan in column order. Columns left of c are finished, so only the
    // words from c on are updated.
    std::vector<uint8_t> is_pivot(dets, 0);
    std::vector<int> pivot_row(cols, -1);
    std::vector<int> hits;
    for (int c = 0; c < cols && out.rank < dets; ++c) {
      const int wc = c / 64;
      const uint64_t mask = uint64_t(1) << (c % 64);
      int pr = -1;
      hits.clear();
      for (int row = 0; row < dets; ++row)
        if (a[size_t(row) * words + wc] & mask) {
          hits.push_back(row);
          if (pr < 0 && !is_pivot[row]) pr = row;
        }
      if (pr < 0) continue;
      is_pivot[pr] = 1;
      pivot_row[c] = pr;
      ++out.rank;
      const uint64_t* src = &a[size_t(pr) * words];
      for (int row : hits)
        if (row != pr) {
          uint64_t* dst = &a[size_t(row) * words];
          for (int k = wc; k < words; ++k) dst[k] ^= src[k];
          syn[row] ^= syn[pr];
        }
    }
    out.consistent = true;
    for (int row = 0; row < dets; ++row)
      if (!is_pivot[row] && syn[row]) out.consistent = false;
    if (out.consistent) {
      std::fill(x.begin(), x.end(), 0);
      for (int c = 0; c < cols; ++c)
        if (pivot_row[c] >= 0 && syn[pivot_row[c]]) x[order[c]] = 1;
    }
  }

  for (int u = 0; u < r; ++u)
    for (int q = 0; q < n; ++q) out.frame[q] ^= x[u * vr + q];
  return out;
}

}  // namespace cqbp

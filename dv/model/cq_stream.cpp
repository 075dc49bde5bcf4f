// ============================================================================
// cq_stream.cpp : windowing, stitching and frame output of a stream
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "cq_model.h"

namespace cq {

namespace {

[[noreturn]] void fail(const char* what) {
  std::fprintf(stderr, "cq_model: %s\n", what);
  std::abort();
}

struct Experiment {
  size_t first_beat = 0;
  int rounds = 0;
  bool complete = false;
  bool protocol = false;
};

std::vector<Defect> collect(const std::vector<std::vector<uint8_t>>& det, int first, int count) {
  std::vector<Defect> out;
  for (int r = 0; r < count; ++r)
    for (size_t s = 0; s < det[first + r].size(); ++s)
      if (det[first + r][s]) out.push_back({r, static_cast<int>(s)});
  return out;
}

// Syndrome of one committed edge, toggled into experiment detectors
void toggle_edge(const Geometry& geo, int round, const EdgeRef& e, std::vector<std::vector<uint8_t>>& acc) {
  acc[round][e.stab] ^= 1;
  if (e.dir < 4) {
    int other = geo.nbr(e.stab, e.dir);
    if (other >= 0) acc[round][other] ^= 1;
  } else {
    acc[e.dir == PREV ? round - 1 : round + 1][e.stab] ^= 1;
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// Frame words
// ----------------------------------------------------------------------------
uint32_t SegmentOut::status_word() const {
  uint32_t word = index;
  if (flip) word |= 1u << 16;
  if (reason == 0) word |= 1u << 17;
  if (last) word |= 1u << 18;
  if (is_seam) word |= 1u << 19;
  word |= static_cast<uint32_t>(reason & 0x1f) << 20;
  return word;
}

std::vector<uint32_t> SegmentOut::beats(const Geometry& geo) const {
  std::vector<uint32_t> out(geo.frame_beats + 1, 0);
  for (int q = 0; q < geo.num_qubits; ++q)
    if (q < static_cast<int>(frame.size()) && frame[q]) out[q / 32] |= 1u << (q % 32);
  out[geo.frame_beats] = status_word();
  return out;
}

std::vector<uint8_t> total_correction(const Geometry& geo, const std::vector<SegmentOut>& segments) {
  std::vector<uint8_t> total(geo.num_qubits, 0);
  for (const SegmentOut& seg : segments)
    for (int q = 0; q < geo.num_qubits; ++q) total[q] ^= seg.frame[q];
  return total;
}

// ----------------------------------------------------------------------------
// Stream
// ----------------------------------------------------------------------------
std::vector<SegmentOut> decode_stream(const Geometry& geo, const std::vector<SynBeat>& beats,
                                      const std::vector<std::pair<int, int>>& weights, int max_defects,
                                      std::vector<WindowLog>* log) {
  const int d = geo.d;
  Decoder decoder(geo, max_defects);
  std::vector<SegmentOut> out;

  // Experiments
  std::vector<Experiment> experiments;
  Experiment current;
  for (size_t b = 0; b < beats.size(); ++b) {
    if (current.rounds == 0) current.first_beat = b;
    current.rounds++;
    if (beats[b].tuser || beats[b].tlast) {
      current.complete = true;
      current.protocol = beats[b].tuser != beats[b].tlast;
      experiments.push_back(current);
      current = Experiment();
    }
  }
  if (current.rounds > 0) experiments.push_back(current);

  uint32_t seq = 0;
  for (size_t e = 0; e < experiments.size(); ++e) {
    const Experiment& ex = experiments[e];
    std::pair<int, int> w = e < weights.size() ? weights[e] : std::make_pair(2, 2);
    std::vector<SynBeat> own(beats.begin() + ex.first_beat, beats.begin() + ex.first_beat + ex.rounds);
    std::vector<std::vector<uint8_t>> det = detectors_of(geo, own);
    const int rounds = ex.rounds;
    const int segments = (rounds + d - 1) / d;
    const uint32_t first_seq = seq;

    // Segments held whole, as far as the stream goes
    auto seg_first = [&](int n) { return n * d; };
    auto seg_last = [&](int n) { return std::min(n * d + d - 1, rounds - 1); };
    auto seg_complete = [&](int n) { return n < segments && (ex.complete || seg_last(n) == n * d + d - 1); };
    std::vector<uint8_t> bank(segments, 0);
    for (int n = 0; n < segments; ++n) {
      int count = 0;
      for (int r = seg_first(n); r <= seg_last(n); ++r)
        for (int s = 0; s < geo.num_stabs; ++s) count += det[r][s];
      bank[n] = count > max_defects;
    }

    // A windows
    auto a_ready = [&](int k) {
      if (2 * k >= segments) return false;
      if (ex.complete) return true;
      return seg_complete(2 * k + 1);
    };
    int num_a = 0;
    while (a_ready(num_a)) ++num_a;
    std::vector<WindowResult> a_result(num_a);
    std::vector<WindowLog> logs;
    for (int k = 0; k < num_a; ++k) {
      int low = k > 0 ? 2 * k - 1 : 0;
      int high = std::min(2 * k + 1, segments - 1);
      WindowDesc desc;
      desc.is_b = false;
      int first = seg_first(low);
      int last = seg_last(high);
      desc.rounds = last - first + 1;
      desc.open_below = k > 0;
      desc.open_above = !(ex.complete && last == rounds - 1);
      desc.core_first = seg_first(2 * k) - first;
      desc.core_last = seg_last(2 * k) - first;
      desc.ws = w.first;
      desc.wt = w.second;
      for (int n = low; n <= high; ++n)
        if (bank[n]) desc.reason_in |= R_BANK;
      if (ex.complete && ex.protocol && 2 * k + 2 >= segments) desc.reason_in |= R_PROTOCOL;
      std::vector<Defect> defects = collect(det, first, desc.rounds);
      a_result[k] = decoder.decode_window(desc, defects);
      WindowLog entry{false, k, first_seq, desc, defects, a_result[k]};
      entry.seq = first_seq + 2 * k;
      entry.experiment = static_cast<int>(e);
      entry.first_round = first;
      logs.push_back(entry);
    }

    // B windows
    auto b_ready = [&](int k) {
      if (2 * k + 1 >= segments || k >= num_a) return false;
      if (ex.complete) return true;
      return k + 1 < num_a;
    };
    int num_b = 0;
    while (b_ready(num_b)) ++num_b;
    std::vector<WindowResult> b_result(num_b);
    for (int k = 0; k < num_b; ++k) {
      int n = 2 * k + 1;
      int first = seg_first(n);
      WindowDesc desc;
      desc.is_b = true;
      desc.rounds = seg_last(n) - first + 1;
      desc.core_first = 0;
      desc.core_last = desc.rounds - 1;
      desc.ws = w.first;
      desc.wt = w.second;
      bool has_next = k + 1 < num_a;
      if (a_result[k].reason || (has_next && a_result[k + 1].reason)) desc.reason_in = R_NEIGHBOUR;

      std::vector<std::vector<uint8_t>> seam(det.begin() + first, det.begin() + first + desc.rounds);
      if (!desc.reason_in) {
        for (int s = 0; s < geo.num_stabs; ++s) {
          seam[0][s] ^= a_result[k].art_above[s];
          if (has_next) seam[desc.rounds - 1][s] ^= a_result[k + 1].art_below[s];
        }
      }
      std::vector<Defect> defects = collect(seam, 0, desc.rounds);
      b_result[k] = decoder.decode_window(desc, defects);
      WindowLog entry{true, k, first_seq, desc, defects, b_result[k]};
      entry.seq = first_seq + n;
      entry.experiment = static_cast<int>(e);
      entry.first_round = first;
      logs.push_back(entry);
    }

    // Stitching check
    bool all_valid = ex.complete;
    for (const auto& r : a_result) all_valid = all_valid && r.reason == 0;
    for (const auto& r : b_result) all_valid = all_valid && r.reason == 0;
    if (all_valid) {
      std::vector<std::vector<uint8_t>> acc(rounds, std::vector<uint8_t>(geo.num_stabs, 0));
      for (const WindowLog& entry : logs)
        for (const EdgeRef& edge : entry.result.committed)
          toggle_edge(geo, entry.first_round + edge.round, edge, acc);
      if (acc != det) fail("committed edges of the experiment do not reproduce its detectors");
    }

    // Commit order
    for (int n = 0; n < segments; ++n) {
      bool seam = n % 2 == 1;
      int k = n / 2;
      if (seam ? k >= num_b : k >= num_a) break;
      const WindowResult& r = seam ? b_result[k] : a_result[k];
      SegmentOut seg;
      seg.index = static_cast<uint16_t>(n);
      seg.is_seam = seam;
      seg.last = ex.complete && n == segments - 1;
      seg.frame = r.reason ? std::vector<uint8_t>(geo.num_qubits, 0) : r.frame;
      seg.flip = r.reason ? false : r.flip;
      seg.reason = r.reason;
      seg.seq = first_seq + n;
      seg.experiment = static_cast<int>(e);
      out.push_back(seg);
    }

    if (log) {
      std::stable_sort(logs.begin(), logs.end(), [](const WindowLog& a, const WindowLog& b) { return a.seq < b.seq; });
      log->insert(log->end(), logs.begin(), logs.end());
    }
    seq += segments;
  }
  return out;
}

// ----------------------------------------------------------------------------
// Whole experiment
// ----------------------------------------------------------------------------
WindowResult decode_whole_result(const Geometry& geo, const std::vector<SynBeat>& beats, int ws, int wt,
                                 int max_defects_whole) {
  if (beats.empty()) fail("whole-experiment decoding of an empty experiment");
  std::vector<std::vector<uint8_t>> det = detectors_of(geo, beats);
  WindowDesc desc;
  desc.is_b = true;
  desc.rounds = static_cast<int>(beats.size());
  desc.core_first = 0;
  desc.core_last = desc.rounds - 1;
  desc.ws = ws;
  desc.wt = wt;
  Decoder decoder(geo, max_defects_whole);
  return decoder.decode_window(desc, collect(det, 0, desc.rounds));
}

std::vector<uint8_t> decode_whole(const Geometry& geo, const std::vector<SynBeat>& beats, int ws, int wt,
                                  int max_defects_whole) {
  WindowResult r = decode_whole_result(geo, beats, ws, wt, max_defects_whole);
  if (r.reason) return std::vector<uint8_t>(geo.num_qubits, 0);
  return r.frame;
}

}  // namespace cq

// ============================================================================
// cq_model_test.cpp : command-line tests of the reference model
// ============================================================================
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstdarg>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "cq_model.h"

using namespace cq;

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

const int kOpposite[6] = {SE, SW, NE, NW, NEXT, PREV};

std::vector<SynBeat> zero_beats(const Geometry& geo, int rounds, bool tuser = true, bool tlast = true) {
  std::vector<SynBeat> beats(rounds);
  for (auto& b : beats) b.outcome.assign(geo.num_stabs, 0);
  beats.back().tuser = tuser;
  beats.back().tlast = tlast;
  return beats;
}

// Side of a boundary qubit: 0 at the observable side, 1 at the other
int boundary_side(const Geometry& geo, int q) {
  int r = q / geo.d;
  int c = q % geo.d;
  if (geo.check_type == 0) return r == 0 ? 0 : (r == geo.d - 1 ? 1 : -1);
  return c == 0 ? 0 : (c == geo.d - 1 ? 1 : -1);
}

// Spatial shortest path between two stabilizers as a list of qubits
std::vector<int> spatial_path(const Geometry& geo, int from, int to) {
  std::vector<int> prev(geo.num_stabs, -2), via(geo.num_stabs, -1);
  std::deque<int> queue{from};
  prev[from] = -1;
  while (!queue.empty()) {
    int s = queue.front();
    queue.pop_front();
    for (int dir = 0; dir < 4; ++dir) {
      if (geo.kind(s, dir) != EDGE_NODE) continue;
      int n = geo.nbr(s, dir);
      if (prev[n] != -2) continue;
      prev[n] = s;
      via[n] = geo.qubit(s, dir);
      queue.push_back(n);
    }
  }
  std::vector<int> path;
  for (int s = to; s != from; s = prev[s]) {
    if (prev[s] < 0) return {-1};
    path.push_back(via[s]);
  }
  return path;
}

// ----------------------------------------------------------------------------
// Experiment outcome
// ----------------------------------------------------------------------------
struct Outcome {
  bool all_valid = true;
  bool residual_clean = true;   // windowed correction leaves zero syndrome
  bool windowed_fail = false;
  bool whole_fail = false;
  int segments = 0;
};

Outcome run_experiment(const Geometry& geo, const NoisyExperiment& ex, int ws, int wt, bool whole = true) {
  Outcome out;
  std::vector<SegmentOut> segs = decode_stream(geo, ex.beats, {{ws, wt}});
  out.segments = static_cast<int>(segs.size());
  for (const auto& s : segs) out.all_valid = out.all_valid && s.valid();
  std::vector<uint8_t> residual = total_correction(geo, segs);
  std::vector<uint8_t> error = ex.total_data_error();
  for (int q = 0; q < geo.num_qubits; ++q) residual[q] ^= error[q];
  std::vector<uint8_t> syn = geo.syndrome(residual);
  out.residual_clean = std::count(syn.begin(), syn.end(), 1) == 0;
  out.windowed_fail = geo.logical_parity(residual);
  if (whole) {
    std::vector<uint8_t> corr = decode_whole(geo, ex.beats, ws, wt, 1 << 30);
    for (int q = 0; q < geo.num_qubits; ++q) corr[q] ^= error[q];
    out.whole_fail = geo.logical_parity(corr);
  }
  return out;
}

// ----------------------------------------------------------------------------
// selftest
// ----------------------------------------------------------------------------
void selftest_geometry(int d, int ct) {
  Geometry geo(d, ct);
  std::string tag = fmt("D=%d type=%d", d, ct);
  check(geo.num_stabs == (d * d - 1) / 2, tag + " stabilizer count");
  check(geo.num_qubits == d * d && geo.frame_beats == (d * d + 31) / 32, tag + " sizes");

  // One spatial edge per qubit, 2D of them to the boundary
  std::vector<int> ends(geo.num_qubits, 0), bnd(geo.num_qubits, 0);
  int node_ends = 0, boundary = 0;
  bool opposite_ok = true;
  for (int s = 0; s < geo.num_stabs; ++s) {
    for (int dir = 0; dir < 4; ++dir) {
      EdgeKind k = geo.kind(s, dir);
      if (k == EDGE_NONE) {
        opposite_ok = opposite_ok && geo.qubit(s, dir) < 0 && geo.nbr(s, dir) < 0;
        continue;
      }
      int q = geo.qubit(s, dir);
      ends[q]++;
      if (k == EDGE_BOUNDARY) {
        ++boundary;
        bnd[q]++;
        opposite_ok = opposite_ok && geo.nbr(s, dir) < 0;
      } else {
        ++node_ends;
        int n = geo.nbr(s, dir);
        opposite_ok = opposite_ok && n >= 0 && geo.nbr(n, kOpposite[dir]) == s && geo.qubit(n, kOpposite[dir]) == q &&
                      geo.kind(n, kOpposite[dir]) == EDGE_NODE;
      }
    }
  }
  check(node_ends % 2 == 0 && node_ends / 2 + boundary == d * d, tag + " D*D spatial edges per round");
  check(boundary == 2 * d && geo.boundary_edges() == 2 * d, tag + " 2D boundary edges");
  check(opposite_ok, tag + " opposite directions agree");
  bool each_once = true;
  for (int q = 0; q < geo.num_qubits; ++q) each_once = each_once && (bnd[q] ? ends[q] == 1 : ends[q] == 2);
  check(each_once, tag + " every qubit is exactly one edge");

  // Stabilizer supports against the syndrome function
  bool support_ok = true;
  for (int q = 0; q < geo.num_qubits; ++q) {
    std::vector<uint8_t> e(geo.num_qubits, 0);
    e[q] = 1;
    std::vector<uint8_t> syn = geo.syndrome(e);
    for (int s = 0; s < geo.num_stabs; ++s) {
      std::vector<int> sq = geo.stab_qubits(s);
      bool in = std::find(sq.begin(), sq.end(), q) != sq.end();
      support_ok = support_ok && (syn[s] != 0) == in && (sq.size() == 2 || sq.size() == 4);
    }
  }
  check(support_ok, tag + " syndrome matches stabilizer supports");

  // Observable: D boundary qubits on one side
  int obs = 0;
  bool obs_boundary = true;
  for (int q = 0; q < geo.num_qubits; ++q)
    if (geo.observable(q)) {
      ++obs;
      obs_boundary = obs_boundary && bnd[q] && boundary_side(geo, q) == 0;
    }
  check(obs == d && obs_boundary, tag + " observable is D boundary qubits of one side");

  // Chains between boundary edges
  bool chains_ok = true;
  int chains = 0;
  std::vector<std::pair<int, int>> bedges;  // (stab, qubit)
  for (int s = 0; s < geo.num_stabs; ++s)
    for (int dir = 0; dir < 4; ++dir)
      if (geo.kind(s, dir) == EDGE_BOUNDARY) bedges.push_back({s, geo.qubit(s, dir)});
  for (auto& a : bedges) {
    chains_ok = chains_ok && boundary_side(geo, a.second) >= 0;
    for (auto& b : bedges) {
      if (a.second == b.second) continue;
      std::vector<int> path = spatial_path(geo, a.first, b.first);
      if (!path.empty() && path[0] < 0) {
        chains_ok = false;
        continue;
      }
      std::vector<uint8_t> e(geo.num_qubits, 0);
      e[a.second] ^= 1;
      e[b.second] ^= 1;
      for (int q : path) e[q] ^= 1;
      std::vector<uint8_t> syn = geo.syndrome(e);
      bool clean = std::count(syn.begin(), syn.end(), 1) == 0;
      bool crossing = boundary_side(geo, a.second) != boundary_side(geo, b.second);
      chains_ok = chains_ok && clean && geo.logical_parity(e) == crossing;
      ++chains;
    }
  }
  check(chains_ok, tag + fmt(" %d boundary-to-boundary chains: odd crossings exactly between opposite boundaries", chains));
}

void selftest_d3_sets() {
  const std::vector<std::vector<int>> z = {{0, 1, 3, 4}, {2, 5}, {3, 6}, {4, 5, 7, 8}};
  const std::vector<std::vector<int>> x = {{0, 1}, {1, 2, 4, 5}, {3, 4, 6, 7}, {7, 8}};
  Geometry gz(3, 0), gx(3, 1);
  bool ok_z = gz.num_stabs == 4, ok_x = gx.num_stabs == 4;
  for (int s = 0; s < 4; ++s) {
    ok_z = ok_z && gz.stab_qubits(s) == z[s];
    ok_x = ok_x && gx.stab_qubits(s) == x[s];
  }
  check(ok_z, "D=3 Z check sets");
  check(ok_x, "D=3 X check sets");
}

bool same_frame(const std::vector<uint8_t>& frame, const std::vector<int>& ones) {
  std::vector<uint8_t> want(frame.size(), 0);
  for (int q : ones) want[q] ^= 1;
  return frame == want;
}

void selftest_windows() {
  Geometry geo(5, 0);
  Decoder dec(geo, 1024);
  WindowDesc b;
  b.is_b = true;
  b.rounds = 5;
  b.core_first = 0;
  b.core_last = 4;

  // Empty window
  WindowResult r = dec.decode_window(b, {});
  check(r.reason == 0 && r.counts.growth_rounds == 0 && r.counts.cluster_nodes == 0 && same_frame(r.frame, {}),
        "empty window");

  // Spatial pair in the bulk
  int s0 = geo.stab_at(2, 2), s1 = geo.stab_at(3, 3);
  std::vector<Defect> pair = {{2, std::min(s0, s1)}, {2, std::max(s0, s1)}};
  r = dec.decode_window(b, pair);
  check(r.reason == 0 && r.emitted.size() == 1 && same_frame(r.frame, {geo.qubit(s0, SE)}) && r.counts.growth_rounds == 2 &&
            r.counts.newly_full >= 1 && r.counts.cluster_nodes == 2,
        "adjacent spatial pair matched by its edge");

  // Temporal pair
  r = dec.decode_window(b, {{1, s0}, {2, s0}});
  check(r.reason == 0 && r.emitted.size() == 1 && r.emitted[0].dir >= PREV && same_frame(r.frame, {}),
        "temporal pair matched by a measurement edge");

  // Single defect next to the top boundary
  int top = geo.stab_at(1, 1);
  r = dec.decode_window(b, {{3, top}});
  check(r.reason == 0 && r.emitted.size() == 1 && same_frame(r.frame, {0}) && r.flip, "defect beside the boundary");

  // Open time boundary: defect on the last round, cheap temporal weight
  WindowDesc a;
  a.rounds = 6;
  a.open_below = true;
  a.open_above = true;
  a.core_first = 2;
  a.core_last = 3;
  a.ws = 4;
  a.wt = 1;
  int mid = geo.stab_at(2, 2);
  r = dec.decode_window(a, {{5, mid}});
  check(r.reason == 0 && r.emitted.size() == 1 && r.committed.empty() && same_frame(r.frame, {}) &&
            std::count(r.art_above.begin(), r.art_above.end(), 1) == 0,
        "time-boundary edge is never committed");

  // Ownership: temporal edges crossing the core edges set the artificial vectors
  r = dec.decode_window(a, {{3, mid}, {4, mid}});
  check(r.reason == 0 && r.art_above[mid] == 1 && std::count(r.art_above.begin(), r.art_above.end(), 1) == 1 &&
            std::count(r.art_below.begin(), r.art_below.end(), 1) == 0 && r.committed.size() == 1,
        "crossing above the core sets the above vector");
  r = dec.decode_window(a, {{1, mid}, {2, mid}});
  check(r.reason == 0 && r.art_below[mid] == 1 && std::count(r.art_below.begin(), r.art_below.end(), 1) == 1 &&
            std::count(r.art_above.begin(), r.art_above.end(), 1) == 0,
        "crossing below the core sets the below vector");
  r = dec.decode_window(a, {{0, s0}, {0, s1}});
  check(r.reason == 0 && r.committed.empty() && same_frame(r.frame, {}), "buffer edges are not committed");

  // Reasons stop decoding
  WindowDesc bad = b;
  bad.reason_in = R_BANK;
  r = dec.decode_window(bad, pair);
  check(r.reason == R_BANK && !r.decoded && same_frame(r.frame, {}) && !r.flip, "reason in: not decoded");
  Decoder small(geo, 2);
  r = small.decode_window(b, {{0, 0}, {1, 1}, {2, 2}});
  check(r.reason == R_OVERFLOW && !r.decoded && same_frame(r.frame, {}), "more than max_defects overflows");
  r = small.decode_window(b, {{0, 0}, {1, 1}});
  check(r.reason == 0 && r.decoded, "exactly max_defects decodes");

  // Growth of an isolated defect with weight 4 takes eight half-steps per edge
  WindowDesc slow = b;
  slow.ws = 4;
  slow.wt = 4;
  r = dec.decode_window(slow, {{2, top}});
  check(r.reason == 0 && r.counts.growth_rounds == 8 && same_frame(r.frame, {0}), "weight four needs eight rounds");

  // Status word and frame beats
  SegmentOut seg;
  seg.index = 0x1234;
  seg.is_seam = true;
  seg.last = true;
  seg.frame.assign(geo.num_qubits, 0);
  seg.frame[0] = seg.frame[24] = 1;
  seg.flip = true;
  seg.reason = 0;
  std::vector<uint32_t> words = seg.beats(geo);
  check(words.size() == 2 && words[0] == 0x01000001u && words[1] == (0x1234u | 1u << 16 | 1u << 17 | 1u << 18 | 1u << 19),
        "frame words and status word");
  seg.reason = R_NEIGHBOUR | R_BANK;
  seg.flip = false;
  check(seg.status_word() == (0x1234u | 1u << 18 | 1u << 19 | (18u << 20)), "status word of an invalid seam");
}

void selftest_stream() {
  const int d = 3;
  Geometry geo(d, 0);

  // Window plan for every length up to six segments
  bool plan_ok = true;
  std::string plan_fail;
  for (int rounds = 1; rounds <= 6 * d; ++rounds) {
    std::vector<WindowLog> log;
    std::vector<SegmentOut> segs = decode_stream(geo, zero_beats(geo, rounds), {{2, 2}}, 1024, &log);
    int segments = (rounds + d - 1) / d;
    bool ok = static_cast<int>(segs.size()) == segments;
    for (int n = 0; ok && n < segments; ++n)
      ok = segs[n].index == n && segs[n].is_seam == (n % 2 == 1) && segs[n].last == (n == segments - 1) && segs[n].valid();
    for (const WindowLog& w : log) {
      int k = w.k;
      if (!w.is_b) {
        int low = k > 0 ? 2 * k - 1 : 0;
        int high = std::min(2 * k + 1, segments - 1);
        int last = std::min(high * d + d - 1, rounds - 1);
        ok = ok && w.first_round == low * d && w.desc.rounds == last - low * d + 1 && w.desc.open_below == (k > 0) &&
             w.desc.open_above == (last != rounds - 1) && w.desc.core_first == (k > 0 ? d : 0) &&
             w.desc.core_last == std::min(2 * k * d + d - 1, rounds - 1) - low * d && w.seq == static_cast<uint32_t>(2 * k);
      } else {
        ok = ok && w.first_round == (2 * k + 1) * d && !w.desc.open_below && !w.desc.open_above &&
             w.desc.rounds == std::min((2 * k + 2) * d, rounds) - (2 * k + 1) * d && w.desc.core_first == 0 &&
             w.desc.core_last == w.desc.rounds - 1 && w.seq == static_cast<uint32_t>(2 * k + 1);
      }
    }
    ok = ok && static_cast<int>(log.size()) == segments;
    if (!ok && plan_fail.empty()) plan_fail = fmt(" (first at %d rounds)", rounds);
    plan_ok = plan_ok && ok;
  }
  check(plan_ok, "window spans, cores and time boundaries for 1 to 6D rounds" + plan_fail);

  // Sequence numbers continue across experiments
  std::vector<SynBeat> two = zero_beats(geo, 7);
  std::vector<SynBeat> second = zero_beats(geo, 4);
  two.insert(two.end(), second.begin(), second.end());
  std::vector<WindowLog> log;
  std::vector<SegmentOut> segs = decode_stream(geo, two, {{2, 2}, {1, 3}}, 1024, &log);
  bool seq_ok = segs.size() == 5;
  for (size_t i = 0; seq_ok && i < segs.size(); ++i) seq_ok = segs[i].seq == i;
  seq_ok = seq_ok && segs[2].last && segs[3].index == 0 && segs[3].experiment == 1 && segs[4].last;
  seq_ok = seq_ok && log.back().desc.ws == 1 && log.back().desc.wt == 3 && log.back().first_seq == 3;
  check(seq_ok, "sequence numbers and weights across experiments");

  // Protocol error: tuser alone on the closing beat
  for (int rounds : {5, 8, 9}) {
    std::vector<SynBeat> beats = zero_beats(geo, rounds, true, false);
    segs = decode_stream(geo, beats, {{2, 2}});
    int segments = (rounds + d - 1) / d;
    int last_core = (segments - 1) / 2;
    bool ok = static_cast<int>(segs.size()) == segments;
    for (int n = 0; ok && n < segments; ++n) {
      uint8_t want = 0;
      if (n == 2 * last_core) want = R_PROTOCOL;
      if (n % 2 == 1 && (n / 2 == last_core || n / 2 + 1 == last_core)) want = R_NEIGHBOUR;
      ok = segs[n].reason == want;
    }
    check(ok, fmt("protocol error at %d rounds marks the last A window and its seams", rounds));
  }
  std::vector<SynBeat> tlast_only = zero_beats(geo, 3, false, true);
  std::vector<SynBeat> next = zero_beats(geo, 3);
  tlast_only.insert(tlast_only.end(), next.begin(), next.end());
  segs = decode_stream(geo, tlast_only, {});
  check(segs.size() == 2 && segs[0].reason == R_PROTOCOL && segs[0].last && segs[1].valid() && segs[1].index == 0,
        "tlast alone ends the experiment, the next one is clean");

  // Bank overflow in one seam
  Geometry g5(5, 0);
  NoisyExperiment ex = make_noisy_experiment(g5, 35, 0.0, 0.0, 1);
  for (int r = 5; r < 10; ++r) ex.beats[r].outcome[r % g5.num_stabs] = 1;  // defects in segment 1 only
  segs = decode_stream(g5, ex.beats, {{2, 2}}, 4);
  bool bank_ok = segs.size() == 7 && segs[0].reason == R_BANK && segs[1].reason == R_NEIGHBOUR &&
                 segs[2].reason == R_BANK && segs[3].reason == R_NEIGHBOUR && segs[4].valid() && segs[5].valid() &&
                 segs[6].valid();
  check(bank_ok, "bank overflow marks both A windows that read the seam");

  // Window overflow without bank overflow
  NoisyExperiment ov = make_noisy_experiment(g5, 35, 0.0, 0.0, 1);
  for (int r = 0; r < 15; r += 2) ov.beats[r].outcome[0] = 1;
  segs = decode_stream(g5, ov.beats, {{2, 2}}, 5);
  check(segs.size() == 7 && segs[0].reason == R_OVERFLOW && segs[1].reason == R_NEIGHBOUR && segs[2].reason == R_OVERFLOW &&
            segs[3].reason == R_NEIGHBOUR && segs[4].reason == 0 && segs[5].reason == 0,
        "window overflow and neighbour propagation");

  // Trailing experiment without its closing beat
  bool trail_ok = true;
  for (int rounds = 1; rounds <= 8 * d; ++rounds) {
    std::vector<SynBeat> beats = zero_beats(geo, rounds, false, false);
    segs = decode_stream(geo, beats, {});
    int complete = rounds / d;  // complete segments
    int cores = complete >= 2 ? (complete - 2) / 2 + 1 : 0;   // A_k needs segment 2k+1
    int seams = cores >= 2 ? cores - 1 : 0;                     // B_k needs A_(k+1)
    int expect = 0;
    while (expect < 2 * cores && ((expect % 2 == 0) ? expect / 2 < cores : expect / 2 < seams)) ++expect;
    trail_ok = trail_ok && static_cast<int>(segs.size()) == expect;
  }
  check(trail_ok, "unfinished experiment commits only ready windows");
}

int cmd_selftest() {
  for (int d : {3, 5, 17})
    for (int ct : {0, 1}) selftest_geometry(d, ct);
  selftest_d3_sets();
  selftest_windows();
  selftest_stream();
  return finish();
}

// ----------------------------------------------------------------------------
// invariants
// ----------------------------------------------------------------------------
int cmd_invariants() {
  const std::pair<int, int> weight_set[] = {{2, 2}, {4, 4}, {1, 4}, {3, 1}};
  int experiments = 0;
  for (int d : {17, 5, 3}) {
    for (int ct : {0, 1}) {
      Geometry geo(d, ct);
      for (double p : {0.005, 0.01, 0.02}) {
        int runs = d == 17 ? 300 : 400;
        int bad_syndrome = 0, invalid = 0, bad_order = 0;
        for (int i = 0; i < runs; ++i) {
          uint64_t seed = 1000003ULL * d + 7919ULL * ct + static_cast<uint64_t>(p * 1e5) * 31 + i;
          Rng pick(seed ^ 0x5eed);
          // Two experiments back to back with random lengths, partial segments included
          std::vector<NoisyExperiment> parts;
          std::vector<SynBeat> stream;
          std::vector<std::pair<int, int>> weights;
          for (int e = 0; e < 2; ++e) {
            int rounds = 1 + pick.below(7 * d);
            parts.push_back(make_noisy_experiment(geo, rounds, p, p, seed * 2 + e));
            stream.insert(stream.end(), parts.back().beats.begin(), parts.back().beats.end());
            weights.push_back(weight_set[pick.below(4)]);
          }
          std::vector<SegmentOut> segs = decode_stream(geo, stream, weights);  // aborts on a self-check
          size_t at = 0;
          for (int e = 0; e < 2; ++e) {
            int segments = (static_cast<int>(parts[e].beats.size()) + d - 1) / d;
            std::vector<SegmentOut> own;
            for (int n = 0; n < segments && at < segs.size(); ++n, ++at) {
              if (segs[at].index != n || segs[at].experiment != e || segs[at].last != (n == segments - 1)) ++bad_order;
              if (!segs[at].valid()) ++invalid;
              if (segs[at].flip != geo.logical_parity(segs[at].frame)) ++bad_order;
              own.push_back(segs[at]);
            }
            std::vector<uint8_t> residual = total_correction(geo, own);
            std::vector<uint8_t> error = parts[e].total_data_error();
            for (int q = 0; q < geo.num_qubits; ++q) residual[q] ^= error[q];
            std::vector<uint8_t> syn = geo.syndrome(residual);
            if (std::count(syn.begin(), syn.end(), 1)) ++bad_syndrome;
          }
          if (at != segs.size()) ++bad_order;
          ++experiments;
        }
        check(bad_syndrome == 0 && invalid == 0 && bad_order == 0,
              fmt("D=%d type=%d p=q=%.1f%%: %d streams of two experiments, residual syndrome zero, order and flags",
                  d, ct, p * 100, runs));
        if (bad_syndrome || invalid || bad_order)
          std::printf("  residual %d, invalid %d, order %d\n", bad_syndrome, invalid, bad_order);
      }
    }
  }
  std::printf("%d experiments decoded with the window and stitching self-checks on\n", experiments);
  return finish();
}

// ----------------------------------------------------------------------------
// lowweight
// ----------------------------------------------------------------------------
struct ErrorSet {
  std::vector<std::vector<uint8_t>> data, meas;
  int weight = 0;
  ErrorSet(const Geometry& geo, int rounds)
      : data(rounds, std::vector<uint8_t>(geo.num_qubits, 0)), meas(rounds, std::vector<uint8_t>(geo.num_stabs, 0)) {}
  void flip_data(int round, int q) { data[round][q] ^= 1; }
  void flip_meas(int round, int s) { meas[round][s] ^= 1; }
  int count() const {
    int n = 0;
    for (auto& r : data) n += static_cast<int>(std::count(r.begin(), r.end(), 1));
    for (size_t t = 0; t + 1 < meas.size(); ++t) n += static_cast<int>(std::count(meas[t].begin(), meas[t].end(), 1));
    return n;
  }
};

// Qubits of a chain from the boundary nearest the observable side down to stab v
std::vector<int> chain_to_side(const Geometry& geo, int v, int side) {
  // side 0 walks towards the observable boundary, 1 towards the opposite one
  std::vector<int> qubits;
  int s = v;
  for (int guard = 0; guard < 4 * geo.d; ++guard) {
    int dirs[2];
    if (geo.check_type == 0) {
      dirs[0] = side == 0 ? NW : SW;
      dirs[1] = side == 0 ? NE : SE;
    } else {
      dirs[0] = side == 0 ? NW : NE;
      dirs[1] = side == 0 ? SW : SE;
    }
    int chosen = -1;
    for (int k = 0; k < 2; ++k) {
      int dir = dirs[(guard + k) % 2];
      if (geo.kind(s, dir) != EDGE_NONE) {
        chosen = dir;
        break;
      }
    }
    if (chosen < 0) return {};
    qubits.push_back(geo.qubit(s, chosen));
    if (geo.kind(s, chosen) == EDGE_BOUNDARY) return qubits;
    s = geo.nbr(s, chosen);
  }
  return {};
}

int side_distance(const Geometry& geo, int s, int side) { return static_cast<int>(chain_to_side(geo, s, side).size()); }

// Flips of errors whose weighted size stays below half the weighted distance (D * Ws) gate the test.
// Heavier ones can flip the whole-experiment decoder too, so they are only reported.
struct LowWeightStats {
  int cases = 0, dirty = 0;
  int within = 0, within_windowed = 0, within_whole = 0;
  int beyond = 0, beyond_windowed = 0, beyond_whole = 0;
};

Outcome run_case(const Geometry& geo, const ErrorSet& es, int ws, int wt, LowWeightStats& st, const std::string& label,
                 int* printed, std::vector<WindowLog>* log = nullptr) {
  NoisyExperiment ex = make_experiment_from_errors(geo, es.data, es.meas);
  Outcome out = run_experiment(geo, ex, ws, wt);
  if (log) decode_stream(geo, ex.beats, {{ws, wt}}, 1024, log);
  int data = 0, meas = 0;
  for (auto& r : es.data) data += static_cast<int>(std::count(r.begin(), r.end(), 1));
  for (size_t t = 0; t + 1 < es.meas.size(); ++t) meas += static_cast<int>(std::count(es.meas[t].begin(), es.meas[t].end(), 1));
  int weighted = ws * data + wt * meas;
  bool within = 2 * weighted < geo.d * ws;
  st.cases++;
  if (!out.residual_clean || !out.all_valid) st.dirty++;
  if (within) {
    st.within++;
    st.within_windowed += out.windowed_fail;
    st.within_whole += out.whole_fail;
  } else {
    st.beyond++;
    st.beyond_windowed += out.windowed_fail;
    st.beyond_whole += out.whole_fail;
  }
  if ((out.windowed_fail || !out.residual_clean) && *printed < 6) {
    ++*printed;
    std::printf("  flip: %s, %d data and %d measurement errors (weighted %d), windowed %d whole %d\n", label.c_str(),
                data, meas, weighted, out.windowed_fail, out.whole_fail);
  }
  return out;
}

void report(const char* what, const LowWeightStats& st, int ct, std::pair<int, int> wts) {
  std::printf("%s, type %d, Ws=%d Wt=%d: %d cases; %d below the weighted bound (windowed flips %d, whole flips %d); "
              "%d above it (windowed flips %d, whole flips %d)\n",
              what, ct, wts.first, wts.second, st.cases, st.within, st.within_windowed, st.within_whole, st.beyond,
              st.beyond_windowed, st.beyond_whole);
  check(st.within_windowed == 0 && st.dirty == 0,
        fmt("%s type %d Ws=%d Wt=%d: no logical flip below the weighted bound", what, ct, wts.first, wts.second));
}

int cmd_lowweight(int random_cases) {
  const int d = 17;
  const int segments = 5;
  const int rounds = segments * d;
  const int max_weight = (d - 1) / 2;
  std::printf("lowweight: D=%d, %d-round experiments (cores 0..2, seams 0..1), errors of weight <= %d\n", d, rounds,
              max_weight);

  for (int ct : {0, 1}) {
    Geometry geo(d, ct);

    // Directed case: data chain of six from a boundary to v in round L, one measurement error at w in round L
    // or in round S, with w about eleven edges from the same boundary. L and S straddle a core edge.
    struct Edge { int L, S; const char* name; };
    const Edge edges[] = {{2 * d + d - 1, 3 * d, "upper edge of core 1"},
                          {2 * d, 2 * d - 1, "lower edge of core 1"},
                          {d - 1, d, "upper edge of core 0"},
                          {4 * d, 4 * d - 1, "lower edge of core 2"}};
    for (auto wts : {std::make_pair(2, 2), std::make_pair(1, 4), std::make_pair(4, 1)}) {
      LowWeightStats st;
      int printed = 0;
      for (const Edge& e : edges) {
        for (int side : {0, 1}) {
          for (int v = 0; v < geo.num_stabs; ++v) {
            std::vector<int> chain = chain_to_side(geo, v, side);
            if (chain.size() != 6) continue;
            for (int w = 0; w < geo.num_stabs; ++w) {
              int dist = side_distance(geo, w, side);
              if (dist < 10 || dist > 12 || w == v) continue;
              ErrorSet es(geo, rounds);
              for (int q : chain) es.flip_data(e.L, q);
              es.flip_meas(std::min(e.L, e.S), w);  // defects at (L, w) and (S, w)
              run_case(geo, es, wts.first, wts.second, st,
                       fmt("type %d %s side %d v=%d w=%d", ct, e.name, side, v, w), &printed);
            }
          }
        }
      }
      report("directed chain-plus-measurement case", st, ct, wts);
    }

    // Chains of up to eight from a boundary, split between the two rounds at a core edge
    {
      LowWeightStats st;
      int printed = 0;
      for (const Edge& e : edges) {
        for (int side : {0, 1}) {
          for (int v = 0; v < geo.num_stabs; ++v) {
            std::vector<int> chain = chain_to_side(geo, v, side);
            int len = static_cast<int>(chain.size());
            if (len > max_weight) continue;
            for (int split = 0; split <= len; ++split) {
              for (int order = 0; order < 2; ++order) {
                ErrorSet es(geo, rounds);
                for (int k = 0; k < len; ++k) es.flip_data((k < split) == (order == 0) ? e.L : e.S, chain[k]);
                run_case(geo, es, 2, 2, st, fmt("type %d %s side %d v=%d split %d", ct, e.name, side, v, split),
                         &printed);
              }
            }
          }
        }
      }
      report("split boundary chain", st, ct, {2, 2});
    }

    // The reviewed placement: v six rows in from the boundary, w five rows further in on the same line
    for (const Edge& e : edges) {
      int vi = 6, vj = 8 + (ct == 0 ? 0 : 1);
      int v = ct == 0 ? geo.stab_at(vi, vj) : geo.stab_at(vj, vi);
      int w = ct == 0 ? geo.stab_at(vi + 5, vj + 1) : geo.stab_at(vj + 1, vi + 5);
      ErrorSet es(geo, rounds);
      for (int q : chain_to_side(geo, v, 0)) es.flip_data(e.L, q);
      es.flip_meas(std::min(e.L, e.S), w);
      LowWeightStats st;
      int printed = 0;
      std::vector<WindowLog> log;
      Outcome out = run_case(geo, es, 2, 2, st, "reviewed placement", &printed, &log);
      int core = e.L / (2 * d);
      int crossings = 0, seam_defects = -1;
      for (const WindowLog& wl : log) {
        if (!wl.is_b && wl.k == core)
          for (int s2 = 0; s2 < geo.num_stabs; ++s2) crossings += wl.result.art_above[s2] + wl.result.art_below[s2];
        int seam = e.L > e.S ? core - 1 : core;
        if (wl.is_b && wl.k == seam) seam_defects = static_cast<int>(wl.defects.size());
      }
      std::printf("reviewed placement, type %d, %s (L=%d, S=%d, v=%d at distance %d, w=%d at distance %d): "
                  "A_%d hands %d artificial defects, the seam window holds %d defects, windowed flip %d, whole flip %d\n",
                  ct, e.name, e.L, e.S, v, side_distance(geo, v, 0), w, side_distance(geo, w, 0), core, crossings,
                  seam_defects, out.windowed_fail, out.whole_fail);
      check(!out.windowed_fail && out.residual_clean, fmt("reviewed placement type %d %s", ct, e.name));
    }

    // Random search near the core edges
    const int anchors[] = {d - 1, d, 2 * d - 1, 2 * d, 3 * d - 1, 3 * d, 4 * d - 1, 4 * d};
    for (auto wts : {std::make_pair(2, 2), std::make_pair(1, 4), std::make_pair(4, 1)}) {
      LowWeightStats st;
      int printed = 0;
      for (int i = 0; i < random_cases; ++i) {
        uint64_t seed = 0xC0FFEE00ULL + 1000003ULL * ct + 7919ULL * (wts.first * 8 + wts.second) + i;
        Rng rng(seed);
        ErrorSet es(geo, rounds);
        int weight = 1 + rng.below(max_weight);
        int anchor = rng.below(4) ? anchors[rng.below(8)] + rng.below(5) - 2 : rng.below(rounds - 1);
        int mode = rng.below(4);
        if (mode == 3) {
          // A boundary chain at a core edge and a short walk further in, crossing the edge in time
          const int edge_rounds[] = {d - 1, 2 * d, 3 * d - 1, 4 * d};
          int pick = rng.below(4);
          int low_round = edge_rounds[pick] - (pick % 2 == 1 ? 1 : 0);  // the two rounds straddling the edge
          int side = rng.below(2);
          int len = 3 + rng.below(5);
          std::vector<int> starts, inner;
          for (int x = 0; x < geo.num_stabs; ++x) {
            int dist = side_distance(geo, x, side);
            if (dist == len) starts.push_back(x);
            if (dist >= len + 2 && dist <= len + 8) inner.push_back(x);
          }
          int v = starts[rng.below(static_cast<int>(starts.size()))];
          int t0 = low_round + rng.below(2);
          for (int q : chain_to_side(geo, v, side)) es.flip_data(rng.below(4) ? t0 : low_round + (low_round + 1 - t0), q);
          int s = inner[rng.below(static_cast<int>(inner.size()))];
          int t = low_round + rng.below(2);
          int walk = 1 + rng.below(max_weight - len);
          for (int step = 0; step < walk; ++step) {
            int dir = rng.below(6);
            if (dir < 4) {
              if (geo.kind(s, dir) != EDGE_NODE) continue;
              es.flip_data(t, geo.qubit(s, dir));
              s = geo.nbr(s, dir);
            } else if (dir == PREV && t > low_round - 2) {
              es.flip_meas(t - 1, s);
              --t;
            } else if (dir == NEXT && t < low_round + 3) {
              es.flip_meas(t, s);
              ++t;
            }
          }
        } else if (mode < 2) {
          // Random walks through the 3D graph, starting at a boundary stabilizer for mode 0
          int chains = 1 + rng.below(3);
          int left = weight;
          for (int c = 0; c < chains && left > 0; ++c) {
            int len = c + 1 == chains ? left : 1 + rng.below(left);
            left -= len;
            int s;
            if (mode == 0) {
              std::vector<int> near;
              for (int x = 0; x < geo.num_stabs; ++x)
                for (int dir = 0; dir < 4; ++dir)
                  if (geo.kind(x, dir) == EDGE_BOUNDARY) near.push_back(x);
              s = near[rng.below(static_cast<int>(near.size()))];
            } else {
              s = rng.below(geo.num_stabs);
            }
            int t = std::min(rounds - 2, std::max(0, anchor + rng.below(3) - 1));
            for (int step = 0; step < len; ++step) {
              int dir = rng.below(8);
              if (dir >= 6) dir = rng.below(4);  // favour space
              if (dir < 4) {
                if (geo.kind(s, dir) == EDGE_NONE) {
                  --step;
                  continue;
                }
                es.flip_data(t, geo.qubit(s, dir));
                if (geo.kind(s, dir) == EDGE_NODE) s = geo.nbr(s, dir);
              } else if (dir == PREV) {
                if (t == 0) {
                  --step;
                  continue;
                }
                es.flip_meas(t - 1, s);
                --t;
              } else {
                if (t + 2 >= rounds) {
                  --step;
                  continue;
                }
                es.flip_meas(t, s);
                ++t;
              }
            }
          }
        } else {
          // Scattered errors in a small box around the anchor
          int ci = 1 + rng.below(d - 1), cj = 1 + rng.below(d - 1);
          for (int k = 0; k < weight; ++k) {
            int t = std::min(rounds - 2, std::max(0, anchor + rng.below(5) - 2));
            if (rng.below(3) == 0) {
              int best = -1, best_dist = 1 << 30;
              int ti = ci + rng.below(7) - 3, tj = cj + rng.below(7) - 3;
              for (int x = 0; x < geo.num_stabs; ++x) {
                int dist = std::abs(geo.corner_i(x) - ti) + std::abs(geo.corner_j(x) - tj);
                if (dist < best_dist) best_dist = dist, best = x;
              }
              es.flip_meas(t, best);
            } else {
              int r = std::min(d - 1, std::max(0, ci + rng.below(7) - 3));
              int c = std::min(d - 1, std::max(0, cj + rng.below(7) - 3));
              es.flip_data(t, r * d + c);
            }
          }
        }
        if (es.count() > max_weight || es.count() == 0) continue;
        run_case(geo, es, wts.first, wts.second, st, fmt("type %d Ws=%d Wt=%d seed %llu", ct, wts.first, wts.second,
                                                          static_cast<unsigned long long>(seed)),
                 &printed);
      }
      report("random search", st, ct, wts);
    }
  }
  return finish();
}

// ----------------------------------------------------------------------------
// budget
// ----------------------------------------------------------------------------
struct Stat {
  double sum = 0;
  int max = 0, n = 0;
  void add(int v) {
    sum += v;
    max = std::max(max, v);
    ++n;
  }
  double mean() const { return n ? sum / n : 0; }
};

int cmd_budget(int experiments) {
  const int d = 17;
  Geometry geo(d, 0);
  const int segments = 9;
  std::printf("budget: D=%d, Z checks, %d experiments of %d segments per row (interior A windows span 3D rounds)\n",
              d, experiments, segments);
  std::printf("%-6s %-6s %-3s %7s | %15s | %15s | %15s | %15s | %15s\n", "p=q", "Ws,Wt", "win", "windows",
              "defects", "growth rounds", "frontier", "newly full", "cluster nodes");
  std::printf("%-6s %-6s %-3s %7s | %7s %7s | %7s %7s | %7s %7s | %7s %7s | %7s %7s\n", "", "", "", "", "mean", "max",
              "mean", "max", "mean", "max", "mean", "max", "mean", "max");
  int invalid = 0;
  for (double p : {0.005, 0.01, 0.02}) {
    for (auto wts : {std::make_pair(2, 2), std::make_pair(4, 4), std::make_pair(1, 4)}) {
      Stat s[2][5];
      for (int i = 0; i < experiments; ++i) {
        NoisyExperiment ex = make_noisy_experiment(geo, segments * d, p, p, 0xB0D6E7ULL + i * 101 + static_cast<uint64_t>(p * 1e4));
        std::vector<WindowLog> log;
        std::vector<SegmentOut> segs = decode_stream(geo, ex.beats, {wts}, 1024, &log);
        for (const auto& seg : segs) invalid += !seg.valid();
        for (const WindowLog& w : log) {
          const WindowCounts& c = w.result.counts;
          int b = w.is_b ? 1 : 0;
          s[b][0].add(c.defects);
          s[b][1].add(c.growth_rounds);
          s[b][2].add(c.frontier_visits);
          s[b][3].add(c.newly_full);
          s[b][4].add(c.cluster_nodes);
        }
      }
      for (int b = 0; b < 2; ++b) {
        std::printf("%-6s %-6s %-3s %7d |", fmt("%.1f%%", p * 100).c_str(), fmt("%d,%d", wts.first, wts.second).c_str(),
                    b ? "B" : "A", s[b][0].n);
        for (int k = 0; k < 5; ++k) std::printf(" %7.1f %7d |", s[b][k].mean(), s[b][k].max);
        std::printf("\n");
      }
    }
  }
  check(invalid == 0, "no invalid segment in the budget runs");
  return finish();
}

// ----------------------------------------------------------------------------
// accuracy
// ----------------------------------------------------------------------------
int cmd_accuracy(int experiments) {
  const int d = 17;
  const double p = 0.02;
  const int segments = 6;
  const double target = 1.25;
  for (int ct : {0, 1}) {
    Geometry geo(d, ct);
    int both = 0, windowed_only = 0, whole_only = 0, invalid = 0, dirty = 0;
    for (int i = 0; i < experiments; ++i) {
      NoisyExperiment ex = make_noisy_experiment(geo, segments * d, p, p, 0xACC0000ULL + 7919ULL * ct + i);
      Outcome out = run_experiment(geo, ex, 2, 2);
      if (!out.all_valid) ++invalid;
      if (!out.residual_clean) ++dirty;
      both += out.windowed_fail && out.whole_fail;
      windowed_only += out.windowed_fail && !out.whole_fail;
      whole_only += !out.windowed_fail && out.whole_fail;
    }
    int win = both + windowed_only, whole = both + whole_only;
    auto per_segment = [&](int fails) {
      return 1.0 - std::pow(1.0 - static_cast<double>(fails) / experiments, 1.0 / segments);
    };
    double rw = per_segment(win), rh = per_segment(whole);
    double ratio = rh > 0 ? rw / rh : (rw > 0 ? INFINITY : 1.0);
    std::printf("accuracy type %d: D=%d p=q=%.1f%% Ws=Wt=2, %d experiments of %d segments (%d segments)\n", ct, d,
                p * 100, experiments, segments, experiments * segments);
    std::printf("  failed experiments: windowed %d, whole %d (both %d, windowed only %d, whole only %d)\n", win, whole,
                both, windowed_only, whole_only);
    std::printf("  per segment: windowed %.3e, whole %.3e, ratio %.3f (target <= %.2f)\n", rw, rh, ratio, target);
    check(invalid == 0 && dirty == 0, fmt("accuracy type %d: every segment valid, zero residual syndrome", ct));
    check(whole > 0, fmt("accuracy type %d: whole-experiment failures observed, so the ratio is defined", ct));
    check(ratio <= target, fmt("accuracy type %d: ratio %.3f <= %.2f", ct, ratio, target));
  }
  return finish();
}

// ----------------------------------------------------------------------------
// weights
// ----------------------------------------------------------------------------
// At Ws = 1 and Wt = 4, seven data errors along a path from X to Y in round r
// and a measurement error at Y in round r leave the defects (r, X) and
// (r + 1, Y). Explaining them by that chain costs 7 * Ws + Wt = 11, and
// matching X and Y to their own boundaries costs 5 + 5 = 10, so every
// minimum-weight decoder completes a crossing and flips the observable with
// only eight faults. At Ws = Wt = 2 the chain is the cheaper one (16 against 20).
int cmd_weights() {
  const int d = 17;
  const int rounds = 5 * d;
  const int r = 2 * d + d / 2;
  for (int ct : {0, 1}) {
    Geometry geo(d, ct);

    // X five edges from the observable side, Y five from the other, seven between
    int x = -1, y = -1;
    std::vector<int> path, crossing;
    for (int a = 0; a < geo.num_stabs && x < 0; ++a) {
      std::vector<int> near = chain_to_side(geo, a, 0);
      if (near.size() != 5) continue;
      for (int b = 0; b < geo.num_stabs; ++b) {
        std::vector<int> far = chain_to_side(geo, b, 1);
        std::vector<int> between = spatial_path(geo, a, b);
        if (far.size() != 5 || between.size() != 7) continue;
        std::vector<uint8_t> bits(geo.num_qubits, 0);
        for (int q : near) bits[q] ^= 1;
        for (int q : far) bits[q] ^= 1;
        for (int q : between) bits[q] ^= 1;
        std::vector<uint8_t> syndrome = geo.syndrome(bits);
        if (std::count(bits.begin(), bits.end(), 1) != d || std::count(syndrome.begin(), syndrome.end(), 1) != 0 ||
            !geo.logical_parity(bits)) {
          continue;
        }
        x = a;
        y = b;
        path = between;
        crossing = near;
        crossing.insert(crossing.end(), far.begin(), far.end());
        break;
      }
    }
    check(x >= 0, fmt("weights type %d: a crossing of 5 + 7 + 5 qubits exists", ct));
    if (x < 0) continue;

    ErrorSet es(geo, rounds);
    for (int q : path) es.flip_data(r, q);
    es.flip_meas(r, y);
    NoisyExperiment ex = make_experiment_from_errors(geo, es.data, es.meas);
    std::vector<std::vector<uint8_t>> det = detectors_of(geo, ex.beats);
    int defects = 0;
    for (const auto& round : det) defects += static_cast<int>(std::count(round.begin(), round.end(), 1));
    check(es.count() == 8 && defects == 2 && det[r][x] && det[r + 1][y],
          fmt("weights type %d: eight faults leave the defects (%d, %d) and (%d, %d) alone", ct, r, x, r + 1, y));

    std::printf("weights type %d: X = stabilizer %d at (%d, %d), Y = stabilizer %d at (%d, %d), round %d; data qubits",
                ct, x, geo.corner_i(x), geo.corner_j(x), y, geo.corner_i(y), geo.corner_j(y), r);
    for (int q : path) std::printf(" (%d, %d)", q / d, q % d);
    std::printf(", measurement error at Y; X and Y to their boundaries through");
    for (int q : crossing) std::printf(" (%d, %d)", q / d, q % d);
    std::printf("\n");

    for (auto wts : {std::make_pair(1, 4), std::make_pair(2, 2)}) {
      int chain = 7 * wts.first + wts.second;
      int boundaries = 10 * wts.first;
      Outcome out = run_experiment(geo, ex, wts.first, wts.second);
      bool expect_flip = boundaries < chain;
      std::printf("  Ws=%d Wt=%d: chain %d, boundaries %d; windowed flip %d, whole flip %d\n", wts.first, wts.second,
                  chain, boundaries, out.windowed_fail, out.whole_fail);
      check(out.all_valid && out.residual_clean, fmt("weights type %d Ws=%d Wt=%d: valid and zero residual syndrome",
                                                     ct, wts.first, wts.second));
      check(out.windowed_fail == expect_flip && out.whole_fail == expect_flip,
            fmt("weights type %d Ws=%d Wt=%d: logical flip %s, as the lighter explanation gives", ct, wts.first,
                wts.second, expect_flip ? "expected" : "not expected"));
    }
  }
  return finish();
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s selftest|invariants|lowweight [cases]|weights|budget [experiments]|accuracy [experiments]\n",
                 argv[0]);
    return 2;
  }
  std::string cmd = argv[1];
  int count = argc > 2 ? std::atoi(argv[2]) : 0;
  auto start = std::chrono::steady_clock::now();
  int rc;
  if (cmd == "selftest")
    rc = cmd_selftest();
  else if (cmd == "invariants")
    rc = cmd_invariants();
  else if (cmd == "lowweight")
    rc = cmd_lowweight(count > 0 ? count : 3000);
  else if (cmd == "weights")
    rc = cmd_weights();
  else if (cmd == "budget")
    rc = cmd_budget(count > 0 ? count : 100);
  else if (cmd == "accuracy")
    rc = cmd_accuracy(count > 0 ? count : 4000);
  else {
    std::fprintf(stderr, "unknown subcommand %s\n", cmd.c_str());
    return 2;
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::fprintf(stderr, "%s took %.1f s\n", cmd.c_str(), seconds);
  return rc;
}

// ============================================================================
// cq_case_search.cpp : random search for directed case files
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "cq_model.h"

using namespace cq;

namespace {

// ----------------------------------------------------------------------------
// Seam overflow case
// ----------------------------------------------------------------------------
// Three segments (core 0, seam 0, core 1) at D = 5 and a defect limit of 32.
// A_0 and A_1 stay at or under the limit, and B_0 reads its seam's detectors
// plus the artificial defects of both A windows, MAX_DEFECTS + 1 in all.
constexpr int kDistance = 5;
constexpr int kLimit = 32;
constexpr int kSegments = 3;
constexpr int kFlipsMost = 40;

struct Flip {
  bool data;
  int round, index;
};

struct Candidate {
  std::vector<Flip> flips;
  int ws = 2, wt = 2;
  int seam_detectors = 0, art_below_free = 0, art_above_free = 0;
  int a0_defects = 0, a1_defects = 0;
};

struct Found {
  bool hit = false;
  Candidate best;
};

NoisyExperiment build(const Geometry& geo, const Candidate& candidate) {
  int rounds = kSegments * geo.d;
  std::vector<std::vector<uint8_t>> data(rounds, std::vector<uint8_t>(geo.num_qubits, 0));
  std::vector<std::vector<uint8_t>> meas(rounds, std::vector<uint8_t>(geo.num_stabs, 0));
  for (const Flip& flip : candidate.flips) {
    if (flip.data) {
      data[flip.round][flip.index] ^= 1;
    } else {
      meas[flip.round][flip.index] ^= 1;
    }
  }
  return make_experiment_from_errors(geo, data, meas);
}

// Window of the log by kind and index
const WindowLog* window_of(const std::vector<WindowLog>& log, bool is_b, int k) {
  for (const WindowLog& window : log) {
    if (window.is_b == is_b && window.k == k) return &window;
  }
  return nullptr;
}

// Artificial bits of a vector on seam nodes whose own detector is clear, or -1
// when one of them meets a detector and cancels it
int free_bits(const std::vector<uint8_t>& art, const std::vector<uint8_t>& detectors) {
  int count = 0;
  for (size_t s = 0; s < art.size(); ++s) {
    if (art[s] && detectors[s]) return -1;
    count += art[s];
  }
  return count;
}

// True when B_0 holds exactly one defect past the limit with both A windows
// valid, each of them adding artificial defects on clear seam nodes only
bool evaluate(const Geometry& geo, Candidate& candidate) {
  NoisyExperiment experiment = build(geo, candidate);
  int d = geo.d;
  std::vector<std::vector<uint8_t>> detectors = detectors_of(geo, experiment.beats);
  std::vector<int> per_segment(kSegments, 0);
  for (int r = 0; r < kSegments * d; ++r) {
    per_segment[r / d] += static_cast<int>(std::count(detectors[r].begin(), detectors[r].end(), 1));
  }
  if (per_segment[0] + per_segment[1] > kLimit || per_segment[1] + per_segment[2] > kLimit) return false;
  if (per_segment[1] < kLimit - 3) return false;

  std::vector<WindowLog> log;
  decode_stream(geo, experiment.beats, {{candidate.ws, candidate.wt}}, kLimit, &log);
  const WindowLog* a0 = window_of(log, false, 0);
  const WindowLog* a1 = window_of(log, false, 1);
  const WindowLog* b0 = window_of(log, true, 0);
  if (!a0 || !a1 || !b0) return false;
  if (a0->result.reason || a1->result.reason) return false;
  if (static_cast<int>(b0->defects.size()) != kLimit + 1 || b0->result.reason != R_OVERFLOW) return false;

  candidate.seam_detectors = per_segment[1];
  candidate.art_above_free = free_bits(a0->result.art_above, detectors[d]);
  candidate.art_below_free = free_bits(a1->result.art_below, detectors[2 * d - 1]);
  candidate.a0_defects = static_cast<int>(a0->defects.size());
  candidate.a1_defects = static_cast<int>(a1->defects.size());
  return candidate.seam_detectors <= kLimit && candidate.art_above_free > 0 && candidate.art_below_free > 0;
}

// A dense seam, and time chains that cross from core 0 into the seam and from
// the seam into core 1
Candidate draw(const Geometry& geo, Rng& rng) {
  const int weights[][2] = {{2, 2}, {1, 1}, {4, 1}, {3, 1}, {4, 2}, {2, 1}, {1, 4}};
  int d = geo.d;
  Candidate candidate;
  int w = rng.below(7);
  candidate.ws = weights[w][0];
  candidate.wt = weights[w][1];
  auto flip = [&](bool data, int round, int index) { candidate.flips.push_back({data, round, index}); };

  // Seam pairs and single data faults
  int pairs = 10 + rng.below(8);
  for (int n = 0; n < pairs; ++n) flip(false, d + rng.below(d - 1), rng.below(geo.num_stabs));
  int singles = rng.below(4);
  for (int n = 0; n < singles; ++n) flip(true, d + rng.below(d), rng.below(geo.num_qubits));

  // Chains from the last round of core 0 up, and from the first round of core 1 down
  int up = 1 + rng.below(2);
  for (int n = 0; n < up; ++n) {
    int stab = rng.below(geo.num_stabs);
    int length = 1 + rng.below(d);
    for (int r = d - 1; r < d - 1 + length; ++r) flip(false, r, stab);
  }
  int down = 1 + rng.below(2);
  for (int n = 0; n < down; ++n) {
    int stab = rng.below(geo.num_stabs);
    int length = 1 + rng.below(d);
    for (int r = 2 * d - length; r < 2 * d; ++r) flip(false, r, stab);
  }

  // Two equal flips cancel
  std::vector<Flip>& flips = candidate.flips;
  std::sort(flips.begin(), flips.end(), [](const Flip& a, const Flip& b) {
    if (a.data != b.data) return a.data;
    return a.round != b.round ? a.round < b.round : a.index < b.index;
  });
  std::vector<Flip> kept;
  for (const Flip& flip : flips) {
    bool same = !kept.empty() && kept.back().data == flip.data && kept.back().round == flip.round &&
                kept.back().index == flip.index;
    if (same) {
      kept.pop_back();
    } else {
      kept.push_back(flip);
    }
  }
  flips.swap(kept);
  return candidate;
}

void print_case(const Geometry& geo, const Candidate& candidate, uint64_t seed, long trial) {
  const std::vector<Flip>& flips = candidate.flips;
  std::printf("# ============================================================================\n");
  std::printf("# seam_overflow_d%d.case : seam one defect past a limit of %d\n", geo.d, kLimit);
  std::printf("# ============================================================================\n");
  std::printf("# Generated by dv/model/cq_case_search.cpp (make -C dv/model model-case-search),\n");
  std::printf("# seed %llu, trial %ld. With MAX_DEFECTS = %d, A_0 holds %d defects and A_1\n",
              static_cast<unsigned long long>(seed), trial, kLimit, candidate.a0_defects);
  std::printf("# %d, and both are valid. Seam 0 holds %d detectors, and A_0 and A_1 hand over\n",
              candidate.a1_defects, candidate.seam_detectors);
  std::printf("# %d and %d artificial defects on clear seam nodes, so B_0 loads %d and\n",
              candidate.art_above_free, candidate.art_below_free,
              candidate.seam_detectors + candidate.art_above_free + candidate.art_below_free);
  std::printf("# overflows. At the product limit every window is valid.\n");
  std::printf("d %d\n", geo.d);
  std::printf("rounds %d\n", kSegments * geo.d);
  std::printf("weights %d %d\n", candidate.ws, candidate.wt);
  for (const Flip& flip : flips) {
    std::printf("%s %d %d\n", flip.data ? "data" : "meas", flip.round, flip.index);
  }
}

// Fewest faults over a fixed number of trials
int seam_overflow(uint64_t seed, long trials) {
  Geometry geo(kDistance, 0);
  Rng rng(seed);
  Found found;
  long hits = 0, best_trial = -1;
  for (long trial = 0; trial < trials; ++trial) {
    Candidate candidate = draw(geo, rng);
    if (!evaluate(geo, candidate)) continue;
    ++hits;
    if (!found.hit || candidate.flips.size() < found.best.flips.size()) {
      found.hit = true;
      found.best = candidate;
      best_trial = trial;
    }
  }
  std::fprintf(stderr, "seam_overflow: %ld of %ld trials hit\n", hits, trials);
  if (!found.hit) {
    std::fprintf(stderr, "seam_overflow: no case found\n");
    return 1;
  }
  if (static_cast<int>(found.best.flips.size()) > kFlipsMost) {
    std::fprintf(stderr, "seam_overflow: the best case has %zu faults\n", found.best.flips.size());
    return 1;
  }
  print_case(geo, found.best, seed, best_trial);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string what = argc > 1 ? argv[1] : "";
  uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  long trials = argc > 3 ? std::atol(argv[3]) : 1000000;
  if (what == "seam_overflow") return seam_overflow(seed, trials);
  std::fprintf(stderr, "usage: %s seam_overflow [seed] [trials]\n", argv[0]);
  return 2;
}

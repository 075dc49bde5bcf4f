// ============================================================================
// cq_geometry.cpp : surface-code geometry, noise and detectors
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "cq_model.h"

namespace cq {

namespace {

void fail(const char* what) {
  std::fprintf(stderr, "cq_model: %s\n", what);
  std::abort();
}

}  // namespace

// ----------------------------------------------------------------------------
// Plaquettes and edges
// ----------------------------------------------------------------------------
Geometry::Geometry(int d_in, int check_type_in) : d(d_in), check_type(check_type_in) {
  if (d < 3 || d % 2 == 0) fail("distance must be odd and at least 3");
  if (check_type != 0 && check_type != 1) fail("check type must be 0 or 1");
  num_qubits = d * d;
  frame_beats = (num_qubits + 31) / 32;

  plaquette_.assign((d + 1) * (d + 1), -1);
  for (int i = 0; i <= d; ++i) {
    for (int j = 0; j <= d; ++j) {
      bool bulk = i >= 1 && i <= d - 1 && j >= 1 && j <= d - 1;
      bool member;
      if (check_type == 0) {
        bool side = (j == 0 || j == d) && i >= 1 && i <= d - 1;
        member = (bulk || side) && (i + j) % 2 == 0;
      } else {
        bool side = (i == 0 || i == d) && j >= 1 && j <= d - 1;
        member = (bulk || side) && (i + j) % 2 == 1;
      }
      if (member) {
        plaquette_[i * (d + 1) + j] = static_cast<int>(corner_i_.size());
        corner_i_.push_back(i);
        corner_j_.push_back(j);
      }
    }
  }
  num_stabs = static_cast<int>(corner_i_.size());
  if (num_stabs != (d * d - 1) / 2) fail("stabilizer count is not (D*D-1)/2");

  // Direction offsets: data qubit and neighbour plaquette
  static const int qubit_di[4] = {-1, -1, 0, 0};
  static const int qubit_dj[4] = {-1, 0, -1, 0};
  static const int nbr_di[4] = {-1, -1, 1, 1};
  static const int nbr_dj[4] = {-1, 1, -1, 1};

  nbr_.assign(num_stabs * 4, -1);
  qubit_.assign(num_stabs * 4, -1);
  kind_.assign(num_stabs * 4, EDGE_NONE);
  for (int s = 0; s < num_stabs; ++s) {
    for (int dir = 0; dir < 4; ++dir) {
      int qr = corner_i_[s] + qubit_di[dir];
      int qc = corner_j_[s] + qubit_dj[dir];
      if (qr < 0 || qr >= d || qc < 0 || qc >= d) continue;
      qubit_[s * 4 + dir] = qr * d + qc;
      int other = stab_at(corner_i_[s] + nbr_di[dir], corner_j_[s] + nbr_dj[dir]);
      nbr_[s * 4 + dir] = other;
      kind_[s * 4 + dir] = other >= 0 ? EDGE_NODE : EDGE_BOUNDARY;
    }
  }

  observable_.assign(num_qubits, 0);
  for (int k = 0; k < d; ++k) {
    if (check_type == 0)
      observable_[k] = 1;
    else
      observable_[k * d] = 1;
  }
}

int Geometry::stab_at(int i, int j) const {
  if (i < 0 || i > d || j < 0 || j > d) return -1;
  return plaquette_[i * (d + 1) + j];
}

EdgeKind Geometry::kind(int stab, int dir) const {
  if (dir < 0 || dir > 3) return EDGE_NONE;
  return static_cast<EdgeKind>(kind_[stab * 4 + dir]);
}

int Geometry::nbr(int stab, int dir) const { return (dir < 0 || dir > 3) ? -1 : nbr_[stab * 4 + dir]; }

int Geometry::qubit(int stab, int dir) const { return (dir < 0 || dir > 3) ? -1 : qubit_[stab * 4 + dir]; }

bool Geometry::observable(int q) const { return observable_[q] != 0; }

std::vector<int> Geometry::stab_qubits(int stab) const {
  std::vector<int> out;
  for (int dir = 0; dir < 4; ++dir)
    if (qubit_[stab * 4 + dir] >= 0) out.push_back(qubit_[stab * 4 + dir]);
  std::sort(out.begin(), out.end());
  return out;
}

std::vector<uint8_t> Geometry::syndrome(const std::vector<uint8_t>& qubit_errors) const {
  std::vector<uint8_t> out(num_stabs, 0);
  for (int s = 0; s < num_stabs; ++s)
    for (int dir = 0; dir < 4; ++dir) {
      int q = qubit_[s * 4 + dir];
      if (q >= 0 && qubit_errors[q]) out[s] ^= 1;
    }
  return out;
}

int Geometry::boundary_edges() const {
  int count = 0;
  for (int s = 0; s < num_stabs; ++s)
    for (int dir = 0; dir < 4; ++dir)
      if (kind_[s * 4 + dir] == EDGE_BOUNDARY) ++count;
  return count;
}

bool Geometry::logical_parity(const std::vector<uint8_t>& qubit_bits) const {
  bool parity = false;
  for (int q = 0; q < num_qubits; ++q)
    if (qubit_bits[q] && observable_[q]) parity = !parity;
  return parity;
}

// ----------------------------------------------------------------------------
// Generator
// ----------------------------------------------------------------------------
uint64_t Rng::next() {
  uint64_t z = (state_ += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

double Rng::uniform() { return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0); }

int Rng::below(int n) { return static_cast<int>(next() % static_cast<uint64_t>(n)); }

// ----------------------------------------------------------------------------
// Experiments
// ----------------------------------------------------------------------------
std::vector<uint8_t> NoisyExperiment::total_data_error() const {
  std::vector<uint8_t> total;
  for (const auto& round : data_flips) {
    if (total.empty()) total.assign(round.size(), 0);
    for (size_t q = 0; q < round.size(); ++q) total[q] ^= round[q];
  }
  return total;
}

NoisyExperiment make_experiment_from_errors(const Geometry& geo,
                                            const std::vector<std::vector<uint8_t>>& data_flips,
                                            const std::vector<std::vector<uint8_t>>& meas_flips) {
  if (data_flips.empty() || data_flips.size() != meas_flips.size()) fail("error lists need one entry per round");
  NoisyExperiment exp;
  exp.data_flips = data_flips;
  exp.meas_flips = meas_flips;
  size_t rounds = data_flips.size();
  for (size_t s = 0; s < static_cast<size_t>(geo.num_stabs); ++s) exp.meas_flips.back()[s] = 0;

  std::vector<uint8_t> data(geo.num_qubits, 0);
  for (size_t t = 0; t < rounds; ++t) {
    if (static_cast<int>(data_flips[t].size()) != geo.num_qubits ||
        static_cast<int>(meas_flips[t].size()) != geo.num_stabs)
      fail("error list has the wrong width");
    for (int q = 0; q < geo.num_qubits; ++q) data[q] ^= data_flips[t][q];
    SynBeat beat;
    beat.outcome = geo.syndrome(data);
    for (int s = 0; s < geo.num_stabs; ++s) beat.outcome[s] ^= exp.meas_flips[t][s];
    beat.tuser = beat.tlast = (t + 1 == rounds);
    exp.beats.push_back(beat);
  }
  return exp;
}

NoisyExperiment make_noisy_experiment(const Geometry& geo, int rounds, double p, double q, uint64_t seed) {
  if (rounds < 1) fail("an experiment needs at least one round");
  Rng rng(seed);
  std::vector<std::vector<uint8_t>> data(rounds, std::vector<uint8_t>(geo.num_qubits, 0));
  std::vector<std::vector<uint8_t>> meas(rounds, std::vector<uint8_t>(geo.num_stabs, 0));
  for (int t = 0; t < rounds; ++t) {
    for (int k = 0; k < geo.num_qubits; ++k) data[t][k] = rng.chance(p);
    if (t + 1 < rounds)
      for (int s = 0; s < geo.num_stabs; ++s) meas[t][s] = rng.chance(q);
  }
  return make_experiment_from_errors(geo, data, meas);
}

std::vector<std::vector<uint8_t>> detectors_of(const Geometry& geo, const std::vector<SynBeat>& beats) {
  std::vector<std::vector<uint8_t>> det(beats.size(), std::vector<uint8_t>(geo.num_stabs, 0));
  for (size_t t = 0; t < beats.size(); ++t) {
    if (static_cast<int>(beats[t].outcome.size()) != geo.num_stabs) fail("syndrome beat has the wrong width");
    for (int s = 0; s < geo.num_stabs; ++s)
      det[t][s] = (beats[t].outcome[s] ^ (t > 0 ? beats[t - 1].outcome[s] : 0)) & 1;
  }
  return det;
}

}  // namespace cq

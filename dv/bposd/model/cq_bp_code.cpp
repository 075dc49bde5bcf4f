// ============================================================================
// cq_bp_code.cpp : build sizes, wiring, logical operators and noise
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>

#include "cq_bp_model.h"

namespace cqbp {

// ----------------------------------------------------------------------------
// Build
// ----------------------------------------------------------------------------
int Build::fixed_cycles() const {
  return (W + 4) + 1 + (W + E_MAX + 16) + (2 * K_MAX + 8) + (K_MAX + 8) + (F() + 9);
}

int Build::I_MAX() const {
  int fit = (kBudget - fixed_cycles()) / (W + 8);
  return std::min(63, fit);
}

Build default_build(int code, int check_type) {
  Build b;
  b.code       = code;
  b.check_type = check_type;
  b.W          = code == 0 ? 12 : 6;
  b.C          = code == 0 ? 6 : 3;
  b.K_MAX      = code == 0 ? 128 : 64;
  b.R_MAX      = code == 0 ? 256 : 128;
  b.E_MAX      = 2 * b.K_MAX;
  return b;
}

// ----------------------------------------------------------------------------
// Wiring
// ----------------------------------------------------------------------------
namespace {

// A = x^3 + y + y^2, B = y^3 + x + x^2, terms as (x power, y power)
const int kMonoA[3][2] = {{3, 0}, {0, 1}, {0, 2}};
const int kMonoB[3][2] = {{0, 3}, {1, 0}, {2, 0}};

int shift(const Build& b, int element, const int mono[2], int sign) {
  int l = b.l(), m = b.m();
  int i = element / m, j = element % m;
  i = ((i + sign * mono[0]) % l + l) % l;
  j = ((j + sign * mono[1]) % m + m) % m;
  return i * m + j;
}

int wire(const Build& b, int check_type, int check, int position) {
  int term = position % 3;
  bool right = position >= 3;
  if (check_type == 1) {
    const int* mono = right ? kMonoB[term] : kMonoA[term];
    return (right ? b.M() : 0) + shift(b, check, mono, +1);
  }
  const int* mono = right ? kMonoA[term] : kMonoB[term];
  return (right ? b.M() : 0) + shift(b, check, mono, -1);
}

using Bits = std::vector<uint8_t>;

// Reduced basis for independence tests, one vector per pivot column
struct Span {
  std::vector<Bits> rows;
  std::vector<int> pivots;

  bool insert(Bits v) {
    for (size_t r = 0; r < rows.size(); ++r)
      if (v[pivots[r]])
        for (size_t x = 0; x < v.size(); ++x) v[x] ^= rows[r][x];
    auto it = std::find(v.begin(), v.end(), 1);
    if (it == v.end()) return false;
    rows.push_back(v);
    pivots.push_back(int(it - v.begin()));
    return true;
  }
};

}  // namespace

std::vector<std::vector<uint8_t>> check_matrix(const Build& b, int check_type) {
  std::vector<Bits> h(b.M(), Bits(b.N(), 0));
  for (int c = 0; c < b.M(); ++c)
    for (int e = 0; e < 6; ++e) h[c][wire(b, check_type, c, e)] ^= 1;
  return h;
}

// ----------------------------------------------------------------------------
// Logical operators
// ----------------------------------------------------------------------------
std::vector<std::vector<uint8_t>> compute_logicals(const Build& b) {
  int n = b.N();
  std::vector<Bits> h = check_matrix(b, 1 - b.check_type);

  // reduced row echelon form of the other type's matrix
  std::vector<int> pivot_col;
  size_t rank = 0;
  for (int col = 0; col < n && rank < h.size(); ++col) {
    size_t sel = rank;
    while (sel < h.size() && !h[sel][col]) ++sel;
    if (sel == h.size()) continue;
    std::swap(h[rank], h[sel]);
    for (size_t r = 0; r < h.size(); ++r)
      if (r != rank && h[r][col])
        for (int x = 0; x < n; ++x) h[r][x] ^= h[rank][x];
    pivot_col.push_back(col);
    ++rank;
  }

  // kernel basis, one vector per free column, then the independent ones
  Span span;
  for (const Bits& row : check_matrix(b, b.check_type)) span.insert(row);
  std::vector<Bits> kept;
  for (int f = 0; f < n && int(kept.size()) < kLogicals; ++f) {
    if (std::find(pivot_col.begin(), pivot_col.end(), f) != pivot_col.end()) continue;
    Bits v(n, 0);
    v[f] = 1;
    for (size_t r = 0; r < rank; ++r) v[pivot_col[r]] = h[r][f];
    if (span.insert(v)) kept.push_back(v);
  }
  return kept;
}

// ----------------------------------------------------------------------------
// Generated table reader
// ----------------------------------------------------------------------------
// The table is a function with one branch per build, opened by a line holding
// "CODE == c && CHECK_TYPE == t", and one case line per row,
// "i: bp_logical = WIDTH'hDIGITS;". Bits past the build's last qubit must be
// zero.
namespace {

bool parse_hex(const std::string& digits, int width, int n, Bits& out) {
  out.assign(n, 0);
  int bit = 0;
  for (size_t i = digits.size(); i-- > 0;) {
    char ch = char(std::tolower(static_cast<unsigned char>(digits[i])));
    if (ch == '_') continue;
    int value;
    if (ch >= '0' && ch <= '9') value = ch - '0';
    else if (ch >= 'a' && ch <= 'f') value = ch - 'a' + 10;
    else return false;
    for (int k = 0; k < 4; ++k, ++bit) {
      int v = (value >> k) & 1;
      if (bit >= width || bit >= n) {
        if (v) return false;
      } else {
        out[bit] = uint8_t(v);
      }
    }
  }
  return true;
}

}  // namespace

bool read_logicals_vh(const char* path, int code, int check_type, std::vector<std::vector<uint8_t>>& rows,
                      std::vector<char>* error) {
  auto fail = [&](const std::string& why) {
    if (error) error->assign(why.begin(), why.end()), error->push_back(0);
    return false;
  };
  std::ifstream in(path);
  if (!in) return fail(std::string("cannot open ") + path);
  int n = default_build(code, check_type).N();

  rows.assign(kLogicals, Bits());
  std::string line;
  int line_no = 0, found = 0;
  bool inside = false;
  while (std::getline(in, line)) {
    ++line_no;
    int c, t;
    size_t at = line.find("CODE ==");
    if (at != std::string::npos) {
      if (std::sscanf(line.c_str() + at, "CODE == %d && CHECK_TYPE == %d", &c, &t) != 2)
        return fail("line " + std::to_string(line_no) + " does not parse");
      inside = c == code && t == check_type;
      continue;
    }
    if (!inside || line.find("bp_logical =") == std::string::npos || line.find("default") != std::string::npos)
      continue;
    int index, width;
    char digits[256];
    if (std::sscanf(line.c_str(), " %d: bp_logical = %d'h%255[0-9a-fA-F_];", &index, &width, digits) != 3 ||
        index < 0 || index >= kLogicals || !rows[index].empty() || !parse_hex(digits, width, n, rows[index]))
      return fail("line " + std::to_string(line_no) + " does not parse");
    ++found;
  }
  if (found != kLogicals) return fail("found " + std::to_string(found) + " rows for the build, expected 12");
  return true;
}

// ----------------------------------------------------------------------------
// Model: code tables
// ----------------------------------------------------------------------------
Model::Model(const Build& b) : build_(b) {
  int m = b.M(), n = b.N();
  edge_qubit_.assign(m * 6, -1);
  qubit_check_.assign(n * 3, -1);
  for (int c = 0; c < m; ++c)
    for (int e = 0; e < 6; ++e) {
      int q = wire(b, b.check_type, c, e);
      edge_qubit_[c * 6 + e] = q;
      if ((q >= m) == (e >= 3)) qubit_check_[q * 3 + e % 3] = c;
    }
  logicals_ = compute_logicals(b);
}

int Model::edge_qubit(int check, int position) const { return edge_qubit_[check * 6 + position]; }
int Model::qubit_check(int qubit, int t) const { return qubit_check_[qubit * 3 + t]; }

std::vector<uint8_t> Model::syndrome(const std::vector<uint8_t>& qubit_bits) const {
  Bits s(build_.M(), 0);
  for (int c = 0; c < build_.M(); ++c)
    for (int e = 0; e < 6; ++e) s[c] ^= qubit_bits[edge_qubit(c, e)] & 1;
  return s;
}

unsigned Model::logical_flips(const std::vector<uint8_t>& qubit_bits) const {
  unsigned flips = 0;
  for (size_t i = 0; i < logicals_.size(); ++i) {
    unsigned parity = 0;
    for (int q = 0; q < build_.N(); ++q) parity ^= logicals_[i][q] & qubit_bits[q];
    flips |= (parity & 1u) << i;
  }
  return flips;
}

// ----------------------------------------------------------------------------
// Noise
// ----------------------------------------------------------------------------
uint64_t Rng::next() {
  uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double Rng::uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }

int Rng::below(int n) { return int(next() % uint64_t(n)); }

Experiment make_experiment_from_errors(const Build& b, const std::vector<std::vector<uint8_t>>& data_flips,
                                       const std::vector<std::vector<uint8_t>>& meas_flips) {
  Model model(b);
  Experiment x;
  x.build = b;
  x.data_flips = data_flips;
  x.meas_flips = meas_flips;
  int rounds = int(data_flips.size());
  x.data_error_total.assign(b.N(), 0);
  for (int t = 0; t < rounds; ++t) {
    for (int q = 0; q < b.N(); ++q) x.data_error_total[q] ^= data_flips[t][q] & 1;
    Round r;
    r.raw = model.syndrome(x.data_error_total);
    if (t + 1 < rounds)
      for (int c = 0; c < b.M(); ++c) r.raw[c] ^= meas_flips[t][c] & 1;
    else
      x.meas_flips[t].assign(b.M(), 0);
    r.tuser = r.tlast = (t + 1 == rounds);
    x.rounds.push_back(r);
  }
  return x;
}

Experiment make_experiment(const Build& b, int rounds, double p, double q, uint64_t seed) {
  Rng rng(seed);
  std::vector<Bits> data(rounds, Bits(b.N(), 0)), meas(rounds, Bits(b.M(), 0));
  for (int t = 0; t < rounds; ++t) {
    for (int k = 0; k < b.N(); ++k) data[t][k] = rng.chance(p);
    if (t + 1 < rounds)
      for (int c = 0; c < b.M(); ++c) meas[t][c] = rng.chance(q);
  }
  return make_experiment_from_errors(b, data, meas);
}

std::vector<uint8_t> Experiment::final_syndrome_after(const std::vector<uint8_t>& correction_total) const {
  Model model(build);
  Bits residual(build.N());
  for (int k = 0; k < build.N(); ++k) residual[k] = data_error_total[k] ^ correction_total[k];
  return model.syndrome(residual);
}

unsigned Experiment::logical_flips_after(const std::vector<uint8_t>& correction_total) const {
  Model model(build);
  Bits residual(build.N());
  for (int k = 0; k < build.N(); ++k) residual[k] = data_error_total[k] ^ correction_total[k];
  return model.logical_flips(residual);
}

}  // namespace cqbp

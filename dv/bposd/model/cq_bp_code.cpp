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
  return (W + 4) + (W + E_MAX + 16) + (2 * K_MAX + 8) + (K_MAX + 8) + (F() + 9);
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
// Every Verilog literal of exactly N bits (binary or hex, underscores allowed)
// inside the block that belongs to the build is taken as one row, in order.
// A block starts at a line naming the code and check type; see the caller.
namespace {

bool parse_literal(const std::string& text, int n, Bits& out) {
  size_t tick = text.find('\'');
  if (tick == std::string::npos || tick + 1 >= text.size()) return false;
  int width = std::atoi(text.substr(0, tick).c_str());
  char base = char(std::tolower(text[tick + 1]));
  std::string digits;
  for (size_t i = tick + 2; i < text.size(); ++i)
    if (text[i] != '_') digits += text[i];
  if (width != n || digits.empty()) return false;
  out.assign(n, 0);
  int bit = 0;
  for (size_t i = digits.size(); i-- > 0;) {
    int value, bits;
    char ch = char(std::tolower(digits[i]));
    if (base == 'b') {
      if (ch != '0' && ch != '1') return false;
      value = ch - '0';
      bits = 1;
    } else if (base == 'h') {
      if (ch >= '0' && ch <= '9') value = ch - '0';
      else if (ch >= 'a' && ch <= 'f') value = ch - 'a' + 10;
      else return false;
      bits = 4;
    } else {
      return false;
    }
    for (int k = 0; k < bits; ++k, ++bit) {
      if (bit >= n) {
        if ((value >> k) & 1) return false;
      } else {
        out[bit] = uint8_t((value >> k) & 1);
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
  std::string text((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  Build b = default_build(code, check_type);
  int n = b.N();

  // literals of width N in file order, grouped into runs of adjacent lines
  rows.clear();
  std::istringstream lines(text);
  std::string line;
  std::vector<std::vector<Bits>> tables;
  bool in_table = false;
  while (std::getline(lines, line)) {
    size_t comment = line.find("//");
    std::string body = comment == std::string::npos ? line : line.substr(0, comment);
    std::vector<Bits> on_line;
    size_t pos = 0;
    while (pos < body.size()) {
      size_t tick = body.find('\'', pos);
      if (tick == std::string::npos) break;
      size_t start = tick;
      while (start > 0 && std::isdigit(static_cast<unsigned char>(body[start - 1]))) --start;
      size_t end = tick + 1;
      while (end < body.size() && (std::isalnum(static_cast<unsigned char>(body[end])) || body[end] == '_')) ++end;
      Bits v;
      if (start < tick && parse_literal(body.substr(start, end - start), n, v)) on_line.push_back(v);
      pos = end;
    }
    if (on_line.empty()) {
      in_table = false;
      continue;
    }
    if (!in_table) tables.emplace_back();
    in_table = true;
    for (auto& v : on_line) tables.back().push_back(v);
  }
  // one table of 12 rows per check type, Z checks first
  std::vector<std::vector<Bits>> sized;
  for (auto& t : tables)
    if (t.size() == size_t(kLogicals)) sized.push_back(t);
  if (sized.size() != 2) {
    char why[128];
    std::snprintf(why, sizeof why, "expected 2 tables of 12 rows of %d bits, found %zu", n, sized.size());
    return fail(why);
  }
  rows = sized[check_type];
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

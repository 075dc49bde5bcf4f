// ============================================================================
// cq_bp_model.h : transaction-level reference model of the BP+OSD decoder
// ============================================================================
#ifndef CQ_BP_MODEL_H
#define CQ_BP_MODEL_H

#include <cstdint>
#include <functional>
#include <vector>

namespace cqbp {

// ----------------------------------------------------------------------------
// Field encodings
// ----------------------------------------------------------------------------
enum Reason {
  REASON_UNCONVERGED  = 1u << 0,
  REASON_INCONSISTENT = 1u << 1,
  REASON_K_LIMIT      = 1u << 2,
  REASON_ROW_LIMIT    = 1u << 3,
  REASON_PROTOCOL     = 1u << 4,
};

enum Stop { STOP_EXHAUSTED = 0, STOP_K = 1, STOP_E = 2 };

enum StatusField {
  ST_FLIPS_LO   = 0,
  ST_VALID      = 12,
  ST_LAST       = 13,
  ST_CONVERGED  = 14,
  ST_OSD_RAN    = 15,
  ST_REASON_LO  = 16,
  ST_ITER_LO    = 21,
  ST_SEGMENT_LO = 27,
};

constexpr int kLogicals = 12;
constexpr int kBudget   = 1400;

// ----------------------------------------------------------------------------
// Build
// ----------------------------------------------------------------------------
struct Build {
  int code, check_type, W, C, K_MAX, R_MAX, E_MAX;

  int l() const { return code == 0 ? 12 : 6; }
  int m() const { return 6; }
  int M() const { return l() * m(); }
  int N() const { return 2 * M(); }
  int V() const { return N() + M(); }
  int F() const { return (N() + 31) / 32; }
  int ring() const { return W + 2 * C; }
  int fixed_cycles() const;  // load, order, eliminate, solution and commit bounds
  int I_MAX() const;         // min(63, floor((1400 - fixed) / (W + 8)))
};

Build default_build(int code, int check_type);

// ----------------------------------------------------------------------------
// Settings sampled at a window start
// ----------------------------------------------------------------------------
// A limit of 0 stands for the build's I_MAX, the register's reset value.
struct Settings {
  int llr_data = 18;
  int llr_meas = 18;
  int limit    = 0;
  int scale    = 2;
  bool osd     = true;
};

// ----------------------------------------------------------------------------
// Input rounds
// ----------------------------------------------------------------------------
struct Round {
  std::vector<uint8_t> raw;  // M bits
  bool tuser = false, tlast = false;
};

// ----------------------------------------------------------------------------
// Unit results
// ----------------------------------------------------------------------------
// Vectors over window variables hold W*V entries, index v = u*V + j. Entries of
// variables outside the window (rounds at and past R, m(R-1, c) of a final
// window) are zero.
struct BpResult {
  int iterations = 0;
  bool converged = false;
  std::vector<int8_t> posteriors;   // W*V, last iteration run
  std::vector<uint8_t> decisions;   // W*V, x(v) = P(v) < 0
};

struct OsdResult {
  int candidates = 0;
  int rows = 0;
  int examined = 0;
  int stop = STOP_EXHAUSTED;
  bool uncovered = false;
  bool consistent = false;             // false when uncovered (no elimination)
  unsigned reason = 0;                 // REASON_INCONSISTENT, REASON_K_LIMIT, REASON_ROW_LIMIT or 0
  std::vector<int> candidate_vars;     // variable of each candidate, in candidate order
  std::vector<int> candidate_rows;     // rows of each candidate, 3 per candidate, -1 for none
  std::vector<int> pivot_row;          // per candidate, -1 for no pivot; empty when uncovered
  std::vector<int> solution_columns;   // candidates set in the solution, ascending
  std::vector<uint8_t> solution;       // W*V, all zero unless consistent
};

// One window. `window` is k within its experiment and `sequence` counts the
// windows of the whole decode_experiment call (the index handed to the
// settings function).
struct WindowResult {
  int sequence = 0;
  int experiment = 0;
  int window = 0;
  int first_round = 0;              // kC
  int rounds = 0;                   // R
  bool final = false;
  Settings settings;                // as sampled, limit resolved
  int iterations = 0;
  bool converged = false;
  bool osd_ran = false;
  unsigned reasons = 0;             // 5 bits, Reason order
  int candidates = 0, rows_used = 0, examined = 0, stop_reason = STOP_EXHAUSTED;
  bool uncovered = false, consistent = false;
  std::vector<uint8_t> correction;  // W*V, whole window, the committed source
  std::vector<uint8_t> frame;       // N, as sent (zero when invalid)
  unsigned flips = 0;               // 12 bits, as sent (zero when invalid)
  std::vector<uint8_t> carry;       // M, handed to the next window (zero after a final window)
  std::vector<uint32_t> beats;      // F data words, then the status word
  std::vector<uint8_t> delta;       // W*M, carry applied, zero past R
  std::vector<int8_t> posteriors;   // W*V, BP's last iteration

  bool valid() const { return reasons == 0; }
  int segment() const { return window & 31; }
  uint32_t status() const { return beats.empty() ? 0 : beats.back(); }
};

// Whole-experiment reference decoder outcome
struct ReferenceResult {
  int iterations = 0;
  bool converged = false;
  bool osd_ran = false;
  bool consistent = false;
  int rank = 0;
  std::vector<uint8_t> frame;       // N, XOR of the data correction over every round
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
class Model {
 public:
  explicit Model(const Build&);

  const Build& build() const { return build_; }

  // Rounds may hold several experiments back to back, each closed by a beat
  // with tuser or tlast set. A trailing experiment without its closing beat
  // yields only the windows whose last round has arrived.
  std::vector<WindowResult> decode_experiment(const std::vector<Round>& rounds,
                                              const std::function<Settings(int sequence)>& settings) const;
  std::vector<WindowResult> decode_experiment(const std::vector<Round>& rounds, const Settings& = Settings()) const;

  // One window. delta holds at least rounds*M detector bits (carry applied).
  BpResult run_bp(const std::vector<uint8_t>& delta, int rounds, bool final, const Settings&) const;
  OsdResult run_osd(const std::vector<int8_t>& posteriors, const std::vector<uint8_t>& delta,
                    int rounds, bool final) const;

  // One experiment (rounds up to and including its closing beat) as a single
  // final window with no carry, then OSD-0 over every variable in ascending
  // (P, v) order without limits when BP does not converge and osd is set.
  ReferenceResult decode_reference(const std::vector<Round>& rounds, const Settings& = Settings()) const;

  // Code
  const std::vector<std::vector<uint8_t>>& logicals() const { return logicals_; }  // 12 rows of N bits
  int edge_qubit(int check, int position) const;  // position 0..5
  int qubit_check(int qubit, int t) const;        // t 0..2
  int qubit_edge(int qubit, int t) const { return 3 * (qubit >= build_.M()) + t; }
  std::vector<uint8_t> syndrome(const std::vector<uint8_t>& qubit_bits) const;  // M
  unsigned logical_flips(const std::vector<uint8_t>& qubit_bits) const;          // 12 bits

  // Window variables
  bool in_window(int v, int rounds, bool final) const;
  int bin(int posterior) const;
  std::vector<int> variable_detectors(int v, int rounds, bool final) const;  // ascending

  // Frame beats of one segment
  std::vector<uint32_t> beats(const std::vector<uint8_t>& frame, uint32_t status) const;
  static uint32_t status_word(unsigned flips, bool last, bool converged, bool osd_ran,
                              unsigned reasons, int iterations, int segment);

 private:
  int resolve_limit(int limit) const;
  BpResult bp(const std::vector<uint8_t>& delta, int rounds, bool final, const Settings&, int slots) const;
  OsdResult osd(const std::vector<int8_t>& posteriors, const std::vector<uint8_t>& delta, int rounds,
                bool final, int slots, int k_max, int r_max, int e_max) const;

  Build build_;
  std::vector<int> edge_qubit_;   // [check*6 + position]
  std::vector<int> qubit_check_;  // [qubit*3 + t]
  std::vector<std::vector<uint8_t>> logicals_;
};

// ----------------------------------------------------------------------------
// Logical operators, section 2.3 of the specification
// ----------------------------------------------------------------------------
std::vector<std::vector<uint8_t>> compute_logicals(const Build&);
std::vector<std::vector<uint8_t>> check_matrix(const Build&, int check_type);  // M rows of N bits

// Parses rtl/cq_bp_logicals.vh for one build; false when the file or the
// build's table is missing or a line does not parse.
bool read_logicals_vh(const char* path, int code, int check_type,
                      std::vector<std::vector<uint8_t>>& rows, std::vector<char>* error = nullptr);

// ----------------------------------------------------------------------------
// Noise
// ----------------------------------------------------------------------------
// splitmix64. uniform() takes the top 53 bits, and chance(p) is uniform() < p.
class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next();
  double uniform();
  bool chance(double p) { return uniform() < p; }
  int below(int n);

 private:
  uint64_t state_;
};

// Phenomenological noise. Before each round t = 0 .. T every data qubit flips
// with probability p. Each outcome of rounds 0 .. T-1 is wrong with
// probability q, and round T is perfect with tuser = tlast = 1. Qubits are
// drawn before checks, in ascending order, from one Rng seeded with seed.
struct Experiment {
  Build build;
  std::vector<Round> rounds;                      // T + 1 rounds
  std::vector<std::vector<uint8_t>> data_flips;   // [t][q]
  std::vector<std::vector<uint8_t>> meas_flips;   // [t][c], zero at T
  std::vector<uint8_t> data_error_total;          // N bits, XOR of data_flips
  std::vector<uint8_t> final_syndrome_after(const std::vector<uint8_t>& correction_total) const;  // M
  unsigned logical_flips_after(const std::vector<uint8_t>& correction_total) const;              // 12 bits
};

Experiment make_experiment(const Build&, int rounds, double p, double q, uint64_t seed);
Experiment make_experiment_from_errors(const Build&, const std::vector<std::vector<uint8_t>>& data_flips,
                                       const std::vector<std::vector<uint8_t>>& meas_flips);

// XOR of the frames of one experiment's windows
std::vector<uint8_t> total_frame(const Build&, const std::vector<WindowResult>& windows, int experiment = 0);

}  // namespace cqbp

#endif

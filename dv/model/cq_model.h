// ============================================================================
// cq_model.h : transaction-level reference model of the decoder
// ============================================================================
#ifndef CQ_MODEL_H
#define CQ_MODEL_H

#include <cstdint>
#include <utility>
#include <vector>

namespace cq {

// ----------------------------------------------------------------------------
// Codes
// ----------------------------------------------------------------------------
enum Dir { NW = 0, NE = 1, SW = 2, SE = 3, PREV = 4, NEXT = 5 };
enum EdgeKind { EDGE_NONE = 0, EDGE_NODE = 1, EDGE_BOUNDARY = 2 };
enum ReasonBit { R_OVERFLOW = 1, R_BANK = 2, R_PROTOCOL = 4, R_INTERNAL = 8, R_NEIGHBOUR = 16 };

// ----------------------------------------------------------------------------
// Geometry
// ----------------------------------------------------------------------------
struct Geometry {
  Geometry(int d, int check_type);  // check_type 0 = Z checks, 1 = X checks
  int d, check_type, num_stabs, num_qubits, frame_beats;
  EdgeKind kind(int stab, int dir) const;  // dir 0..3
  int nbr(int stab, int dir) const;        // neighbour stabilizer, -1 for boundary or none
  int qubit(int stab, int dir) const;      // data qubit of the edge, -1 for none
  bool observable(int qubit) const;
  std::vector<int> stab_qubits(int stab) const;
  std::vector<uint8_t> syndrome(const std::vector<uint8_t>& qubit_errors) const;  // one entry per stab

  // Additions
  int corner_i(int stab) const { return corner_i_[stab]; }
  int corner_j(int stab) const { return corner_j_[stab]; }
  int stab_at(int i, int j) const;  // -1 when (i, j) is not a stabilizer of the decoded type
  int boundary_edges() const;       // spatial boundary edges per round
  bool logical_parity(const std::vector<uint8_t>& qubit_bits) const;

 private:
  std::vector<int> corner_i_, corner_j_, plaquette_;
  std::vector<int> nbr_, qubit_;
  std::vector<uint8_t> kind_, observable_;
};

// ----------------------------------------------------------------------------
// Syndrome stream and noise
// ----------------------------------------------------------------------------
struct SynBeat {
  std::vector<uint8_t> outcome;  // num_stabs raw bits
  bool tuser = false, tlast = false;
};

struct NoisyExperiment {
  std::vector<SynBeat> beats;                    // raw rounds, the final beat has tuser = tlast = 1
  std::vector<std::vector<uint8_t>> data_flips;  // [round][qubit], applied before that round
  std::vector<std::vector<uint8_t>> meas_flips;  // [round][stab], always zero in the final round
  std::vector<uint8_t> total_data_error() const; // XOR over rounds, num_qubits entries
};

NoisyExperiment make_noisy_experiment(const Geometry&, int rounds, double p, double q, uint64_t seed);
NoisyExperiment make_experiment_from_errors(const Geometry&,
                                            const std::vector<std::vector<uint8_t>>& data_flips,
                                            const std::vector<std::vector<uint8_t>>& meas_flips);

// Detectors [round][stab] of one experiment, round 0 against an all-zero round.
std::vector<std::vector<uint8_t>> detectors_of(const Geometry&, const std::vector<SynBeat>& beats_of_one_experiment);

// Seeded generator (splitmix64), shared by the model tests and the testbench.
class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next();
  double uniform();             // [0, 1)
  int below(int n);             // 0 .. n-1
  bool chance(double p) { return uniform() < p; }

 private:
  uint64_t state_;
};

// ----------------------------------------------------------------------------
// One window
// ----------------------------------------------------------------------------
struct WindowDesc {  // same meaning as the RTL descriptor (specification 7.3)
  bool is_b = false;
  int rounds = 0;
  bool open_below = false, open_above = false;
  int core_first = 0, core_last = 0;
  int ws = 2, wt = 2;
  uint8_t reason_in = 0;
};

struct Defect { int round, stab; };  // round in window

// Defects are those loaded: none when reason_in is set, all of them on overflow.
// A frontier visit is one node of an odd cluster with an edge not fully grown, per growth round.
struct WindowCounts {
  int defects = 0, growth_rounds = 0, frontier_visits = 0, newly_full = 0, cluster_nodes = 0;
};

// An edge named by one of its nodes and the direction from it (round in window).
struct EdgeRef { int round, stab, dir; };

struct WindowResult {
  std::vector<uint8_t> frame;                 // num_qubits, zero when invalid
  bool flip = false;
  std::vector<uint8_t> art_below, art_above;  // num_stabs, zero when invalid or for B windows
  uint8_t reason = 0;                         // ReasonBit mask
  WindowCounts counts;

  // Additions
  bool decoded = false;                       // false when reason_in or overflow stopped it
  std::vector<EdgeRef> emitted;               // peel output in emission order
  std::vector<EdgeRef> committed;             // emitted edges kept by the ownership filter, none when invalid
};

class Decoder {
 public:
  Decoder(const Geometry&, int max_defects = 1024);
  WindowResult decode_window(const WindowDesc&, const std::vector<Defect>& defects_sorted) const;

 private:
  const Geometry& geo_;
  int max_defects_;
};

// ----------------------------------------------------------------------------
// Whole stream
// ----------------------------------------------------------------------------
struct SegmentOut {
  uint16_t index;
  bool is_seam, last;
  std::vector<uint8_t> frame;
  bool flip;
  uint8_t reason;
  bool valid() const { return reason == 0; }
  std::vector<uint32_t> beats(const Geometry&) const;  // frame_beats data words then the status word

  // Additions
  uint32_t seq = 0;      // segment sequence number, unwrapped (the RTL carries it modulo 2^16)
  int experiment = 0;    // experiment index in the stream
  uint32_t status_word() const;
};

struct WindowLog {
  bool is_b;
  int k;
  uint32_t first_seq;    // sequence number of segment 0 of the window's experiment
  WindowDesc desc;
  std::vector<Defect> defects;
  WindowResult result;

  // Additions
  uint32_t seq = 0;      // committed segment, first_seq + 2k (A) or 2k + 1 (B)
  int experiment = 0;
  int first_round = 0;   // experiment round of the window's round 0
};

// Decodes a whole stream of accepted beats (several experiments back to back).
// weights[e] = {Ws, Wt} of experiment e (latched at its first round), {2, 2} past the end.
// Returns every segment of every experiment in commit order; log receives every window if not null.
// A trailing experiment without its closing beat yields only the segments whose windows are
// ready (specification 6.2), in order.
std::vector<SegmentOut> decode_stream(const Geometry&, const std::vector<SynBeat>& beats,
                                      const std::vector<std::pair<int, int>>& weights,
                                      int max_defects = 1024, std::vector<WindowLog>* log = nullptr);

// The same decoder on one whole experiment as a single window closed at both ends; returns the
// total correction (all zero if the window is invalid).
std::vector<uint8_t> decode_whole(const Geometry&, const std::vector<SynBeat>& beats_of_one_experiment,
                                  int ws, int wt, int max_defects_whole);
WindowResult decode_whole_result(const Geometry&, const std::vector<SynBeat>& beats_of_one_experiment,
                                 int ws, int wt, int max_defects_whole);

// XOR of the frames of the given segments (one experiment), num_qubits entries.
std::vector<uint8_t> total_correction(const Geometry&, const std::vector<SegmentOut>& segments);

}  // namespace cq

#endif

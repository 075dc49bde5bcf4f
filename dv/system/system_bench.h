// ============================================================================
// system_bench.h : system testbench of the sequencer and both decoders
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "cq_model.h"
#include "cq_seq_model.h"
#include "verilated.h"

#ifdef CQ_SYSTEM_SEQ_RTL
#include "Vcq_system_top.h"
using SystemTop = Vcq_system_top;
#else
#include "Vcq_system_pair.h"
using SystemTop = Vcq_system_pair;
#endif

// ----------------------------------------------------------------------------
// Sizes at D = 17
// ----------------------------------------------------------------------------
constexpr int kD          = 17;
constexpr int kStabs      = (kD * kD - 1) / 2;
constexpr int kData       = kD * kD;
constexpr int kAncillas   = 2 * kStabs;
constexpr int kFeedlines  = 80;
constexpr int kFeedSlots  = 8;
constexpr int kFrameWords = (kData + 31) / 32;
constexpr int kQidX       = kData;
constexpr int kQidZ       = kData + kStabs;
constexpr int kPeriod     = 400;
constexpr int kEventSlack = 6;  // cycles a counter, ERRORS bit or irq may follow its event

// Check types, also the index of every per-decoder array
constexpr int kTypeZ = 0;
constexpr int kTypeX = 1;

using Word = std::array<uint32_t, 5>;  // one round, bit s is stabilizer s

// ----------------------------------------------------------------------------
// Run options
// ----------------------------------------------------------------------------
struct Options {
  std::string test;
  uint64_t seed = 1;
  bool seed_given = false;
  double p = -1.0;
  double q = -1.0;
  int rounds = 0;
  bool model = true;      // sequencer model in lockstep (RTL build)
  long watchdog = 0;      // cycles, 0 for the test's own limit
  int verbose = 0;
  uint64_t trace_from = 1, trace_to = 0;  // cycles whose ports are printed
  bool selfcheck = false;  // testbench self-check: corrupt one expected round and one expected frame word
  std::vector<std::string> args;
};

// ----------------------------------------------------------------------------
// Port values of one cycle as the harness sees them
// ----------------------------------------------------------------------------
struct ApbWires {
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
  uint32_t prdata = 0;
  bool pready = false, pslverr = false;
};

// Index 0 is the Z-check decoder and its streams, index 1 the X-check one.
// The frame stream is the sequencer side, after the gate.
struct Wires {
  bool rst_n = false;
  bool cmd_valid = false, cmd_ready = false;
  uint64_t cmd_data = 0;
  bool meas_valid = false, meas_ready = false;
  uint32_t meas_data = 0;
  bool syn_valid[2] = {}, syn_ready[2] = {}, syn_user[2] = {}, syn_last[2] = {};
  Word syn_data[2] = {};
  bool frame_valid[2] = {}, frame_ready[2] = {}, frame_last[2] = {};
  uint32_t frame_data[2] = {};
  bool dec_frame_valid[2] = {}, dec_frame_ready[2] = {};
  bool hold[2] = {};
  bool result_valid = false, result_ready = false;
  uint64_t result_data = 0;
  ApbWires apb[3];  // sequencer, Z-check decoder, X-check decoder
  bool irq[3] = {};
};

enum ApbPort { APB_SEQ = 0, APB_DEC_Z = 1, APB_DEC_X = 2 };

// ----------------------------------------------------------------------------
// APB master
// ----------------------------------------------------------------------------
struct ApbOp {
  bool write = false;
  uint32_t addr = 0, data = 0;
  std::function<void(uint32_t, bool)> done;
};

class ApbMaster {
 public:
  void push(const ApbOp& op) { queue_.push_back(op); }
  bool idle() const { return queue_.empty() && state_ == 0; }
  void reset() { state_ = 0; }
  void drive(ApbWires& wires);
  void observe(const ApbWires& wires);

 private:
  std::deque<ApbOp> queue_;
  int state_ = 0;  // 0 idle, 1 setup, 2 access
};

// ----------------------------------------------------------------------------
// Planned experiment: the fabric's answers and the rounds each decoder must get
// ----------------------------------------------------------------------------
struct Experiment {
  int basis = 0, mode = 0, rounds = 0;              // rounds: syndrome rounds
  std::array<std::vector<Word>, 2> ideal;           // [type][k], closing word last
  std::vector<std::vector<uint8_t>> ancilla;        // [k][i], X ancilla s at s, Z ancilla s at 144 + s
  std::vector<uint8_t> data;                        // final readout
  bool injected = false;                            // logical of the injected error in the basis
  int answered = 0;                                 // syndrome triggers answered
  bool final_answered = false;
  bool abandoned = false;

  // Results the fabric left out: [k][i] as ancilla, and data qubits
  std::vector<std::vector<uint8_t>> missing;
  std::vector<uint8_t> data_missing;
  int incomplete_rounds = 0;
};

// Rounds each decoder must receive when results are missing, by the fill
// rules of the Cunningham-QEC Sequencer Specification, section 5
void refill_expected(Experiment& exp);

Experiment plan_experiment(int basis, int mode, const cq::NoisyExperiment& noise_z,
                           const cq::NoisyExperiment& noise_x, uint64_t seed);
Experiment plan_noisy(int basis, int mode, int rounds, double p, double q, uint64_t seed);

// ----------------------------------------------------------------------------
// Readout fabric
// ----------------------------------------------------------------------------
class Fabric {
 public:
  Fabric();
  std::vector<Experiment>* plan = nullptr;
  int latency_low = 200, latency_high = 800;
  double drop = 0.0;  // chance per readout that one result is left out

  void trigger(int kind, int tag, uint64_t now, cq::Rng& rng);
  void drive(Wires& wires, uint64_t now);
  void observe(const Wires& wires, uint64_t now);
  void abandon();  // the current experiment gets no final trigger
  void set_current(int experiment) { current_ = experiment; }
  void clear() {
    done_.clear();
    readouts_.clear();
    presenting_ = false;
    current_ = 0;
  }
  bool idle() const { return readouts_.empty() && !presenting_; }
  int current() const { return current_; }
  uint64_t beats() const { return beats_; }
  uint64_t stray_triggers() const { return stray_; }
  uint64_t dropped() const { return dropped_; }
  const std::vector<uint64_t>& done_cycles() const { return done_; }  // last beat of each readout, trigger order

  static int feedline_of_ancilla(int i) { return i / kFeedSlots; }  // X 0..17, Z 18..35
  static int feedline_of_data(int q) { return 36 + q / kFeedSlots; }
  static std::array<uint32_t, 3> map_entry(int feedline);

 private:
  struct Readout {
    uint64_t ready = 0;
    int index = 0;
    std::deque<uint32_t> beats;
  };
  int current_ = 0;
  std::deque<Readout> readouts_;
  bool presenting_ = false;
  uint32_t beat_ = 0;
  int beat_readout_ = -1;  // index of the readout whose last beat is presented, else -1
  uint64_t beats_ = 0, stray_ = 0, dropped_ = 0;
  std::vector<uint64_t> done_;
};

// ----------------------------------------------------------------------------
// What each decoder received and sent, per experiment
// ----------------------------------------------------------------------------
struct ReceivedRound {
  Word word{};
  bool user = false, last = false;
  uint64_t cycle = 0;
};

struct Segment {
  std::vector<uint32_t> words;  // data words, then the status word
  uint64_t status_cycle = 0;
};

struct DecoderLog {
  std::vector<std::vector<ReceivedRound>> rounds{1};
  std::vector<std::vector<Segment>> segments{1};
  std::vector<uint32_t> partial;
  std::vector<bool> checked;  // frames of the experiment compared
  uint64_t stall_cycles = 0;  // s_syn valid high and ready low
};

struct ResultSeen {
  uint64_t word = 0;
  uint64_t cycle = 0;
};

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const Options& options, uint64_t seed);
  ~Bench();

  // Plan
  std::vector<Experiment> plan;
  Fabric fabric;
  cq::Rng& rng() { return rng_; }
  const cq::Geometry& geometry(int type) const { return type == kTypeZ ? geo_z_ : geo_x_; }

  // Stimulus controls
  bool cmd_ready = true;
  bool result_ready = true;
  bool hold[2] = {false, false};
  uint64_t result_low_from = 0, result_low_until = 0;   // cycles since reset
  uint64_t hold_from[2] = {0, 0}, hold_until[2] = {0, 0};

  // Cycle
  void reset(int cycles);
  void restart(int cycles);  // shared reset in mid-traffic, monitors cleared
  void step();
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  uint64_t now() const { return since_reset_; }

  // Registers
  void write(int port, uint32_t addr, uint32_t data);
  void read(int port, uint32_t addr, uint32_t* value);
  bool settle(uint64_t limit = 100000);
  void load_map();
  void load_program(const std::vector<uint64_t>& words, uint32_t base);
  void start_run(uint32_t start_pc);
  uint32_t read_now(int port, uint32_t addr);

  // State
  const DecoderLog& log(int type) const { return log_[type]; }
  const std::vector<ResultSeen>& results() const { return results_; }
  bool streams_idle() const;
  bool apb_idle(int port) const { return apb_[port].idle(); }
  const Wires& wires() const { return wires_; }  // ports of the cycle being observed
  uint64_t meas_ready_low() const { return meas_ready_low_; }
  uint64_t late_seen() const { return late_seen_; }
  uint64_t commands_seen() const { return commands_seen_; }
  int logical_failures() const { return logical_failures_; }
  int valid_experiments() const { return valid_experiments_; }
  bool model_on() const { return model_lockstep_; }

  // Hooks
  std::function<void(const Wires&, uint64_t)> on_cycle;

  // Failures
  void fail(const char* format, ...);
  int failures() const { return failures_; }
  int model_mismatches() const { return model_mismatches_; }
  int assertion_errors() const;

  // End of test: frames and results complete, checkers quiet
  void final_checks(int expected_results);

 private:
  void drive(Wires& wires);
  void evaluate(Wires& wires);
  void observe(const Wires& wires);
  void compare_model(const Wires& wires, const cqseq::Outputs& out);
  cqseq::Inputs model_inputs(const Wires& wires) const;
  void check_round(int type, const ReceivedRound& round);
  void check_frames(int type, int experiment);
  void check_result(const ResultSeen& result);

  Options options_;
  cq::Geometry geo_z_, geo_x_;
  cq::Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<SystemTop> top_;
  cqseq::Model model_;
  bool model_lockstep_ = false;
  ApbMaster apb_[3];
  DecoderLog log_[2];
  std::vector<ResultSeen> results_;
  Wires wires_;

  bool in_reset_ = true;
  uint64_t cycle_ = 0, since_reset_ = 0;
  uint64_t meas_ready_low_ = 0, late_seen_ = 0, commands_seen_ = 0;
  int failures_ = 0, model_mismatches_ = 0, printed_ = 0;
  int logical_failures_ = 0, valid_experiments_ = 0;

  // Counters, ERRORS and irq may follow their event by up to six cycles
  cqseq::Counters model_counters_{};
  uint32_t model_errors_ = 0;
  uint64_t model_event_ = 0;
  bool model_event_seen_ = false;
  int irq_differs_ = 0;
  uint64_t slack_reads_ = 0, slack_irq_cycles_ = 0;

 public:
  uint64_t slack_reads() const { return slack_reads_; }
  uint64_t slack_irq_cycles() const { return slack_irq_cycles_; }
};

// ----------------------------------------------------------------------------
// Words
// ----------------------------------------------------------------------------
inline bool word_bit(const Word& word, int bit) { return (word[bit / 32] >> (bit % 32)) & 1u; }
inline void set_word_bit(Word& word, int bit, bool value) {
  if (value) word[bit / 32] |= 1u << (bit % 32);
}
std::string word_hex(const Word& word);

// ============================================================================
// seq_agents.h : fabric, decoder, APB and flow-control agents
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "cq_model.h"
#include "seq_port.h"

// ============================================================================
// Ready generator
// ============================================================================
class ReadyGen {
 public:
  enum Mode { Always, Random, Bursty };

  void set(Mode mode, double probability = 0.7, int max_burst = 200) {
    mode_ = mode;
    probability_ = probability;
    max_burst_ = max_burst;
    burst_left_ = 0;
  }
  void hold_low(uint64_t from, uint64_t until) { windows_.push_back({from, until}); }
  void clear_holds() { windows_.clear(); }
  bool next(cq::Rng& rng, uint64_t now);

 private:
  struct Window {
    uint64_t from, until;
  };
  Mode mode_ = Always;
  double probability_ = 0.7;
  int max_burst_ = 200;
  int burst_left_ = 0;
  bool burst_ready_ = true;
  std::vector<Window> windows_;
};

// ============================================================================
// Feedline map
// ============================================================================
enum Role { ROLE_UNUSED = 0, ROLE_X = 1, ROLE_Z = 2, ROLE_DATA = 3 };

struct FeedMap {
  std::array<std::array<uint16_t, kFeedSlots>, kFeedlines> slot{};  // role in bits 10:9, index in 8:0

  static FeedMap standard();
  static FeedMap shuffled(cq::Rng& rng);
  std::array<uint32_t, 3> entry(int feedline) const;
  static int qid_of(uint16_t field);  // -1 for an unused slot
};

// ============================================================================
// Readout fabric
// ============================================================================
struct FabricFaults {
  double drop = 0.0;       // chance per readout that one result is left out
  double duplicate = 0.0;  // chance per readout that one beat is sent twice
  double stale = 0.0;      // chance per readout that a beat with the tag four back is added
};

// Noise and outcomes of one planned experiment
struct PlannedExperiment {
  int basis = 0, mode = 0, rounds = 0;  // rounds: syndrome rounds planned
  cq::NoisyExperiment noise_z, noise_x; // check types 0 and 1, rounds + 1 rounds each
  std::vector<uint8_t> reference;       // random round-0 outcomes of the type opposite the basis
  bool disturbed = false;               // a result left out, or an abort
  int syndrome_seen = 0;
  bool final_seen = false;
};

class Fabric {
 public:
  Fabric();

  // Plan
  int add_experiment(int basis, int mode, int rounds, double p, double q, uint64_t seed);
  void set_map(const FeedMap& map) { map_ = map; }
  void set_latency(int low, int high) { latency_low_ = low; latency_high_ = high; }
  void set_gaps(double probability) { gap_ = probability; }
  int first_feedline = -1;  // sent first in every readout when set
  FabricFaults faults;
  void abandon_experiment();  // the current experiment ends without its final trigger

  // Cycle
  void drive(SeqInputs& in, cq::Rng& rng, uint64_t now);
  void observe(const SeqInputs& in, const SeqOutputs& out, cq::Rng& rng, uint64_t now);
  void clear_in_flight();

  // State
  bool idle() const { return readouts_.empty() && !presenting_; }
  const std::vector<PlannedExperiment>& experiments() const { return planned_; }
  std::vector<PlannedExperiment>& experiments() { return planned_; }
  int current_experiment() const { return current_; }
  uint64_t triggers() const { return triggers_; }
  uint64_t last_trigger_cycle() const { return last_trigger_cycle_; }
  uint64_t beats_sent() const { return beats_sent_; }

  // Cycle of the last beat of each readout, by tag, for the latency probes
  std::function<void(int tag, int kind, uint64_t cycle)> on_readout_done;
  std::function<void(int tag, int kind, uint64_t cycle)> on_trigger;
  std::function<void(uint32_t beat, uint64_t cycle)> on_beat;
  int beats_per_readout(int kind) const;

 private:
  struct Readout {
    int tag = 0, kind = 0;
    uint64_t ready = 0;
    std::deque<uint32_t> beats;
  };
  void start_readout(int kind, int tag, cq::Rng& rng, uint64_t now);
  PlannedExperiment& experiment_for_trigger();

  FeedMap map_;
  cq::Geometry geo_z_, geo_x_;
  std::vector<PlannedExperiment> planned_;
  int current_ = 0;
  std::vector<uint8_t> cum_z_, cum_x_;
  std::vector<uint8_t> last_z_, last_x_;  // previous result per ancilla, no-reset mode
  std::deque<Readout> readouts_;
  int latency_low_ = 200, latency_high_ = 800;
  double gap_ = 0.0;
  bool presenting_ = false;
  uint32_t beat_ = 0;
  int beat_readout_tag_ = -1, beat_readout_kind_ = 0;
  bool beat_last_ = false;
  uint64_t triggers_ = 0, beats_sent_ = 0, last_trigger_cycle_ = 0;
};

// ============================================================================
// Decoder stand-in, one per check type
// ============================================================================
struct ReceivedRound {
  Round word{};
  bool tuser = false, tlast = false;
  uint64_t cycle = 0;
};

class DecoderStandIn {
 public:
  explicit DecoderStandIn(int check_type);

  ReadyGen ready;
  int delay = 40;               // cycles from the round that makes a segment ready to its first word
  int delay_experiments = 0;    // frames held until this many later experiments have closed
  double gaps = 0.0;            // chance of an idle cycle between words
  void corrupt_index(int experiment, int segment) { corrupt_.push_back({experiment, segment}); }
  void mark_invalid(int experiment, int segment) { invalid_.push_back({experiment, segment}); }
  // Sends the segment with this many data words, zeros added or words left off
  void resize_segment(int experiment, int segment, int words) { resized_[{experiment, segment}] = words; }
  void flush() { flush_ = true; }

  void drive(SeqInputs& in, cq::Rng& rng, uint64_t now);
  void observe(const SeqInputs& in, const SeqOutputs& out, uint64_t now);
  void clear_in_flight();

  int check_type() const { return type_; }
  const cq::Geometry& geometry() const { return geo_; }
  const std::vector<std::vector<ReceivedRound>>& experiments() const { return rounds_; }
  const std::vector<std::vector<cq::SegmentOut>>& segments() const { return segments_; }
  bool idle() const { return pending_.empty() && !presenting_; }
  int closed_experiments() const { return closed_; }
  uint64_t last_status_cycle() const { return last_status_cycle_; }
  std::function<void(int experiment, bool last, uint64_t cycle)> on_status;
  std::function<void(const ReceivedRound&)> on_round;

 private:
  struct Word {
    uint32_t data = 0;
    bool last = false;
    bool segment_last = false;
    int experiment = 0;
    uint64_t release = 0;
  };
  void decode(bool complete, uint64_t now);

  int type_;
  cq::Geometry geo_;
  std::vector<std::vector<ReceivedRound>> rounds_;
  std::vector<std::vector<cq::SegmentOut>> segments_;  // as sent, after corruption
  std::vector<std::pair<int, int>> corrupt_, invalid_;
  std::map<std::pair<int, int>, int> resized_;
  std::deque<Word> pending_;
  int closed_ = 0;
  int emitted_ = 0;  // segments of the open experiment already queued
  bool presenting_ = false;
  Word word_;
  bool flush_ = false;
  uint64_t last_status_cycle_ = 0;
};

// ============================================================================
// APB master
// ============================================================================
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  int expect_error = -1;  // 0 no error, 1 error, -1 either
  std::function<void(uint32_t data, bool error, uint64_t cycle)> done;
};

class ApbMaster {
 public:
  void push(const ApbOp& op) { queue_.push_back(op); }
  bool idle() const { return queue_.empty() && state_ == 0; }
  void clear() {
    queue_.clear();
    state_ = 0;
  }
  void clear_state_for_setup() { state_ = 0; }
  void enter_access() {
    if (state_ == 1) state_ = 2;
  }
  void drive(SeqInputs& in, cq::Rng& rng);
  // Returns an error text when the access broke a rule, else empty
  std::string observe(const SeqInputs& in, const SeqOutputs& out, uint64_t now);
  int state() const { return state_; }

 private:
  std::deque<ApbOp> queue_;
  int state_ = 0;  // 0 idle, 1 setup, 2 access
};

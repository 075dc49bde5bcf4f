// ============================================================================
// bp_bench.h : BP+OSD top-level testbench harness
// ============================================================================
#pragma once

#include <algorithm>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vcq_bposd.h"
#include "cq_bp_model.h"
#include "verilated.h"

// ----------------------------------------------------------------------------
// Build parameters
// ----------------------------------------------------------------------------
#ifndef CQ_BP_CODE
#define CQ_BP_CODE 0
#endif
#ifndef CQ_BP_CHECK_TYPE
#define CQ_BP_CHECK_TYPE 0
#endif

// ----------------------------------------------------------------------------
// Run options
// ----------------------------------------------------------------------------
struct Options {
  std::string test = "all";
  uint64_t seed = 1;
  bool seed_given = false;
  int verbose = 0;
  long watchdog = 20000;          // cycles without progress while work is left
  bool assert_continue = false;   // keep running after a bound checker assertion
  bool mutate = false;            // testbench self-check: corrupt one expected frame bit
  std::vector<std::string> args;  // for the Verilator context
};

// ----------------------------------------------------------------------------
// APB transaction
// ----------------------------------------------------------------------------
// expect_error: 0 none, 1 error, -1 either, -2 what the register map says
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  int expect_error = -2;
  std::function<void(uint32_t, bool)> done;
};

enum class ReadyMode { Always, Random, Bursty };

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------
struct WindowStart {
  uint64_t cycle = 0;
  cqbp::Settings settings;     // register values in that cycle, limit resolved
  std::vector<uint8_t> carry;  // commit carry port in that cycle
};

struct Segment {
  std::vector<uint32_t> words;
  uint64_t status_cycle = 0;
};

// Worst figures of the windows measured since the last clear
struct Latency {
  int windows = 0;
  uint64_t start_to_status = 0;      // window start to status beat accepted
  uint64_t last_round_to_status = 0; // last round accepted to status beat accepted
  int worst_start_segment = -1, worst_round_segment = -1;
  int osd_windows = 0, emax_windows = 0, final_windows = 0;
};

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const Options& options, uint64_t seed);
  ~Bench();

  const cqbp::Build& build() const { return build_; }
  const cqbp::Model& model() const { return model_; }
  cqbp::Rng& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  Vcq_bposd& dut() { return *dut_; }
  int M() const { return build_.M(); }
  int N() const { return build_.N(); }
  int F() const { return build_.F(); }
  int W() const { return build_.W; }
  int C() const { return build_.C; }
  int I_MAX() const { return build_.I_MAX(); }

  // ITER_LIMIT keeps max(1, min(v, I_MAX)) of v = bits 7:0 of a write
  int stored_limit(uint32_t written) const {
    return std::max(1, std::min(static_cast<int>(written & 0xffu), I_MAX()));
  }

  // Windows of an experiment of this many rounds, and the local round that
  // completes window k
  int windows_of(int rounds) const;
  int window_last_round(int rounds, int k) const;

  // Stimulus plan. An experiment's rounds are sent in order, each at least
  // interval cycles after the previous accepted beat.
  int add_experiment(const std::vector<cqbp::Round>& rounds, const std::vector<uint8_t>& data_error,
                     int interval);
  int add_experiment(const cqbp::Experiment& experiment, int interval);
  void apb_before_beat(int beat, const ApbOp& op);
  void set_interval(int beat, int interval);
  void at_accept(int beat, std::function<void()> action);
  void at_cycle(uint64_t when, std::function<void()> action);
  void at_window_start(int window, std::function<void()> action);
  int planned_beats() const { return static_cast<int>(plan_.size()); }
  int accepted_beats() const { return next_beat_; }
  int planned_segments() const;

  // Flow control
  void set_ready(ReadyMode mode, double probability = 0.7, int max_stall = 2000);
  void hold_output(bool hold) { hold_output_ = hold; }
  void set_valid_gaps(double probability) { valid_gap_ = probability; }
  void require_ready_high(bool on) { require_ready_ = on; }
  void enforce_latency(bool on) { enforce_latency_ = on; }

  // APB
  void apb(const ApbOp& op) { apb_queue_.push_back(op); }
  void apb_write(uint32_t addr, uint32_t data, int expect_error = -2);
  void apb_read(uint32_t addr, std::function<void(uint32_t, bool)> done, int expect_error = -2);
  void apb_expect(uint32_t addr, uint32_t mask, uint32_t value, const std::string& what);
  bool apb_idle() const { return apb_queue_.empty() && apb_state_ == 0; }
  bool expected_error(const ApbOp& op) const;
  const cqbp::Settings& settings() const { return shadow_; }
  bool enabled() const { return enable_; }
  uint32_t shadow_errors() const { return errors_; }

  // Running. reset() checks the ports in every reset cycle; with
  // access_in_first_cycle an APB setup phase is placed in the last reset
  // cycle, so its access phase and the first beat meet the first cycle.
  void reset(int cycles, bool access_in_first_cycle = false);
  void step();
  bool run(uint64_t max_cycles);  // until the plan is sent and every segment is back
  void run_cycles(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what);
  bool run_apb(uint64_t max_cycles = 2000);
  void check_idle_registers();    // counters, ERRORS, STATUS and irq once the plan is done

  // Results
  void fail(const std::string& message);
  bool failed() const { return failures_ > 0; }
  bool stopped() const { return stopped_; }
  int segments_received() const { return static_cast<int>(segments_.size()); }
  int windows_started() const { return static_cast<int>(starts_.size()); }
  const std::vector<Segment>& segments() const { return segments_; }
  const std::vector<WindowStart>& starts() const { return starts_; }
  const std::vector<cqbp::WindowResult>& expected() const { return expected_; }
  uint64_t syn_stall_cycles() const { return syn_stalls_; }
  uint64_t accept_cycle(int beat) const { return accept_cycle_.at(beat); }
  const Latency& latency() const { return latency_; }
  void clear_latency() { latency_ = Latency(); }
  void summary(const std::string& name) const;
  int windows_checked() const { return windows_checked_; }
  int experiments_checked() const { return experiments_checked_; }
  int experiments_residual() const { return experiments_residual_; }  // valid ones, residual syndrome checked
  int logical_flips() const { return logical_flips_; }

  // Ring frees and solution streams seen by the probes since the last reset.
  // A stream before its start is an OSD commit start 1 to 8 cycles after
  // the end of a solution stream.
  const std::vector<uint64_t>& free_cycles() const { return free_cycles_; }
  const std::vector<uint64_t>& sol_done_cycles() const { return sol_done_cycles_; }
  const std::vector<uint64_t>& osd_commit_cycles() const { return osd_commit_cycles_; }
  int accepts_at_free() const { return accepts_at_free_; }
  int streams_before_start() const { return stream_before_start_; }

  // Outcome tally of the checked windows
  struct Tally {
    int converged = 0, osd = 0, osd_ok = 0, inconsistent = 0, k_limit = 0, row_limit = 0, unconverged = 0,
        protocol = 0, final_windows = 0, stop_e = 0, iteration_one = 0;
  };
  const Tally& tally() const { return tally_; }

  // Probe calls
  void on_window_start();
  void on_carry(bool done, const uint32_t words[3]);
  void on_ring(bool accept, bool free_valid);
  void on_stream(bool start, bool source, bool sol_done);

 private:
  struct PlannedBeat {
    cqbp::Round round;
    int experiment = 0;
    int interval = 0;
    std::vector<ApbOp> before;
    bool before_issued = false;
  };
  struct PlannedExperiment {
    std::vector<cqbp::Round> rounds;
    std::vector<uint8_t> data_error;
    int first_beat = 0;
    int first_segment = 0;
    int windows = 0;
    bool checked = false;
  };

  void drive();
  void sample();
  void on_status(uint64_t when);
  void check_experiment(int experiment, bool partial);
  bool work_left() const;
  void check_assertions();
  void apply_write(const ApbOp& op, bool error);
  void measure(int segment);
  std::string where(int segment) const;

  Options options_;
  cqbp::Build build_;
  cqbp::Model model_;
  cqbp::Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcq_bposd> dut_;
  uint64_t cycle_ = 0;
  int failures_ = 0, messages_ = 0;
  int assertion_errors_ = 0;
  bool stopped_ = false;

  // Plan
  std::vector<PlannedBeat> plan_;
  std::vector<PlannedExperiment> experiments_;
  std::vector<int> segment_experiment_;
  std::multimap<int, std::function<void()>> accept_actions_;
  std::multimap<uint64_t, std::function<void()>> cycle_actions_;
  std::multimap<int, std::function<void()>> start_actions_;

  // Syndrome driver
  int next_beat_ = 0;
  bool presenting_ = false;
  uint64_t last_accept_ = 0;
  bool any_accept_ = false;
  double valid_gap_ = 0.0;
  bool require_ready_ = false;
  uint64_t syn_stalls_ = 0;
  std::vector<uint64_t> accept_cycle_;
  bool first_cycle_ = false;
  bool check_first_cycle_ = false;

  // Frame sink
  ReadyMode ready_mode_ = ReadyMode::Always;
  double ready_probability_ = 0.7;
  int max_stall_ = 2000;
  int burst_left_ = 0;
  bool burst_ready_ = true;
  bool hold_output_ = false;
  bool ready_now_ = true;
  std::vector<uint32_t> words_;
  std::vector<Segment> segments_;

  // APB and register shadow
  std::deque<ApbOp> apb_queue_;
  int apb_state_ = 0;  // 0 idle, 1 setup, 2 access
  cqbp::Settings shadow_;       // value after this cycle's completed write
  cqbp::Settings cycle_settings_;  // value in effect during this cycle
  bool enable_ = true;
  bool enable_cycle_ = true;
  uint64_t enable_from_ = 0;
  uint32_t errors_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t errors_cycle_ = 0, irq_enable_cycle_ = 0;

  // Counter shadow since the last clear
  struct Counters {
    uint32_t windows = 0, converged = 0, osd_runs = 0, inconsistent = 0, k_limit = 0, row_limit = 0, invalid = 0,
             iterations = 0, rounds = 0;
  } counters_;

  // Events of the cycle before, which the block registers and counts a
  // cycle late
  Counters event_counts_;
  uint32_t event_errors_ = 0;

  // Probes
  std::vector<WindowStart> starts_;
  std::vector<uint8_t> carry_now_;
  bool start_now_ = false;
  std::vector<std::vector<uint8_t>> commit_carry_;  // carry in the cycle after each commit done
  bool done_pending_ = false;
  std::vector<uint64_t> free_cycles_, sol_done_cycles_, osd_commit_cycles_;
  int accepts_at_free_ = 0, stream_before_start_ = 0;

  // Scoreboard
  std::vector<cqbp::WindowResult> expected_;  // per global segment, filled as experiments are checked
  int windows_checked_ = 0, experiments_checked_ = 0, logical_flips_ = 0, carries_nonzero_ = 0;
  int experiments_residual_ = 0;
  Tally tally_;
  Latency latency_;
  bool enforce_latency_ = false;
  bool ready_low_since_start_ = false;
  std::vector<uint8_t> ready_low_window_;  // per started window: m_frame_tready was low while it ran
  uint64_t idle_cycles_ = 0;
  uint64_t reset_end_cycle_ = 0;
};

// ----------------------------------------------------------------------------
// Test registry
// ----------------------------------------------------------------------------
using TestFunction = std::function<bool(const Options&)>;
struct TestEntry {
  std::string name;
  TestFunction function;
  std::string group;  // "default" runs in the CI list, "perf" in the measurement targets
};
std::vector<TestEntry>& test_registry();

inline bool starts_with(const std::string& text, const std::string& prefix) {
  return text.compare(0, prefix.size(), prefix) == 0;
}

inline std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

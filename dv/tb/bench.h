// ============================================================================
// bench.h : top-level decoder testbench harness
// ============================================================================
#pragma once

#include <chrono>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vcq_decoder.h"
#include "cq_model.h"
#include "verilated.h"

// ----------------------------------------------------------------------------
// Build parameters
// ----------------------------------------------------------------------------
#ifndef CQ_D
#define CQ_D 17
#endif
#ifndef CQ_CHECK_TYPE
#define CQ_CHECK_TYPE 0
#endif
#ifndef CQ_NUM_ENGINES
#define CQ_NUM_ENGINES 4
#endif
#ifndef CQ_MAX_DEFECTS
#define CQ_MAX_DEFECTS 1024
#endif
#ifndef CQ_RING_SLOTS
#define CQ_RING_SLOTS 8
#endif

// ----------------------------------------------------------------------------
// Run options
// ----------------------------------------------------------------------------
struct Options {
  std::string test = "all";
  uint64_t seed = 1;
  bool seed_given = false;
  int rounds = 0;        // 0: the test's own count
  double p = -1.0;       // < 0: the test's own rate
  double q = -1.0;
  int verbose = 0;
  long watchdog = 200000;
  std::string cases;     // folder of directed case files
  bool mutate = false;
  bool assert_continue = false;  // keep running after a bound checker assertion   // testbench self-check: corrupt one expected frame bit
  std::vector<std::string> args;  // for the Verilator context
};

// ----------------------------------------------------------------------------
// APB transaction
// ----------------------------------------------------------------------------
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  int expect_error = 0;  // 0 no error, 1 error, -1 either
  std::function<void(uint32_t, bool)> done;
};

enum class ReadyMode { Always, Random, Bursty };

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const Options& options, uint64_t seed);
  ~Bench();

  const cq::Geometry& geometry() const { return geometry_; }
  cq::Rng& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  bool irq() const { return dut_->irq; }
  bool frame_valid() const { return dut_->m_frame_tvalid; }

  // Stimulus plan
  int add_experiment(const cq::NoisyExperiment& experiment, int ws, int wt, int interval);
  void apb_before_beat(int beat, const ApbOp& op);          // beat index in the plan
  void at_accept(int beat, std::function<void()> action);  // after that beat is accepted
  void at_cycle(uint64_t cycle, std::function<void()> action);
  void set_plan_weights(int ws, int wt) { plan_ws_ = ws; plan_wt_ = wt; }
  int planned_beats() const { return static_cast<int>(plan_.size()); }
  int accepted_beats() const { return next_beat_; }

  // Flow control
  void set_ready(ReadyMode mode, double probability = 0.7, int max_stall = 2000);
  void stall_output_until(uint64_t cycle) { stall_until_ = cycle; }
  void set_valid_gaps(double probability) { valid_gap_ = probability; }

  // APB
  void apb(const ApbOp& op) { apb_queue_.push_back(op); }
  void apb_write(uint32_t addr, uint32_t data, int expect_error = 0);
  void apb_read(uint32_t addr, std::function<void(uint32_t, bool)> done, int expect_error = 0);
  void apb_expect(uint32_t addr, uint32_t mask, uint32_t value, const std::string& what);
  bool apb_idle() const { return apb_queue_.empty() && apb_state_ == 0; }
  void clear_apb() { apb_queue_.clear(); apb_state_ = 0; }

  // Running
  void reset(int cycles, bool apb_setup_in_last_cycle = false);
  void step();
  bool run(uint64_t max_cycles);            // until the plan is sent and every frame is back
  void run_cycles(uint64_t cycles);
  bool run_apb(uint64_t max_cycles = 1000);  // until the APB queue is empty
  void check_idle_registers();
  void check_first_cycle_after_reset() { check_first_cycle_ = true; }

  // Results
  void fail(const std::string& message);
  bool failed() const { return failures_ > 0; }
  int failures() const { return failures_; }
  int segments_received() const { return static_cast<int>(received_.size()); }
  int segments_expected() const { return static_cast<int>(expected_.size()); }
  int logical_flips() const { return logical_flips_; }
  int experiments_checked() const { return experiments_checked_; }
  int invalid_segments() const { return invalid_received_; }
  uint64_t stall_cycles() const { return stall_cycles_; }
  int out_of_order() const { return out_of_order_; }
  int engine_results() const { return engine_results_; }
  int peels_active() const { return peels_active_; }
  uint64_t accept_cycle(int beat) const { return accept_cycle_.at(beat); }
  uint64_t reset_end_cycle() const { return reset_end_cycle_; }

  // Reset stimulus: s_syn_tvalid and an APB access held high and
  // m_frame_tready held low in every reset cycle, with the outputs checked
  // from the first reset cycle on
  void set_reset_probe(bool on) { reset_probe_ = on; }

  // Events from the bound cover checkers
  void on_engine_event(int kind, int seq);
  void on_peel_event(int kind);
  void summary(const std::string& name) const;
  uint64_t core_latency(const std::string& name) const;  // worst A_k ready to core status beat
  void prepare() { compute_expected(); }
  const std::vector<cq::SegmentOut>& expected_segments() const { return expected_; }
  const std::vector<cq::WindowLog>& window_log() const { return log_; }
  const std::vector<std::vector<uint32_t>>& received_segments() const { return received_; }
  void set_expected_errors_mask(uint32_t mask) { errors_ignore_ = mask; }
  void clear_expected_errors() { expected_errors_ = 0; }

 private:
  struct PlannedBeat {
    cq::SynBeat beat;
    int experiment = 0;
    int interval = 0;
    std::vector<ApbOp> before;
    bool before_issued = false;
  };
  struct PlannedExperiment {
    cq::NoisyExperiment noise;
    int ws = 2, wt = 2;
    int first_beat = 0;
    int latched_ws = -1, latched_wt = -1;
  };

  void compute_expected();
  void drive();
  void sample();
  void on_segment(const std::vector<uint32_t>& words);
  void check_experiment(int experiment);
  bool work_left() const;
  void check_assertions();
  std::string describe_segment(int n) const;

  Options options_;
  cq::Geometry geometry_;
  cq::Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcq_decoder> dut_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int messages_ = 0;
  int assertion_errors_ = 0;
  bool stopped_ = false;

  // plan
  std::vector<PlannedBeat> plan_;
  std::vector<PlannedExperiment> experiments_;
  std::multimap<int, std::function<void()>> accept_actions_;
  std::multimap<uint64_t, std::function<void()>> cycle_actions_;
  int plan_ws_ = 2, plan_wt_ = 2;
  int reg_ws_ = 2, reg_wt_ = 2;
  bool reg_enable_ = true;
  int beats_while_disabled_ = 0;

  // syndrome driver
  int next_beat_ = 0;
  bool presenting_ = false;
  uint64_t last_accept_ = 0;
  bool any_accept_ = false;
  double valid_gap_ = 0.0;
  bool in_reset_ = false;
  bool check_first_cycle_ = false;
  bool first_cycle_ = false;

  // output
  ReadyMode ready_mode_ = ReadyMode::Always;
  double ready_probability_ = 0.7;
  int max_stall_ = 2000;
  int burst_left_ = 0;
  bool burst_ready_ = true;
  uint64_t stall_until_ = 0;
  bool ready_now_ = true;
  bool forced_stall_ = false;
  bool prev_frame_valid_ = false, prev_frame_taken_ = false, prev_frame_last_ = false;
  uint32_t prev_frame_data_ = 0;
  std::vector<uint32_t> words_;

  // APB
  std::deque<ApbOp> apb_queue_;
  int apb_state_ = 0;  // 0 idle, 1 setup, 2 access

  // scoreboard
  std::vector<cq::SegmentOut> expected_;
  std::vector<cq::WindowLog> log_;
  std::vector<std::vector<uint32_t>> received_;
  std::vector<uint64_t> accept_cycle_;   // per planned beat
  std::vector<uint64_t> commit_cycle_;   // per received segment
  size_t expected_beats_ = static_cast<size_t>(-1);
  int logical_flips_ = 0;
  int out_of_order_ = 0;
  int engine_results_ = 0;
  int peels_active_ = 0;
  bool any_completion_ = false;
  uint16_t newest_completion_ = 0;
  bool reset_probe_ = false;
  uint64_t reset_end_cycle_ = 0;
  int window_only_flips_ = 0;
  int experiments_checked_ = 0;
  int invalid_received_ = 0;
  uint64_t stall_cycles_ = 0;
  uint64_t idle_cycles_ = 0;
  uint32_t expected_errors_ = 0;
  uint32_t errors_ignore_ = 0;
  int overflow_windows_ = 0;
  uint32_t commit_base_ = 0;
};

// ----------------------------------------------------------------------------
// Test registry
// ----------------------------------------------------------------------------
using TestFunction = std::function<bool(const Options&)>;
struct TestEntry {
  std::string name;
  TestFunction function;
  std::string group;  // "default" runs in the default list
};
std::vector<TestEntry>& test_registry();

// ----------------------------------------------------------------------------
// Runner shared by the test and measurement programs
// ----------------------------------------------------------------------------
inline bool starts_with(const std::string& text, const std::string& prefix) {
  return text.compare(0, prefix.size(), prefix) == 0;
}

// Runs each entry once with its PASS or FAIL line, then the closing count
template <class Entry, class Argument>
int run_selected(const std::vector<const Entry*>& selected, const Argument& argument, const Options& options) {
  std::printf("build D=%d CHECK_TYPE=%d NUM_ENGINES=%d MAX_DEFECTS=%d RING_SLOTS=%d\n", CQ_D, CQ_CHECK_TYPE,
              CQ_NUM_ENGINES, CQ_MAX_DEFECTS, CQ_RING_SLOTS);
  int passed = 0, failed = 0;
  for (const Entry* entry : selected) {
    auto begin = std::chrono::steady_clock::now();
    std::printf("%s: start\n", entry->name.c_str());
    std::fflush(stdout);
    bool ok = entry->function(argument);
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::string seed = options.seed_given ? std::to_string(options.seed) : std::string("default");
    std::printf("%s %s (seed %s, %.1f s)\n", ok ? "PASS" : "FAIL", entry->name.c_str(), seed.c_str(), seconds);
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

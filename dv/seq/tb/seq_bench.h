// ============================================================================
// seq_bench.h : sequencer testbench harness
// ============================================================================
#pragma once

#include <cstdint>
#include <array>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "cq_model.h"
#include "seq_agents.h"
#include "seq_asm.h"
#include "seq_port.h"
#include "seq_regs.h"

// ----------------------------------------------------------------------------
// Run options
// ----------------------------------------------------------------------------
struct Options {
  std::string test = "all";
  uint64_t seed = 1;
  bool seed_given = false;
  int verbose = 0;
  bool trace = false;             // model event trace on stderr
  int keep_going = 0;             // mismatches printed before a test stops, for triage
  long watchdog = 0;              // 0: the test's own limit
  std::vector<std::string> args;  // for the Verilator context
};

// Devices: the RTL (or the model in a model-only build) and the reference
std::unique_ptr<SeqDevice> make_dut(const Options& options, uint64_t seed);
std::unique_ptr<SeqDevice> make_reference(const Options& options);
bool reference_is_separate();

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------
struct CommandRecord {
  uint64_t word = 0;
  uint64_t presented = 0;  // first cycle with tvalid
  uint64_t accepted = 0;
};

struct ResultRecord {
  uint64_t word = 0;
  uint64_t first_valid = 0;
  uint64_t accepted = 0;
};

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class SeqBench {
 public:
  SeqBench(const Options& options, const std::string& test, uint64_t seed);
  ~SeqBench();

  // Agents
  Fabric fabric;
  DecoderStandIn decoder_x{1}, decoder_z{0};
  ApbMaster apb;
  ReadyGen cmd_ready, result_ready;
  cq::Rng& rng() { return rng_; }

  // Time: cycles since the last reset, as the sequencer counts them
  uint64_t now() const { return now_; }
  uint64_t total_cycles() const { return total_; }

  // Register access
  void write(uint32_t addr, uint32_t data, int expect_error = 0);
  void read(uint32_t addr, std::function<void(uint32_t, bool, uint64_t)> done, int expect_error = 0);
  void expect(uint32_t addr, uint32_t mask, uint32_t value, const std::string& what);
  uint32_t read_now(uint32_t addr, bool* error = nullptr);  // runs until the read completes
  void load_program(const seqasm::Program& program);
  void load_map(const FeedMap& map);
  void run_program(uint32_t start_pc);
  void abort();
  uint64_t last_access_cycle() const { return last_access_; }

  // Running
  void reset(int cycles = 8, bool access_in_first_cycle = false);
  void step();
  void run_cycles(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what);
  bool run_apb(uint64_t max_cycles = 2000);
  // Until the core stops and every planned result has come out, then the closing reads
  bool finish_program(int results, uint64_t max_cycles);
  bool wait_stopped(uint64_t max_cycles);
  void closing_reads();

  // Hooks
  std::function<void(SeqInputs&)> override_inputs;
  std::vector<std::function<void(const SeqInputs&, const SeqOutputs&, uint64_t)>> monitors;
  void at(uint64_t when, std::function<void()> action) { actions_.emplace(when, action); }

  // Records of the DUT's transfers since the last reset
  const std::vector<CommandRecord>& commands() const { return commands_; }
  const std::vector<ResultRecord>& results() const { return results_; }
  int experiment_base() const { return experiment_base_; }

  // Checks beyond the model
  void check_rounds_and_logicals();
  int logical_failures() const { return logical_failures_; }

  // Failures
  void fail(const std::string& message);
  void mismatch(const std::string& port, const std::string& expected, const std::string& got);
  bool failed() const { return failures_ > 0; }
  bool stopped() const { return stopped_; }
  bool ok() const { return failures_ == 0; }
  void note(const std::string& text) const;
  const Options& options() const { return options_; }

 private:
  void compare(const SeqInputs& in, const SeqOutputs& dut, const SeqOutputs& ref);
  void track_lagged(const SeqOutputs& ref);
  bool settled(int64_t changed) const;
  int lagged_index(uint32_t addr) const;
  void observe(const SeqInputs& in, const SeqOutputs& out);
  void check_reset_outputs(const SeqOutputs& out);
  void check_assertions();
  void clear_agents();

  Options options_;
  std::string test_;
  uint64_t seed_;
  cq::Rng rng_;
  std::unique_ptr<SeqDevice> dut_, ref_;
  uint64_t now_ = 0, total_ = 0;
  bool in_reset_ = true;
  int failures_ = 0, messages_ = 0, mismatches_ = 0;
  bool stopped_ = false;
  bool watchdog_fired_ = false;
  int assertion_errors_ = 0;
  uint64_t last_access_ = 0;
  std::multimap<uint64_t, std::function<void()>> actions_;

  // Last change of each lagged register and of irq in the model
  std::array<uint32_t, seqreg::kLaggedCount> lagged_value_{};
  std::array<int64_t, seqreg::kLaggedCount> lagged_changed_{};
  bool irq_value_ = false;
  int64_t irq_changed_ = 0;
  bool exact_reads_ = false;
  int unsettled_closing_ = 0;

  // Stream rules: a valid held without ready stays high with its data
  struct Held {
    bool valid = false;
    uint64_t data = 0;
    Round round{};
  };
  void check_stream(const char* port, Held& held, bool valid, bool ready, uint64_t data, const Round& round);
  Held held_cmd_, held_result_, held_syn_x_, held_syn_z_;

  std::vector<CommandRecord> commands_;
  std::vector<ResultRecord> results_;
  bool cmd_presenting_ = false, result_presenting_ = false;
  int experiment_base_ = 0;
  int logical_failures_ = 0;
};

// ----------------------------------------------------------------------------
// Test registry
// ----------------------------------------------------------------------------
using TestFunction = std::function<bool(const Options&, uint64_t seed)>;
struct TestEntry {
  std::string name;
  TestFunction function;
  uint64_t seed;
  std::string elsewhere;  // why the test does not run in this build, empty when it does
};
std::vector<TestEntry>& test_registry();

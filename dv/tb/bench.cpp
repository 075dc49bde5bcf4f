// ============================================================================
// bench.cpp : drivers, monitors and scoreboard of the top-level testbench
// ============================================================================
#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "bits.h"
#include "cq_regs.h"

// The netlist build has no bound checkers and so no DPI header.
#if __has_include("Vcq_decoder__Dpi.h")
#include "Vcq_decoder__Dpi.h"
#endif

namespace {

// The bench that is stepping receives the checkers' calls
Bench* active_bench = nullptr;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

}  // namespace

// ============================================================================
// Checker events
// ============================================================================
void cq_dv_engine_event(int kind, int seq) {
  if (active_bench) active_bench->on_engine_event(kind, seq);
}

void cq_dv_peel_event(int kind) {
  if (active_bench) active_bench->on_peel_event(kind);
}

// Results counted in the order the engines finish, the distance back from the
// newest one taken modulo 2^16
void Bench::on_engine_event(int kind, int seq) {
  if (kind != 1) return;
  uint16_t value = static_cast<uint16_t>(seq);
  if (any_completion_ && static_cast<uint16_t>(newest_completion_ - value) < 0x8000 && value != newest_completion_) {
    ++out_of_order_;
  } else {
    newest_completion_ = value;
  }
  any_completion_ = true;
  ++engine_results_;
}

void Bench::on_peel_event(int kind) { peels_active_ += kind == 0 ? 1 : -1; }

// ============================================================================
// Construction
// ============================================================================
Bench::Bench(const Options& options, uint64_t seed)
    : options_(options),
      geometry_(CQ_D, CQ_CHECK_TYPE),
      rng_(seed * 0x9e3779b97f4a7c15ull + 17),
      context_(new VerilatedContext) {
  std::vector<const char*> argv;
  argv.push_back("tb");
  for (const std::string& arg : options_.args) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  // Assertion failures are counted here and end the test, not the program
  context_->errorLimit(1000000);
  dut_.reset(new Vcq_decoder(context_.get(), "dut"));

  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->s_syn_tvalid = 0;
  dut_->s_syn_tuser = 0;
  dut_->s_syn_tlast = 0;
  dut_->m_frame_tready = 0;
  dut_->s_apb_psel = 0;
  dut_->s_apb_penable = 0;
  dut_->s_apb_pwrite = 0;
  dut_->s_apb_paddr = 0;
  dut_->s_apb_pwdata = 0;
  dut_->s_apb_pstrb = 0xf;
  dut_->eval();
}

Bench::~Bench() {
  active_bench = this;
  if (dut_) dut_->final();
  active_bench = nullptr;
}

// ============================================================================
// Plan
// ============================================================================
int Bench::add_experiment(const cq::NoisyExperiment& experiment, int ws, int wt, int interval) {
  PlannedExperiment planned;
  planned.noise = experiment;
  planned.ws = ws;
  planned.wt = wt;
  planned.first_beat = static_cast<int>(plan_.size());
  int index = static_cast<int>(experiments_.size());

  for (size_t r = 0; r < experiment.beats.size(); ++r) {
    PlannedBeat beat;
    beat.beat = experiment.beats[r];
    beat.experiment = index;
    beat.interval = interval;
    plan_.push_back(beat);
  }

  // Weights are written before round 0, so they are latched by this experiment
  if (ws != plan_ws_ || wt != plan_wt_) {
    ApbOp op;
    op.write = true;
    op.addr = CQ_REG_WEIGHTS;
    op.data = CQ_WEIGHTS_VALUE(ws, wt);
    plan_[planned.first_beat].before.push_back(op);
    plan_ws_ = ws;
    plan_wt_ = wt;
  }
  experiments_.push_back(planned);
  expected_beats_ = static_cast<size_t>(-1);
  return index;
}

void Bench::apb_before_beat(int beat, const ApbOp& op) { plan_.at(beat).before.push_back(op); }

void Bench::at_accept(int beat, std::function<void()> action) { accept_actions_.emplace(beat, action); }

void Bench::at_cycle(uint64_t when, std::function<void()> action) { cycle_actions_.emplace(when, action); }

void Bench::set_ready(ReadyMode mode, double probability, int max_stall) {
  ready_mode_ = mode;
  ready_probability_ = probability;
  max_stall_ = max_stall;
  burst_left_ = 0;
}

// ============================================================================
// APB helpers
// ============================================================================
void Bench::apb_write(uint32_t addr, uint32_t data, int expect_error) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.expect_error = expect_error;
  apb_queue_.push_back(op);
}

void Bench::apb_read(uint32_t addr, std::function<void(uint32_t, bool)> done, int expect_error) {
  ApbOp op;
  op.addr = addr;
  op.expect_error = expect_error;
  op.done = done;
  apb_queue_.push_back(op);
}

void Bench::apb_expect(uint32_t addr, uint32_t mask, uint32_t value, const std::string& what) {
  apb_read(addr, [this, mask, value, what, addr](uint32_t data, bool) {
    if ((data & mask) != (value & mask)) {
      fail("register " + what + " at " + hex(addr) + ": expected " + hex(value & mask) + " got " +
           hex(data & mask) + " (mask " + hex(mask) + ")");
    }
  });
}

// ============================================================================
// Expected frames
// ============================================================================
void Bench::compute_expected() {
  if (expected_beats_ == plan_.size()) return;
  std::vector<cq::SynBeat> beats;
  beats.reserve(plan_.size());
  for (const PlannedBeat& planned : plan_) beats.push_back(planned.beat);
  std::vector<std::pair<int, int>> weights;
  for (const PlannedExperiment& experiment : experiments_) weights.emplace_back(experiment.ws, experiment.wt);
  log_.clear();
  expected_ = cq::decode_stream(geometry_, beats, weights, CQ_MAX_DEFECTS, &log_);
  expected_beats_ = plan_.size();
  if (options_.mutate && !expected_.empty()) expected_[expected_.size() / 2].frame[0] ^= 1;

  expected_errors_ = 0;
  overflow_windows_ = 0;
  for (const cq::WindowLog& window : log_) {
    if (window.result.reason & cq::R_OVERFLOW) {
      expected_errors_ |= CQ_ERR_OVERFLOW_MASK;
      ++overflow_windows_;
    }
    if (window.result.reason & cq::R_BANK) expected_errors_ |= CQ_ERR_BANK_MASK;
    if (window.result.reason & cq::R_PROTOCOL) expected_errors_ |= CQ_ERR_PROTOCOL_MASK;
    if (window.result.reason & cq::R_INTERNAL) expected_errors_ |= CQ_ERR_INTERNAL_MASK;
  }
  for (const PlannedExperiment& experiment : experiments_) {
    const cq::SynBeat& last = experiment.noise.beats.back();
    if (last.tuser != last.tlast) expected_errors_ |= CQ_ERR_PROTOCOL_MASK;
  }
}

// ============================================================================
// Reset
// ============================================================================
void Bench::reset(int cycles, bool apb_setup_in_last_cycle) {
  active_bench = this;
  in_reset_ = true;
  for (int c = 0; c < cycles; ++c) {
    dut_->rst_n = 0;

    // Garbage on the inputs, which must not be taken
    dut_->s_syn_tvalid = rng_.chance(0.5);
    dut_->s_syn_tuser = rng_.chance(0.5);
    dut_->s_syn_tlast = rng_.chance(0.5);
    std::vector<uint8_t> noise(geometry_.num_stabs);
    for (auto& bit : noise) bit = rng_.chance(0.5);
    put_bits(dut_->s_syn_tdata, noise);
    dut_->m_frame_tready = rng_.chance(0.5);
    bool setup = apb_setup_in_last_cycle && c == cycles - 1 && !apb_queue_.empty();
    dut_->s_apb_psel = setup;
    dut_->s_apb_penable = 0;
    if (setup) {
      const ApbOp& op = apb_queue_.front();
      dut_->s_apb_pwrite = op.write;
      dut_->s_apb_paddr = op.addr;
      dut_->s_apb_pwdata = op.data;
    }

    if (reset_probe_) {
      dut_->s_syn_tvalid = 1;
      dut_->m_frame_tready = 0;
      if (!setup) {
        dut_->s_apb_psel = 1;
        dut_->s_apb_penable = 1;
        dut_->s_apb_pwrite = rng_.chance(0.5);
        dut_->s_apb_paddr = CQ_REG_WEIGHTS;
        dut_->s_apb_pwdata = CQ_WEIGHTS_VALUE(4, 4);
      }
    }

    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    if (c > 0 || reset_probe_) {
      if (dut_->s_syn_tready) fail("s_syn_tready high during reset");
      if (dut_->m_frame_tvalid) fail("m_frame_tvalid high during reset");
      if (dut_->s_apb_pready) fail("s_apb_pready high during reset");
    }
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    check_assertions();
  }

  // Abandon everything in flight
  in_reset_ = false;
  plan_.clear();
  experiments_.clear();
  accept_actions_.clear();
  expected_.clear();
  log_.clear();
  received_.clear();
  accept_cycle_.clear();
  commit_cycle_.clear();
  words_.clear();
  expected_beats_ = static_cast<size_t>(-1);
  next_beat_ = 0;
  presenting_ = false;
  any_accept_ = false;
  plan_ws_ = plan_wt_ = reg_ws_ = reg_wt_ = 2;
  reg_enable_ = true;
  beats_while_disabled_ = 0;
  prev_frame_valid_ = false;
  prev_frame_taken_ = false;
  stall_cycles_ = 0;
  invalid_received_ = 0;
  expected_errors_ = 0;
  overflow_windows_ = 0;
  idle_cycles_ = 0;
  if (!apb_setup_in_last_cycle) apb_queue_.clear();
  apb_state_ = apb_setup_in_last_cycle && !apb_queue_.empty() ? 2 : 0;
  first_cycle_ = true;
  peels_active_ = 0;
  reset_end_cycle_ = cycle_;
}

// ============================================================================
// One cycle
// ============================================================================
void Bench::drive() {
  dut_->rst_n = 1;

  // Scheduled actions
  while (!cycle_actions_.empty() && cycle_actions_.begin()->first <= cycle_) {
    auto action = cycle_actions_.begin()->second;
    cycle_actions_.erase(cycle_actions_.begin());
    action();
  }

  // Syndrome source
  if (!presenting_ && next_beat_ < static_cast<int>(plan_.size())) {
    PlannedBeat& planned = plan_[next_beat_];
    if (!planned.before_issued) {
      for (const ApbOp& op : planned.before) apb_queue_.push_back(op);
      planned.before_issued = true;
    }
    bool paced = !any_accept_ || planned.interval == 0 || cycle_ >= last_accept_ + planned.interval;
    bool gap = valid_gap_ > 0.0 && rng_.chance(valid_gap_);
    bool writes_done = planned.before.empty() || apb_idle();
    if (writes_done && paced && !gap) presenting_ = true;
  }
  dut_->s_syn_tvalid = presenting_;
  if (presenting_) {
    const cq::SynBeat& beat = plan_[next_beat_].beat;
    put_bits(dut_->s_syn_tdata, beat.outcome);
    dut_->s_syn_tuser = beat.tuser;
    dut_->s_syn_tlast = beat.tlast;
  } else {
    // Idle data is random, which the block must ignore
    std::vector<uint8_t> noise(geometry_.num_stabs);
    for (auto& bit : noise) bit = rng_.chance(0.5);
    put_bits(dut_->s_syn_tdata, noise);
    dut_->s_syn_tuser = rng_.chance(0.5);
    dut_->s_syn_tlast = rng_.chance(0.5);
  }

  // Frame sink
  forced_stall_ = cycle_ < stall_until_;
  bool ready = true;
  switch (ready_mode_) {
    case ReadyMode::Always:
      ready = true;
      break;
    case ReadyMode::Random:
      ready = rng_.chance(ready_probability_);
      break;
    case ReadyMode::Bursty:
      if (burst_left_ <= 0) {
        burst_ready_ = !burst_ready_;
        if (burst_ready_) {
          burst_left_ = 1 + rng_.below(200);
        } else if (rng_.chance(0.1)) {
          burst_left_ = 1 + rng_.below(max_stall_);
        } else {
          burst_left_ = 1 + rng_.below(20);
        }
      }
      --burst_left_;
      ready = burst_ready_;
      break;
  }
  ready_now_ = ready && !forced_stall_;
  dut_->m_frame_tready = ready_now_;

  // APB master
  if (apb_state_ == 0 && !apb_queue_.empty()) apb_state_ = 1;
  if (apb_state_ != 0) {
    const ApbOp& op = apb_queue_.front();
    dut_->s_apb_psel = 1;
    dut_->s_apb_penable = apb_state_ == 2;
    dut_->s_apb_pwrite = op.write;
    dut_->s_apb_paddr = op.addr;
    dut_->s_apb_pwdata = op.data;
    dut_->s_apb_pstrb = op.write ? 0xf : 0;
  } else {
    dut_->s_apb_psel = 0;
    dut_->s_apb_penable = 0;
    dut_->s_apb_pwrite = rng_.chance(0.5);
    dut_->s_apb_paddr = rng_.next() & 0xffc;
    dut_->s_apb_pwdata = rng_.next() & 0xffffffffu;
  }
}

void Bench::sample() {
  bool progress = false;

  // Syndrome handshake
  bool syn_taken = dut_->s_syn_tvalid && dut_->s_syn_tready;
  if (first_cycle_ && check_first_cycle_ && dut_->s_syn_tvalid && !dut_->s_syn_tready) {
    fail("s_syn_tready low in the first cycle after reset");
  }
  if (dut_->s_syn_tvalid && !dut_->s_syn_tready) ++stall_cycles_;
  int taken_beat = -1;
  if (syn_taken) {
    taken_beat = next_beat_;
    const PlannedBeat& planned = plan_[next_beat_];
    PlannedExperiment& experiment = experiments_[planned.experiment];
    if (next_beat_ == experiment.first_beat) {
      experiment.latched_ws = reg_ws_;
      experiment.latched_wt = reg_wt_;
      if (reg_ws_ != experiment.ws || reg_wt_ != experiment.wt) {
        fail("testbench plan: experiment " + std::to_string(planned.experiment) + " starts with weights " +
             std::to_string(reg_ws_) + "/" + std::to_string(reg_wt_) + " instead of " +
             std::to_string(experiment.ws) + "/" + std::to_string(experiment.wt));
      }
    }
    // One beat may still pass in the cycle after the write, none after that
    if (!reg_enable_ && ++beats_while_disabled_ > 1) {
      fail("beat " + std::to_string(next_beat_) + " accepted while CTRL.enable is clear");
    }
    presenting_ = false;
    if (accept_cycle_.size() <= static_cast<size_t>(next_beat_)) accept_cycle_.resize(next_beat_ + 1, 0);
    accept_cycle_[next_beat_] = cycle_;
    ++next_beat_;
    last_accept_ = cycle_;
    any_accept_ = true;
    progress = true;
  }

  // Frame handshake and stream rules
  bool frame_valid = dut_->m_frame_tvalid;
  uint32_t frame_data = dut_->m_frame_tdata;
  bool frame_last = dut_->m_frame_tlast;
  if (prev_frame_valid_ && !prev_frame_taken_) {
    if (!frame_valid) {
      fail("m_frame_tvalid dropped before the word was accepted");
    } else if (frame_data != prev_frame_data_ || frame_last != prev_frame_last_) {
      fail("m_frame word changed while stalled: " + hex(prev_frame_data_) + " -> " + hex(frame_data));
    }
  }
  bool frame_taken = frame_valid && dut_->m_frame_tready;
  prev_frame_valid_ = frame_valid;
  prev_frame_taken_ = frame_taken;
  prev_frame_data_ = frame_data;
  prev_frame_last_ = frame_last;
  if (frame_taken) {
    progress = true;
    words_.push_back(frame_data);
    bool expect_last = static_cast<int>(words_.size()) == geometry_.frame_beats + 1;
    if (frame_last != expect_last) {
      fail("m_frame_tlast " + std::to_string(frame_last) + " on word " + std::to_string(words_.size() - 1) +
           " of segment " + std::to_string(received_.size()));
    }
    if (frame_last || expect_last) {
      std::vector<uint32_t> words;
      words.swap(words_);
      on_segment(words);
    }
  }

  // APB access phase
  if (apb_state_ == 2) {
    if (!dut_->s_apb_pready) {
      fail("s_apb_pready low in an access phase");
    } else {
      ApbOp op = apb_queue_.front();
      apb_queue_.pop_front();
      bool error = dut_->s_apb_pslverr;
      uint32_t data = dut_->s_apb_prdata;
      if (op.expect_error >= 0 && error != (op.expect_error == 1)) {
        fail(std::string("APB ") + (op.write ? "write " : "read ") + hex(op.addr) + ": pslverr " +
             std::to_string(error) + ", expected " + std::to_string(op.expect_error));
      }
      if (op.write && !error && op.addr == CQ_REG_WEIGHTS) {
        reg_ws_ = op.data & 7;
        reg_wt_ = (op.data >> 8) & 7;
      }
      if (op.write && !error && op.addr == CQ_REG_ERRORS) expected_errors_ &= ~op.data;
      if (op.write && !error && op.addr == CQ_REG_CTRL) {
        reg_enable_ = (op.data & CQ_CTRL_ENABLE_MASK) != 0;
        beats_while_disabled_ = 0;
      }
      if (op.write && !error && op.addr == CQ_REG_CNT_CLEAR && (op.data & 1)) {
        stall_cycles_ = 0;
        commit_base_ = static_cast<uint32_t>(received_.size());
      }
      if (op.done) op.done(data, error);
      apb_state_ = 0;
      progress = true;
    }
  } else if (apb_state_ == 1) {
    if (dut_->s_apb_penable) fail("testbench: penable in setup phase");
  }

  if (first_cycle_) {
    first_cycle_ = false;
    if (check_first_cycle_ && apb_state_ == 2 && !dut_->s_apb_pready) {
      fail("APB access not completed in the first cycle after reset");
    }
  }

  // Watchdog
  if (progress) {
    idle_cycles_ = 0;
  } else if (work_left() && !forced_stall_) {
    ++idle_cycles_;
  }

  if (taken_beat >= 0) {
    auto range = accept_actions_.equal_range(taken_beat);
    std::vector<std::function<void()>> actions;
    for (auto it = range.first; it != range.second; ++it) actions.push_back(it->second);
    for (auto& action : actions) action();
  }
}

void Bench::step() {
  active_bench = this;
  drive();
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);
  sample();
  if (apb_state_ == 1) apb_state_ = 2;
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  ++cycle_;
  check_assertions();
}

void Bench::check_assertions() {
  if (context_->errorCount() > assertion_errors_) {
    assertion_errors_ = context_->errorCount();
    if (!stopped_) fail("bound checker assertion failed, see the message above");
    stopped_ = !options_.assert_continue;
  }
}

bool Bench::work_left() const {
  return next_beat_ < static_cast<int>(plan_.size()) || presenting_ || !apb_idle() ||
         received_.size() < expected_.size();
}

// ============================================================================
// Run loops
// ============================================================================
bool Bench::run(uint64_t max_cycles) {
  compute_expected();
  uint64_t end = cycle_ + max_cycles;
  idle_cycles_ = 0;
  while (work_left()) {
    if (cycle_ >= end) {
      fail("run limit of " + std::to_string(max_cycles) + " cycles reached: " + std::to_string(next_beat_) + "/" +
           std::to_string(plan_.size()) + " beats accepted, " + std::to_string(received_.size()) + "/" +
           std::to_string(expected_.size()) + " segments received");
      return false;
    }
    if (idle_cycles_ > static_cast<uint64_t>(options_.watchdog)) {
      fail("watchdog: no progress for " + std::to_string(options_.watchdog) + " cycles at cycle " +
           std::to_string(cycle_) + ": " + std::to_string(next_beat_) + "/" + std::to_string(plan_.size()) +
           " beats accepted, " + std::to_string(received_.size()) + "/" + std::to_string(expected_.size()) +
           " segments received, s_syn_tready " + std::to_string(dut_->s_syn_tready));
      return false;
    }
    step();
    if (failures_ > 50 || stopped_) return false;
  }

  // A few more cycles to catch extra output
  for (int c = 0; c < 200 && !stopped_; ++c) step();
  if (!words_.empty()) fail("partial segment of " + std::to_string(words_.size()) + " words after the end");
  for (const auto& experiment : experiments_) {
    if (experiment.latched_ws < 0) fail("testbench: an experiment was never started");
  }
  return !failed();
}

void Bench::run_cycles(uint64_t cycles) {
  compute_expected();
  for (uint64_t c = 0; c < cycles && !stopped_; ++c) step();
}

bool Bench::run_apb(uint64_t max_cycles) {
  uint64_t end = cycle_ + max_cycles;
  while (!apb_idle()) {
    if (stopped_) return false;
    if (cycle_ >= end) {
      fail("APB queue not drained");
      return false;
    }
    step();
  }
  return true;
}

// ============================================================================
// Scoreboard
// ============================================================================
std::string Bench::describe_segment(int n) const {
  const cq::SegmentOut& segment = expected_.at(n);
  std::ostringstream text;
  text << "segment " << n << " (experiment " << segment.experiment << ", index " << segment.index << ", seq "
       << segment.seq << ", " << (segment.is_seam ? "B_" : "A_") << segment.index / 2 << ")";
  return text.str();
}

void Bench::on_segment(const std::vector<uint32_t>& words) {
  int n = static_cast<int>(received_.size());
  received_.push_back(words);
  commit_cycle_.push_back(cycle_);
  uint32_t status = words.back();
  if (!((status >> CQ_FRAME_VALID_SHIFT) & 1)) ++invalid_received_;

  if (n >= static_cast<int>(expected_.size())) {
    fail("unexpected segment " + std::to_string(n) + " with status " + hex(status));
    return;
  }
  std::vector<uint32_t> expect = expected_[n].beats(geometry_);
  if (expect.size() != words.size()) {
    fail(describe_segment(n) + ": " + std::to_string(words.size()) + " words, expected " +
         std::to_string(expect.size()));
    return;
  }
  for (size_t w = 0; w < words.size(); ++w) {
    if (words[w] != expect[w]) {
      std::ostringstream text;
      text << describe_segment(n) << " word " << w << (w + 1 == words.size() ? " (status)" : "") << ": expected "
           << hex(expect[w]) << " got " << hex(words[w]);
      if (w + 1 < words.size()) {
        int differ = 0;
        for (size_t v = 0; v + 1 < words.size(); ++v) differ += __builtin_popcount(words[v] ^ expect[v]);
        text << ", " << differ << " frame bits differ, status expected " << hex(expect.back()) << " got "
             << hex(words.back());
      }
      fail(text.str());
      break;
    }
  }

  if (expected_[n].last) check_experiment(expected_[n].experiment);
}

void Bench::check_experiment(int experiment) {
  // Segments of this experiment, all valid on the wire
  std::vector<uint8_t> correction(geometry_.num_qubits, 0);
  size_t first = received_.size();
  while (first > 0 && expected_[first - 1].experiment == experiment) --first;
  for (size_t n = first; n < received_.size(); ++n) {
    if (expected_[n].experiment != experiment) continue;
    const std::vector<uint32_t>& words = received_[n];
    if (!((words.back() >> CQ_FRAME_VALID_SHIFT) & 1)) return;
    for (int q = 0; q < geometry_.num_qubits; ++q) {
      correction[q] ^= (words[q / 32] >> (q % 32)) & 1u;
    }
  }
  if (experiment >= static_cast<int>(experiments_.size())) return;
  std::vector<uint8_t> residual = experiments_[experiment].noise.total_data_error();
  for (int q = 0; q < geometry_.num_qubits; ++q) residual[q] ^= correction[q];
  std::vector<uint8_t> syndrome = geometry_.syndrome(residual);
  ++experiments_checked_;
  if (count_ones(syndrome) != 0) {
    fail("experiment " + std::to_string(experiment) + ": residual error has " + std::to_string(count_ones(syndrome)) +
         " syndrome bits set");
  }
  if (geometry_.logical_parity(residual)) {
    ++logical_flips_;

    // The same experiment decoded as one window, for comparison only
    const PlannedExperiment& planned = experiments_[experiment];
    std::vector<uint8_t> whole = cq::decode_whole(geometry_, planned.noise.beats, planned.ws, planned.wt, 1 << 20);
    std::vector<uint8_t> whole_residual = planned.noise.total_data_error();
    for (int q = 0; q < geometry_.num_qubits; ++q) whole_residual[q] ^= whole[q];
    bool whole_flip = geometry_.logical_parity(whole_residual);
    if (!whole_flip) ++window_only_flips_;
    std::printf("  experiment %d (%d rounds, weights %d/%d): logical observable flipped, %s as one window\n",
                experiment, static_cast<int>(planned.noise.beats.size()), planned.ws, planned.wt,
                whole_flip ? "also" : "not");
  }
}

void Bench::check_idle_registers() {
  apb_expect(CQ_REG_STATUS, 0xffff, 0, "STATUS when idle");
  uint32_t segments = static_cast<uint32_t>(received_.size()) - commit_base_;
  apb_expect(CQ_REG_CNT_SEGMENTS, 0xffffffffu, segments, "CNT_SEGMENTS");
  uint32_t invalid = 0;
  for (size_t n = commit_base_; n < received_.size(); ++n) {
    if (!((received_[n].back() >> CQ_FRAME_VALID_SHIFT) & 1)) ++invalid;
  }
  apb_expect(CQ_REG_CNT_INVALID, 0xffffffffu, invalid, "CNT_INVALID");
  apb_expect(CQ_REG_ERRORS, 0xf & ~errors_ignore_, expected_errors_, "ERRORS");
  if (commit_base_ == 0) {
    apb_expect(CQ_REG_CNT_OVERFLOW, 0xffffffffu, static_cast<uint32_t>(overflow_windows_), "CNT_OVERFLOW");
  }
  uint64_t stalls = stall_cycles_;
  apb_read(CQ_REG_CNT_STALL, [this, stalls](uint32_t data, bool) {
    if (data != static_cast<uint32_t>(stalls)) {
      fail("CNT_STALL: expected " + std::to_string(stalls) + " got " + std::to_string(data));
    }
  });
  run_apb(2000);
}

// ============================================================================
// Reporting
// ============================================================================
void Bench::fail(const std::string& message) {
  ++failures_;
  if (messages_ < 12) {
    std::printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
    ++messages_;
  }
}

void Bench::summary(const std::string& name) const {
  int nonzero = 0, bits = 0;
  for (const std::vector<uint32_t>& words : received_) {
    int ones = 0;
    for (size_t w = 0; w + 1 < words.size(); ++w) ones += __builtin_popcount(words[w]);
    nonzero += ones > 0;
    bits += ones;
  }
  std::printf("  %s: %d segments (%d invalid, %d with corrections, %d frame bits), %d experiments checked, "
              "%d logical flips (%d not seen as one window), %llu cycles, %llu stall cycles\n",
              name.c_str(), static_cast<int>(received_.size()), invalid_received_, nonzero, bits,
              experiments_checked_, logical_flips_, window_only_flips_, static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(stall_cycles_));
}

uint64_t Bench::core_latency(const std::string& name) const {
  // A_k is ready when seam k is complete or the experiment ends in core k or seam k
  uint64_t worst = 0;
  double total = 0;
  int count = 0;
  int d = geometry_.d;
  for (size_t n = 0; n < received_.size() && n < expected_.size(); ++n) {
    const cq::SegmentOut& segment = expected_[n];
    if (segment.is_seam) continue;
    const PlannedExperiment& experiment = experiments_.at(segment.experiment);
    int last = experiment.first_beat + static_cast<int>(experiment.noise.beats.size()) - 1;
    int ready_beat = std::min(last, experiment.first_beat + (segment.index + 2) * d - 1);
    if (ready_beat >= static_cast<int>(accept_cycle_.size())) continue;
    uint64_t latency = commit_cycle_[n] - accept_cycle_[ready_beat];
    worst = std::max(worst, latency);
    total += static_cast<double>(latency);
    ++count;
  }
  std::printf("  %s: A_k ready to core status beat over %d cores: mean %.0f, worst %llu cycles\n", name.c_str(), count,
              count ? total / count : 0.0, static_cast<unsigned long long>(worst));
  return worst;
}

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

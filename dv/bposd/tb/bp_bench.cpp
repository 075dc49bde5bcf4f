// ============================================================================
// bp_bench.cpp : drivers, monitors and scoreboard of the BP+OSD testbench
// ============================================================================
#include "bp_bench.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "bits.h"
#include "bp_regs.h"

#if __has_include("Vcq_bposd__Dpi.h")
#include "Vcq_bposd__Dpi.h"
#endif

namespace {

// The bench that is stepping receives the probes' calls
Bench* active_bench = nullptr;

std::string bit_list(const std::vector<uint8_t>& bits) {
  std::ostringstream text;
  int shown = 0;
  for (size_t i = 0; i < bits.size(); ++i) {
    if (!bits[i]) continue;
    if (shown++ < 16) text << (shown > 1 ? "," : "") << i;
  }
  if (shown > 16) text << ",.. (" << shown << " set)";
  if (shown == 0) text << "none";
  return text.str();
}

// Status word fields
bool status_bit(uint32_t status, int bit) { return (status >> bit) & 1u; }
unsigned status_reasons(uint32_t status) { return (status >> cqbp::ST_REASON_LO) & 0x1fu; }
unsigned status_iterations(uint32_t status) { return (status >> cqbp::ST_ITER_LO) & 0x3fu; }

std::string describe_status(uint32_t status) {
  std::ostringstream text;
  text << hex(status) << " (flips " << hex(status & 0xfffu) << ", valid " << status_bit(status, cqbp::ST_VALID)
       << ", last " << status_bit(status, cqbp::ST_LAST) << ", converged " << status_bit(status, cqbp::ST_CONVERGED)
       << ", osd " << status_bit(status, cqbp::ST_OSD_RAN) << ", reasons " << status_reasons(status)
       << ", iterations " << status_iterations(status) << ", segment " << (status >> cqbp::ST_SEGMENT_LO) << ")";
  return text.str();
}

}  // namespace

// ============================================================================
// Probe calls
// ============================================================================
void cq_bp_probe_window_start() {
  if (active_bench) active_bench->on_window_start();
}

void cq_bp_probe_carry(int done, int word0, int word1, int word2) {
  const uint32_t words[3] = {static_cast<uint32_t>(word0), static_cast<uint32_t>(word1),
                             static_cast<uint32_t>(word2)};
  if (active_bench) active_bench->on_carry(done != 0, words);
}

void cq_bp_probe_ring(int accept, int free_valid) {
  if (active_bench) active_bench->on_ring(accept != 0, free_valid != 0);
}

void cq_bp_probe_stream(int start, int source, int sol_done) {
  if (active_bench) active_bench->on_stream(start != 0, source != 0, sol_done != 0);
}

void Bench::on_window_start() { start_now_ = true; }

void Bench::on_ring(bool accept, bool free_valid) {
  if (free_valid) free_cycles_.push_back(cycle_);
  if (accept && free_valid) ++accepts_at_free_;
}

void Bench::on_stream(bool start, bool source, bool sol_done) {
  if (start && source) {
    osd_commit_cycles_.push_back(cycle_);
    if (!sol_done_cycles_.empty() && cycle_ > sol_done_cycles_.back() && cycle_ - sol_done_cycles_.back() <= 8) {
      ++stream_before_start_;
    }
  }
  if (sol_done) sol_done_cycles_.push_back(cycle_);
}

void Bench::on_carry(bool done, const uint32_t words[3]) {
  for (int c = 0; c < M(); ++c) carry_now_[c] = (words[c / 32] >> (c % 32)) & 1u;
  if (done_pending_) commit_carry_.push_back(carry_now_);
  done_pending_ = done;
}

// ============================================================================
// Construction
// ============================================================================
Bench::Bench(const Options& options, uint64_t seed)
    : options_(options),
      build_(cqbp::default_build(CQ_BP_CODE, CQ_BP_CHECK_TYPE)),
      model_(build_),
      rng_(seed * 0x9e3779b97f4a7c15ull + 23),
      context_(new VerilatedContext) {
  std::vector<const char*> argv;
  argv.push_back("tb");
  for (const std::string& arg : options_.args) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  // Assertion failures are counted here and end the test, not the program
  context_->errorLimit(1000000);
  context_->fatalOnError(false);
  dut_.reset(new Vcq_bposd(context_.get(), "dut"));
  carry_now_.assign(M(), 0);
  shadow_.limit = I_MAX();
  cycle_settings_ = shadow_;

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
// Windows of an experiment
// ============================================================================
int Bench::windows_of(int rounds) const {
  int last = rounds - 1;
  if (last <= W() - 1) return 1;
  return (last - W() + 1 + C() - 1) / C() + 1;
}

int Bench::window_last_round(int rounds, int k) const { return std::min(k * C() + W() - 1, rounds - 1); }

int Bench::planned_segments() const { return static_cast<int>(segment_experiment_.size()); }

// ============================================================================
// Plan
// ============================================================================
int Bench::add_experiment(const std::vector<cqbp::Round>& rounds, const std::vector<uint8_t>& data_error,
                          int interval) {
  PlannedExperiment planned;
  planned.rounds = rounds;
  planned.data_error = data_error;
  planned.first_beat = static_cast<int>(plan_.size());
  planned.first_segment = planned_segments();
  planned.windows = windows_of(static_cast<int>(rounds.size()));
  int index = static_cast<int>(experiments_.size());
  for (const cqbp::Round& round : rounds) {
    PlannedBeat beat;
    beat.round = round;
    beat.experiment = index;
    beat.interval = interval;
    plan_.push_back(beat);
  }
  for (int k = 0; k < planned.windows; ++k) segment_experiment_.push_back(index);
  experiments_.push_back(planned);
  return index;
}

int Bench::add_experiment(const cqbp::Experiment& experiment, int interval) {
  return add_experiment(experiment.rounds, experiment.data_error_total, interval);
}

void Bench::apb_before_beat(int beat, const ApbOp& op) { plan_.at(beat).before.push_back(op); }

void Bench::set_interval(int beat, int interval) { plan_.at(beat).interval = interval; }

void Bench::at_accept(int beat, std::function<void()> action) { accept_actions_.emplace(beat, action); }

void Bench::at_cycle(uint64_t when, std::function<void()> action) { cycle_actions_.emplace(when, action); }

void Bench::at_window_start(int window, std::function<void()> action) { start_actions_.emplace(window, action); }

void Bench::set_ready(ReadyMode mode, double probability, int max_stall) {
  ready_mode_ = mode;
  ready_probability_ = probability;
  max_stall_ = max_stall;
  burst_left_ = 0;
}

// ============================================================================
// APB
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

// An address off the map, or a write of a refused LLR or scale value
bool Bench::expected_error(const ApbOp& op) const {
  if (op.addr > bpreg::kLast || (op.addr & 3u) != 0) return true;
  if (!op.write) return false;
  if (op.addr == bpreg::kLlr) {
    int data = op.data & 0xff, meas = (op.data >> 8) & 0xff;
    return data < 1 || data > 127 || meas < 1 || meas > 127;
  }
  if (op.addr == bpreg::kScale) return (op.data & 7u) > 4;
  return false;
}

void Bench::apply_write(const ApbOp& op, bool error) {
  if (!op.write || error) return;
  switch (op.addr) {
    case bpreg::kCtrl:
      enable_ = (op.data & bpreg::kCtrlEnable) != 0;
      shadow_.osd = (op.data & bpreg::kCtrlOsd) != 0;
      break;
    case bpreg::kLlr:
      shadow_.llr_data = op.data & 0xff;
      shadow_.llr_meas = (op.data >> 8) & 0xff;
      break;
    case bpreg::kIterLimit:
      shadow_.limit = stored_limit(op.data);
      break;
    case bpreg::kScale:
      shadow_.scale = op.data & 7;
      break;
    case bpreg::kErrors:
      errors_ &= ~(op.data & 3u);
      break;
    case bpreg::kIrqEnable:
      irq_enable_ = op.data & 3u;
      break;
    case bpreg::kCntClear:
      if (op.data & 1u) counters_ = Counters();
      break;
    default:
      break;
  }
}

// ============================================================================
// Reset
// ============================================================================
void Bench::reset(int cycles, bool access_in_first_cycle) {
  active_bench = this;

  // Segments that came out before the reset are still checked
  for (size_t e = 0; e < experiments_.size(); ++e) {
    if (!experiments_[e].checked && experiments_[e].first_segment < segments_received()) {
      check_experiment(static_cast<int>(e), true);
    }
  }
  if (!words_.empty() && options_.verbose) std::printf("  reset drops %zu frame words\n", words_.size());

  for (int c = 0; c < cycles; ++c) {
    dut_->rst_n = 0;

    // Requests on every port, none of which may be taken
    dut_->s_syn_tvalid = 1;
    dut_->s_syn_tuser = rng_.chance(0.5);
    dut_->s_syn_tlast = rng_.chance(0.5);
    std::vector<uint8_t> noise(M());
    for (auto& bit : noise) bit = rng_.chance(0.5);
    put_bits(dut_->s_syn_tdata, noise);
    dut_->m_frame_tready = rng_.chance(0.5);
    bool setup = access_in_first_cycle && c == cycles - 1 && !apb_queue_.empty();
    if (setup) {
      const ApbOp& op = apb_queue_.front();
      dut_->s_apb_psel = 1;
      dut_->s_apb_penable = 0;
      dut_->s_apb_pwrite = op.write;
      dut_->s_apb_paddr = op.addr;
      dut_->s_apb_pwdata = op.data;
    } else {
      dut_->s_apb_psel = 1;
      dut_->s_apb_penable = c & 1;
      dut_->s_apb_pwrite = 1;
      dut_->s_apb_paddr = bpreg::kCtrl;
      dut_->s_apb_pwdata = 0;
    }

    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    if (dut_->s_syn_tready) fail("s_syn_tready high during reset");
    if (dut_->m_frame_tvalid) fail("m_frame_tvalid high during reset");
    if (dut_->s_apb_pready) fail("s_apb_pready high during reset");
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    start_now_ = false;
    check_assertions();
  }

  // Abandon everything in flight
  plan_.clear();
  experiments_.clear();
  segment_experiment_.clear();
  accept_actions_.clear();
  start_actions_.clear();
  segments_.clear();
  starts_.clear();
  commit_carry_.clear();
  free_cycles_.clear();
  sol_done_cycles_.clear();
  osd_commit_cycles_.clear();
  accepts_at_free_ = stream_before_start_ = 0;
  expected_.clear();
  accept_cycle_.clear();
  words_.clear();
  next_beat_ = 0;
  presenting_ = false;
  any_accept_ = false;
  syn_stalls_ = 0;
  shadow_ = cqbp::Settings();
  shadow_.limit = I_MAX();
  cycle_settings_ = shadow_;
  enable_ = enable_cycle_ = true;
  errors_ = errors_cycle_ = 0;
  irq_enable_ = irq_enable_cycle_ = 0;
  counters_ = Counters();
  event_counts_ = Counters();
  event_errors_ = 0;
  carry_now_.assign(M(), 0);
  done_pending_ = false;
  if (!access_in_first_cycle) apb_queue_.clear();
  apb_state_ = access_in_first_cycle && !apb_queue_.empty() ? 2 : 0;
  check_first_cycle_ = access_in_first_cycle;
  first_cycle_ = true;
  idle_cycles_ = 0;
  reset_end_cycle_ = cycle_;
}

// ============================================================================
// One cycle
// ============================================================================
void Bench::drive() {
  dut_->rst_n = 1;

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
    const cqbp::Round& round = plan_[next_beat_].round;
    put_bits(dut_->s_syn_tdata, round.raw);
    dut_->s_syn_tuser = round.tuser;
    dut_->s_syn_tlast = round.tlast;
  } else {
    std::vector<uint8_t> noise(M());
    for (auto& bit : noise) bit = rng_.chance(0.5);
    put_bits(dut_->s_syn_tdata, noise);
    dut_->s_syn_tuser = rng_.chance(0.5);
    dut_->s_syn_tlast = rng_.chance(0.5);
  }

  // Frame sink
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
        burst_left_ = burst_ready_ ? 1 + rng_.below(200)
                                   : (rng_.chance(0.1) ? 1 + rng_.below(max_stall_) : 1 + rng_.below(20));
      }
      --burst_left_;
      ready = burst_ready_;
      break;
  }
  ready_now_ = ready && !hold_output_;
  dut_->m_frame_tready = ready_now_;

  // APB requester
  if (apb_state_ == 0 && !apb_queue_.empty()) apb_state_ = 1;
  if (apb_state_ != 0) {
    const ApbOp& op = apb_queue_.front();
    dut_->s_apb_psel = 1;
    dut_->s_apb_penable = apb_state_ == 2;
    dut_->s_apb_pwrite = op.write;
    dut_->s_apb_paddr = op.addr;
    dut_->s_apb_pwdata = op.data;
    dut_->s_apb_pstrb = op.write ? static_cast<uint8_t>(rng_.below(16)) : 0;
  } else {
    dut_->s_apb_psel = 0;
    dut_->s_apb_penable = 0;
    dut_->s_apb_pwrite = rng_.chance(0.5);
    dut_->s_apb_paddr = rng_.next() & 0xffc;
    dut_->s_apb_pwdata = static_cast<uint32_t>(rng_.next());
  }
}

void Bench::sample() {
  bool progress = false;

  // Register values in effect during this cycle
  cycle_settings_ = shadow_;
  enable_cycle_ = enable_;
  errors_cycle_ = errors_;
  irq_enable_cycle_ = irq_enable_;
  uint32_t error_events = 0;

  // Last cycle's events reach the counters now, ahead of a clear
  counters_.windows += event_counts_.windows;
  counters_.converged += event_counts_.converged;
  counters_.osd_runs += event_counts_.osd_runs;
  counters_.inconsistent += event_counts_.inconsistent;
  counters_.k_limit += event_counts_.k_limit;
  counters_.row_limit += event_counts_.row_limit;
  counters_.invalid += event_counts_.invalid;
  counters_.iterations += event_counts_.iterations;
  counters_.rounds += event_counts_.rounds;
  event_counts_ = Counters();

  if (dut_->irq != ((errors_cycle_ & irq_enable_cycle_) != 0)) {
    fail("irq " + std::to_string(dut_->irq) + " with ERRORS " + hex(errors_cycle_) + " and IRQ_ENABLE " +
         hex(irq_enable_cycle_));
  }

  // Syndrome handshake
  bool tvalid = dut_->s_syn_tvalid, tready = dut_->s_syn_tready;
  if (tready && !enable_cycle_) fail("s_syn_tready high while CTRL.enable is clear");
  if (first_cycle_ && check_first_cycle_ && tvalid && !tready) fail("s_syn_tready low in the first cycle after reset");
  if (tvalid && !tready) {
    ++syn_stalls_;
    if (require_ready_) fail("s_syn_tready low with a round waiting");
  }
  int taken_beat = -1;
  if (tvalid && tready) {
    taken_beat = next_beat_;
    const cqbp::Round& round = plan_[next_beat_].round;
    if (round.tuser != round.tlast) error_events |= bpreg::kErrProtocol;
    ++event_counts_.rounds;
    presenting_ = false;
    if (accept_cycle_.size() <= static_cast<size_t>(next_beat_)) accept_cycle_.resize(next_beat_ + 1, 0);
    accept_cycle_[next_beat_] = cycle_;
    ++next_beat_;
    last_accept_ = cycle_;
    any_accept_ = true;
    progress = true;
  }

  // Frame handshake
  if (dut_->m_frame_tvalid && dut_->m_frame_tready) {
    progress = true;
    uint32_t data = dut_->m_frame_tdata;
    bool last = dut_->m_frame_tlast;
    words_.push_back(data);
    int beats = static_cast<int>(words_.size());
    if (last != (beats == F() + 1)) {
      fail("m_frame_tlast " + std::to_string(last) + " on beat " + std::to_string(beats - 1) + " of segment " +
           std::to_string(segments_.size()));
    }
    if (last || beats == F() + 1) {
      Segment segment;
      segment.words.swap(words_);
      segment.status_cycle = cycle_;
      segments_.push_back(segment);
      uint32_t status = segments_.back().words.back();
      unsigned reasons = status_reasons(status);
      ++event_counts_.windows;
      event_counts_.converged += status_bit(status, cqbp::ST_CONVERGED);
      event_counts_.osd_runs += status_bit(status, cqbp::ST_OSD_RAN);
      event_counts_.inconsistent += (reasons & cqbp::REASON_INCONSISTENT) != 0;
      event_counts_.k_limit += (reasons & cqbp::REASON_K_LIMIT) != 0;
      event_counts_.row_limit += (reasons & cqbp::REASON_ROW_LIMIT) != 0;
      event_counts_.invalid += reasons != 0;
      event_counts_.iterations += status_iterations(status);
      if (reasons & 0xfu) error_events |= bpreg::kErrDecode;
      on_status(cycle_);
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
      int expect = op.expect_error == -2 ? (expected_error(op) ? 1 : 0) : op.expect_error;
      if (expect >= 0 && error != (expect == 1)) {
        fail(std::string("APB ") + (op.write ? "write " : "read ") + hex(op.addr) +
             (op.write ? " data " + hex(op.data) : std::string()) + ": pslverr " + std::to_string(error) +
             ", expected " + std::to_string(expect));
      }
      apply_write(op, error);
      if (op.done) op.done(data, error);
      apb_state_ = 0;
      progress = true;
    }
  } else if (apb_state_ == 1 && dut_->s_apb_penable) {
    fail("testbench: penable in a setup phase");
  }
  errors_ |= event_errors_;
  event_errors_ = error_events;

  if (first_cycle_) {
    first_cycle_ = false;
    if (check_first_cycle_ && apb_state_ == 2) fail("APB access not completed in the first cycle after reset");
    check_first_cycle_ = false;
  }

  if (start_now_) progress = true;
  if (progress) {
    idle_cycles_ = 0;
  } else if (work_left() && !hold_output_ && enable_) {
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
  start_now_ = false;
  sample();
  if (apb_state_ == 1) apb_state_ = 2;
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);

  // Probe values of the cycle just ended
  if (start_now_) {
    WindowStart start;
    start.cycle = cycle_;
    start.settings = cycle_settings_;
    start.carry = carry_now_;
    starts_.push_back(start);
    int window = static_cast<int>(starts_.size()) - 1;
    if (window >= planned_segments()) fail("window start " + std::to_string(window) + " beyond the planned windows");
    auto range = start_actions_.equal_range(window);
    std::vector<std::function<void()>> actions;
    for (auto it = range.first; it != range.second; ++it) actions.push_back(it->second);
    for (auto& action : actions) action();
  }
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
         segments_received() < planned_segments();
}

// ============================================================================
// Run loops
// ============================================================================
bool Bench::run(uint64_t max_cycles) {
  uint64_t end = cycle_ + max_cycles;
  idle_cycles_ = 0;
  while (work_left()) {
    if (cycle_ >= end) {
      fail("run limit of " + std::to_string(max_cycles) + " cycles reached: " + std::to_string(next_beat_) + "/" +
           std::to_string(plan_.size()) + " rounds accepted, " + std::to_string(segments_received()) + "/" +
           std::to_string(planned_segments()) + " segments received");
      return false;
    }
    if (idle_cycles_ > static_cast<uint64_t>(options_.watchdog)) {
      fail("watchdog: no progress for " + std::to_string(options_.watchdog) + " cycles: " +
           std::to_string(next_beat_) + "/" + std::to_string(plan_.size()) + " rounds accepted, " +
           std::to_string(windows_started()) + " windows started, " + std::to_string(segments_received()) + "/" +
           std::to_string(planned_segments()) + " segments received, s_syn_tready " +
           std::to_string(dut_->s_syn_tready));
      return false;
    }
    step();
    if (failures_ > 40 || stopped_) return false;
  }

  // Time for any extra output to show
  for (int c = 0; c < 300 && !stopped_; ++c) step();
  if (!words_.empty()) fail("partial segment of " + std::to_string(words_.size()) + " words after the end");
  if (segments_received() > planned_segments()) {
    fail(std::to_string(segments_received()) + " segments received, " + std::to_string(planned_segments()) +
         " planned");
  }
  if (windows_started() != segments_received()) {
    fail(std::to_string(windows_started()) + " window starts seen for " + std::to_string(segments_received()) +
         " segments");
  }
  for (size_t e = 0; e < experiments_.size(); ++e) {
    if (!experiments_[e].checked) fail("experiment " + std::to_string(e) + " was never checked");
  }
  if (!experiments_.empty() && experiments_.back().checked) {
    bool zero = std::none_of(carry_now_.begin(), carry_now_.end(), [](uint8_t bit) { return bit != 0; });
    if (!zero) fail("carry " + bit_list(carry_now_) + " left after the final window");
  }
  return !failed();
}

void Bench::run_cycles(uint64_t cycles) {
  for (uint64_t c = 0; c < cycles && !stopped_; ++c) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what) {
  uint64_t end = cycle_ + max_cycles;
  while (!done()) {
    if (stopped_) return false;
    if (cycle_ >= end) {
      fail("timed out after " + std::to_string(max_cycles) + " cycles waiting for " + what);
      return false;
    }
    step();
  }
  return true;
}

bool Bench::run_apb(uint64_t max_cycles) {
  return run_until([this] { return apb_idle(); }, max_cycles, "the APB queue");
}

void Bench::check_idle_registers() {
  bool closed = experiments_.empty() || (next_beat_ == static_cast<int>(plan_.size()));
  if (closed) apb_expect(bpreg::kStatus, 0xffffffffu, 0, "STATUS when idle");
  apb_expect(bpreg::kCntWindows, 0xffffffffu, counters_.windows, "CNT_WINDOWS");
  apb_expect(bpreg::kCntConverged, 0xffffffffu, counters_.converged, "CNT_CONVERGED");
  apb_expect(bpreg::kCntOsdRuns, 0xffffffffu, counters_.osd_runs, "CNT_OSD_RUNS");
  apb_expect(bpreg::kCntOsdInconsist, 0xffffffffu, counters_.inconsistent, "CNT_OSD_INCONSIST");
  apb_expect(bpreg::kCntOsdKLimit, 0xffffffffu, counters_.k_limit, "CNT_OSD_K_LIMIT");
  apb_expect(bpreg::kCntOsdRowLimit, 0xffffffffu, counters_.row_limit, "CNT_OSD_ROW_LIMIT");
  apb_expect(bpreg::kCntInvalid, 0xffffffffu, counters_.invalid, "CNT_INVALID");
  apb_expect(bpreg::kCntIterations, 0xffffffffu, counters_.iterations, "CNT_ITERATIONS");
  apb_expect(bpreg::kCntRounds, 0xffffffffu, counters_.rounds, "CNT_ROUNDS");
  uint32_t errors = errors_;
  apb_expect(bpreg::kErrors, 0xffffffffu, errors, "ERRORS");
  run_apb(2000);
}

// ============================================================================
// Scoreboard
// ============================================================================
std::string Bench::where(int segment) const {
  std::ostringstream text;
  text << "segment " << segment;
  if (segment < planned_segments()) {
    int e = segment_experiment_[segment];
    text << " (experiment " << e << " of " << experiments_[e].rounds.size() << " rounds, window "
         << segment - experiments_[e].first_segment << ")";
  }
  return text.str();
}

void Bench::on_status(uint64_t when) {
  int segment = segments_received() - 1;
  if (segment >= planned_segments()) {
    fail("unexpected " + where(segment) + " with status " + describe_status(segments_.back().words.back()));
    return;
  }
  if (segment >= windows_started()) fail(where(segment) + " came out before its window start was seen");
  (void)when;
  measure(segment);
  int e = segment_experiment_[segment];
  const PlannedExperiment& experiment = experiments_[e];
  if (segment == experiment.first_segment + experiment.windows - 1) check_experiment(e, false);
}

void Bench::measure(int segment) {
  if (segment >= windows_started()) return;
  int e = segment_experiment_[segment];
  const PlannedExperiment& experiment = experiments_[e];
  int k = segment - experiment.first_segment;
  int beat = experiment.first_beat + window_last_round(static_cast<int>(experiment.rounds.size()), k);
  uint64_t status = segments_[segment].status_cycle;
  uint64_t from_start = status - starts_[segment].cycle;
  uint64_t from_round = beat < static_cast<int>(accept_cycle_.size()) ? status - accept_cycle_[beat] : 0;
  ++latency_.windows;
  if (from_start > latency_.start_to_status) {
    latency_.start_to_status = from_start;
    latency_.worst_start_segment = segment;
  }
  if (from_round > latency_.last_round_to_status) {
    latency_.last_round_to_status = from_round;
    latency_.worst_round_segment = segment;
  }
  uint32_t word = segments_[segment].words.back();
  latency_.osd_windows += status_bit(word, cqbp::ST_OSD_RAN);
  latency_.final_windows += status_bit(word, cqbp::ST_LAST);
  if (enforce_latency_) {
    if (from_start > static_cast<uint64_t>(cqbp::kBudget)) {
      fail(where(segment) + ": status beat " + std::to_string(from_start) + " cycles after the window start");
    }
    if (from_round > 2400) {
      fail(where(segment) + ": status beat " + std::to_string(from_round) + " cycles after the last round");
    }
  }
}

void Bench::check_experiment(int e, bool partial) {
  PlannedExperiment& experiment = experiments_[e];
  experiment.checked = true;
  int base = experiment.first_segment;
  std::vector<cqbp::Round> rounds = experiment.rounds;
  if (partial) {
    int arrived = std::max(0, std::min(next_beat_ - experiment.first_beat, static_cast<int>(rounds.size())));
    rounds.resize(arrived);
  }
  auto settings = [this, base](int sequence) {
    int window = base + sequence;
    return window < windows_started() ? starts_[window].settings : shadow_;
  };
  std::vector<cqbp::WindowResult> results = model_.decode_experiment(rounds, settings);
  if (!partial && static_cast<int>(results.size()) != experiment.windows) {
    fail("testbench: model gives " + std::to_string(results.size()) + " windows for experiment " +
         std::to_string(e) + ", planned " + std::to_string(experiment.windows));
  }
  if (options_.mutate && !results.empty() && e == 0) results[results.size() / 2].beats[0] ^= 1u;
  if (expected_.size() < static_cast<size_t>(base) + results.size()) expected_.resize(base + results.size());

  bool all_valid = true;
  std::vector<uint8_t> total(N(), 0);
  for (size_t k = 0; k < results.size(); ++k) {
    int segment = base + static_cast<int>(k);
    const cqbp::WindowResult& result = results[k];
    expected_[segment] = result;
    if (segment >= segments_received()) {
      all_valid = false;
      continue;
    }
    ++windows_checked_;
    const std::vector<uint32_t>& words = segments_[segment].words;
    if (words != result.beats) {
      std::ostringstream text;
      text << where(segment) << ":";
      for (size_t w = 0; w < result.beats.size() && w < words.size(); ++w) {
        if (words[w] == result.beats[w]) continue;
        bool status = w + 1 == result.beats.size();
        text << " word " << w << (status ? " (status)" : "") << " expected "
             << (status ? describe_status(result.beats[w]) : hex(result.beats[w])) << " got "
             << (status ? describe_status(words[w]) : hex(words[w])) << ";";
      }
      text << " settings llr " << result.settings.llr_data << "/" << result.settings.llr_meas << " limit "
           << result.settings.limit << " scale " << result.settings.scale << " osd " << result.settings.osd;
      fail(text.str());
    }

    // Carry into this window, then out of it
    if (segment < windows_started()) {
      std::vector<uint8_t> into = k == 0 ? std::vector<uint8_t>(M(), 0) : results[k - 1].carry;
      carries_nonzero_ += count_ones(into) > 0;
      if (starts_[segment].carry != into) {
        fail(where(segment) + ": carry at the window start " + bit_list(starts_[segment].carry) + ", expected " +
             bit_list(into));
      }
    }
    if (segment < static_cast<int>(commit_carry_.size()) && commit_carry_[segment] != result.carry) {
      fail(where(segment) + ": carry after the commit " + bit_list(commit_carry_[segment]) + ", expected " +
           bit_list(result.carry));
    }

    // Outcome tally
    tally_.converged += result.converged;
    tally_.osd += result.osd_ran;
    tally_.osd_ok += result.osd_ran && result.reasons == 0;
    tally_.inconsistent += (result.reasons & cqbp::REASON_INCONSISTENT) != 0;
    tally_.k_limit += (result.reasons & cqbp::REASON_K_LIMIT) != 0;
    tally_.row_limit += (result.reasons & cqbp::REASON_ROW_LIMIT) != 0;
    tally_.unconverged += (result.reasons & cqbp::REASON_UNCONVERGED) != 0;
    tally_.protocol += (result.reasons & cqbp::REASON_PROTOCOL) != 0;
    tally_.final_windows += result.final;
    tally_.stop_e += result.osd_ran && result.stop_reason == cqbp::STOP_E;
    tally_.iteration_one += result.converged && result.iterations == 1;

    // Received frame bits of the experiment
    uint32_t status = words.back();
    if (!status_bit(status, cqbp::ST_VALID)) all_valid = false;
    for (int q = 0; q < N() && q / 32 + 1 < static_cast<int>(words.size()); ++q) {
      total[q] ^= (words[q / 32] >> (q % 32)) & 1u;
    }
  }
  if (partial) return;

  // Residual of a valid experiment: no syndrome. A logical flip with every
  // frame bit matching the model is the decoder's own failure, so it is
  // counted and printed, not failed.
  ++experiments_checked_;
  if (!all_valid) return;
  std::vector<uint8_t> residual = experiment.data_error;
  for (int q = 0; q < N(); ++q) residual[q] ^= total[q];
  ++experiments_residual_;
  std::vector<uint8_t> syndrome = model_.syndrome(residual);
  if (count_ones(syndrome) != 0) {
    fail("experiment " + std::to_string(e) + " of " + std::to_string(experiment.rounds.size()) +
         " rounds: residual syndrome " + bit_list(syndrome));
  }
  unsigned flips = model_.logical_flips(residual);
  if (flips != 0) {
    ++logical_flips_;
    std::printf("  experiment %d of %zu rounds: residual flips logicals %s, as the model's frames do\n", e,
                experiment.rounds.size(), hex(flips).c_str());
  }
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
  std::printf("  %s: %d segments, %d windows checked (%d converged, %d at iteration 1, %d OSD of which %d valid, "
              "%d inconsistent, %d K limit, %d row limit, %d stopped at E_MAX, %d unconverged, %d protocol, "
              "%d final), %d nonzero carries, %d experiments, %d logical flips, %llu cycles, %llu s_syn stall cycles\n",
              name.c_str(), segments_received(), windows_checked_, tally_.converged, tally_.iteration_one, tally_.osd,
              tally_.osd_ok, tally_.inconsistent, tally_.k_limit, tally_.row_limit, tally_.stop_e, tally_.unconverged,
              tally_.protocol, tally_.final_windows, carries_nonzero_, experiments_checked_, logical_flips_,
              static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(syn_stalls_));
}

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

// ============================================================================
// seq_bench.cpp : lockstep comparison, agents and records
// ============================================================================
#include "seq_bench.h"

#include <cinttypes>
#include <cstdio>

namespace {

std::string hex(uint64_t value, int digits) {
  char text[40];
  std::snprintf(text, sizeof(text), "0x%0*" PRIx64, digits, value);
  return text;
}

std::string hex_round(const Round& round, bool tuser, bool tlast) {
  std::string text = "{tlast " + std::to_string(tlast) + ", tuser " + std::to_string(tuser) + ", 0x";
  char word[16];
  for (int w = 4; w >= 0; --w) {
    std::snprintf(word, sizeof(word), w == 4 ? "%04x" : "%08x", round[w]);
    text += word;
  }
  return text + "}";
}

std::string bit(bool value) { return value ? "1" : "0"; }

}  // namespace

// ============================================================================
// Construction
// ============================================================================
SeqBench::SeqBench(const Options& options, const std::string& test, uint64_t seed)
    : options_(options), test_(test), seed_(seed), rng_(seed * 0x9e3779b97f4a7c15ull + 29) {
  dut_ = make_dut(options, seed);
  if (reference_is_separate()) ref_ = make_reference(options);
  decoder_x.ready.set(ReadyGen::Always);
  decoder_z.ready.set(ReadyGen::Always);
}

SeqBench::~SeqBench() {
  if (dut_) dut_->finish();
}

// ============================================================================
// Failures
// ============================================================================
void SeqBench::fail(const std::string& message) {
  ++failures_;
  if (messages_ < 10) {
    std::printf("  %s seed %" PRIu64 " cycle %" PRIu64 ": %s\n", test_.c_str(), seed_, now_, message.c_str());
    ++messages_;
  }
  std::fflush(stdout);
}

void SeqBench::mismatch(const std::string& port, const std::string& expected, const std::string& got) {
  ++failures_;
  std::printf("  MISMATCH test %s seed %" PRIu64 " cycle %" PRIu64 "%s port %s expected %s got %s\n", test_.c_str(),
              seed_, now_, in_reset_ ? " (in reset)" : "", port.c_str(), expected.c_str(), got.c_str());
  std::fflush(stdout);
  if (++mismatches_ > options_.keep_going) stopped_ = true;
}

void SeqBench::note(const std::string& text) const {
  std::printf("  %s: %s\n", test_.c_str(), text.c_str());
  std::fflush(stdout);
}

// ============================================================================
// Register access
// ============================================================================
void SeqBench::write(uint32_t addr, uint32_t data, int expect_error) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.expect_error = expect_error;
  apb.push(op);
}

void SeqBench::read(uint32_t addr, std::function<void(uint32_t, bool, uint64_t)> done, int expect_error) {
  ApbOp op;
  op.addr = addr;
  op.expect_error = expect_error;
  op.done = done;
  apb.push(op);
}

void SeqBench::expect(uint32_t addr, uint32_t mask, uint32_t value, const std::string& what) {
  read(addr, [this, addr, mask, value, what](uint32_t data, bool, uint64_t) {
    if ((data & mask) != (value & mask))
      fail("register " + what + " at " + hex(addr, 3) + ": expected " + hex(value & mask, 8) + " got " +
           hex(data & mask, 8));
  });
}

uint32_t SeqBench::read_now(uint32_t addr, bool* error) {
  uint32_t value = 0;
  bool done = false;
  ApbOp op;
  op.addr = addr;
  op.done = [&](uint32_t data, bool err, uint64_t) {
    value = data;
    if (error) *error = err;
    done = true;
  };
  apb.push(op);
  run_until([&] { return done; }, 4000, "register read");
  return value;
}

void SeqBench::load_program(const seqasm::Program& program) {
  write(seqreg::PROG_ADDR, program.base());
  for (uint64_t word : program.words()) {
    write(seqreg::PROG_WDATA_LO, static_cast<uint32_t>(word));
    write(seqreg::PROG_WDATA_HI, static_cast<uint32_t>(word >> 32));
  }
  run_apb(program.size() * 8 + 100);
}

void SeqBench::load_map(const FeedMap& map) {
  write(seqreg::MAP_ADDR, 0);
  for (int f = 0; f < kFeedlines; ++f) {
    std::array<uint32_t, 3> entry = map.entry(f);
    write(seqreg::MAP_WDATA0, entry[0]);
    write(seqreg::MAP_WDATA1, entry[1]);
    write(seqreg::MAP_WDATA2, entry[2]);
  }
  fabric.set_map(map);
  run_apb(kFeedlines * 12 + 100);
}

void SeqBench::run_program(uint32_t start_pc) {
  write(seqreg::START_PC, start_pc);
  ApbOp op;
  op.write = true;
  op.addr = seqreg::CTRL;
  op.data = seqreg::CTRL_RUN;
  op.expect_error = 0;
  op.done = [this](uint32_t, bool, uint64_t cycle) { last_access_ = cycle; };
  apb.push(op);
}

void SeqBench::abort() {
  ApbOp op;
  op.write = true;
  op.addr = seqreg::CTRL;
  op.data = seqreg::CTRL_ABORT;
  op.expect_error = 0;
  op.done = [this](uint32_t, bool, uint64_t cycle) { last_access_ = cycle; };
  apb.push(op);
}

// ============================================================================
// Reset
// ============================================================================
void SeqBench::clear_agents() {
  fabric.clear_in_flight();
  PlannedExperiment* open = nullptr;
  if (fabric.current_experiment() < static_cast<int>(fabric.experiments().size()))
    open = &fabric.experiments()[fabric.current_experiment()];
  if (open && open->syndrome_seen > 0) fabric.abandon_experiment();
  experiment_base_ = fabric.current_experiment();
  decoder_x.clear_in_flight();
  decoder_z.clear_in_flight();
  commands_.clear();
  results_.clear();
  cmd_presenting_ = result_presenting_ = false;
  held_cmd_ = held_result_ = held_syn_x_ = held_syn_z_ = Held{};
  actions_.clear();
}

void SeqBench::check_reset_outputs(const SeqOutputs& out) {
  const char* high = nullptr;
  if (out.m_cmd_tvalid) high = "m_cmd_tvalid";
  if (out.s_meas_tready) high = "s_meas_tready";
  if (out.m_syn_x_tvalid) high = "m_syn_x_tvalid";
  if (out.m_syn_z_tvalid) high = "m_syn_z_tvalid";
  if (out.s_frame_x_tready) high = "s_frame_x_tready";
  if (out.s_frame_z_tready) high = "s_frame_z_tready";
  if (out.m_result_tvalid) high = "m_result_tvalid";
  if (out.pready) high = "s_apb_pready";
  if (high) mismatch(high, "0 in reset", "1");
}

// Garbage on every input, with every valid high, none of which may be taken.
// With an APB access queued, its setup phase is placed in the last reset
// cycle, so it completes in the first cycle after reset. The outputs are
// checked against their reset values in every reset cycle, the first one
// included, because a reset of one cycle has no other. The model resets in
// full at that one edge.
void SeqBench::reset(int cycles, bool access_in_first_cycle) {
  in_reset_ = true;
  if (!access_in_first_cycle) apb.clear();
  bool keep_access = !apb.idle();
  for (int c = 0; c < cycles && !stopped_; ++c) {
    SeqInputs in;
    in.rst_n = false;
    in.m_cmd_tready = rng_.chance(0.5);
    in.s_meas_tvalid = true;
    in.s_meas_tdata = static_cast<uint32_t>(rng_.next());
    in.m_syn_x_tready = rng_.chance(0.5);
    in.m_syn_z_tready = rng_.chance(0.5);
    in.s_frame_x_tvalid = true;
    in.s_frame_x_tdata = static_cast<uint32_t>(rng_.next());
    in.s_frame_x_tlast = rng_.chance(0.5);
    in.s_frame_z_tvalid = true;
    in.s_frame_z_tdata = static_cast<uint32_t>(rng_.next());
    in.s_frame_z_tlast = rng_.chance(0.5);
    in.m_result_tready = rng_.chance(0.5);
    in.psel = true;
    in.penable = rng_.chance(0.5);
    in.pwrite = rng_.chance(0.5);
    in.paddr = seqreg::CTRL;
    in.pwdata = seqreg::CTRL_RUN;
    in.pstrb = 0xf;
    if (keep_access && c == cycles - 1) {
      apb.clear_state_for_setup();
      apb.drive(in, rng_);
    }
    dut_->apply(in);
    if (ref_) ref_->apply(in);
    SeqOutputs out = dut_->outputs();
    check_reset_outputs(out);
    dut_->clock();
    if (ref_) ref_->clock();
    check_assertions();
    ++total_;
  }
  if (keep_access) apb.enter_access();
  in_reset_ = false;
  now_ = 0;
  lagged_value_.fill(0);
  lagged_changed_.fill(-2 * seqreg::kEventLag);
  irq_value_ = false;
  irq_changed_ = -2 * seqreg::kEventLag;
  clear_agents();
}

// ============================================================================
// One cycle
// ============================================================================
void SeqBench::check_assertions() {
  int errors = dut_->assertion_errors();
  if (errors > assertion_errors_) {
    assertion_errors_ = errors;
    fail(std::string("bound checker assertion failed") + (in_reset_ ? " in reset" : "") + ", see the message above");
    stopped_ = true;
  }
}

void SeqBench::step() {
  if (stopped_) return;
  while (!actions_.empty() && actions_.begin()->first <= now_) {
    auto action = actions_.begin()->second;
    actions_.erase(actions_.begin());
    action();
  }

  SeqInputs in;
  in.rst_n = true;
  in.m_cmd_tready = cmd_ready.next(rng_, now_);
  in.m_result_tready = result_ready.next(rng_, now_);
  fabric.drive(in, rng_, now_);
  decoder_x.drive(in, rng_, now_);
  decoder_z.drive(in, rng_, now_);
  apb.drive(in, rng_);
  if (override_inputs) override_inputs(in);

  dut_->apply(in);
  SeqOutputs out = dut_->outputs();
  if (ref_) {
    ref_->apply(in);
    SeqOutputs expected = ref_->outputs();
    track_lagged(expected);
    compare(in, out, expected);
  }
  if (!stopped_) observe(in, out);

  dut_->clock();
  if (ref_) ref_->clock();
  check_assertions();
  ++now_;
  ++total_;
}

// ----------------------------------------------------------------------------
// Registers and irq behind their events
// ----------------------------------------------------------------------------
// The model shows an event in the cycle after it and the block within six
// cycles, so these values are compared only once the model has held them for
// six cycles. The closing reads, taken with the block idle, compare exactly.
void SeqBench::track_lagged(const SeqOutputs& ref) {
  int64_t t = static_cast<int64_t>(now_);
  for (int i = 0; i < seqreg::kLaggedCount; ++i) {
    uint32_t value = ref_->peek(seqreg::kLaggedReads[i]);
    if (value != lagged_value_[i]) {
      lagged_value_[i] = value;
      lagged_changed_[i] = t;
    }
  }
  if (ref.irq != irq_value_) {
    irq_value_ = ref.irq;
    irq_changed_ = t;
  }
}

bool SeqBench::settled(int64_t changed) const {
  return static_cast<int64_t>(now_) >= changed + seqreg::kEventLag - 1;
}

int SeqBench::lagged_index(uint32_t addr) const {
  for (int i = 0; i < seqreg::kLaggedCount; ++i)
    if (seqreg::kLaggedReads[i] == addr) return i;
  return -1;
}

// ----------------------------------------------------------------------------
// Port comparison
// ----------------------------------------------------------------------------
void SeqBench::compare(const SeqInputs& in, const SeqOutputs& got, const SeqOutputs& exp) {
  if (stopped_) return;
  auto one = [this](const char* port, uint64_t e, uint64_t g, int digits) {
    if (e != g && !stopped_) mismatch(port, hex(e, digits), hex(g, digits));
  };
  one("m_cmd_tvalid", exp.m_cmd_tvalid, got.m_cmd_tvalid, 1);
  if (exp.m_cmd_tvalid) one("m_cmd_tdata", exp.m_cmd_tdata, got.m_cmd_tdata, 16);
  one("s_meas_tready", exp.s_meas_tready, got.s_meas_tready, 1);

  one("m_syn_x_tvalid", exp.m_syn_x_tvalid, got.m_syn_x_tvalid, 1);
  if (exp.m_syn_x_tvalid && !stopped_ &&
      (exp.m_syn_x_tdata != got.m_syn_x_tdata || exp.m_syn_x_tuser != got.m_syn_x_tuser ||
       exp.m_syn_x_tlast != got.m_syn_x_tlast))
    mismatch("m_syn_x", hex_round(exp.m_syn_x_tdata, exp.m_syn_x_tuser, exp.m_syn_x_tlast),
             hex_round(got.m_syn_x_tdata, got.m_syn_x_tuser, got.m_syn_x_tlast));
  one("m_syn_z_tvalid", exp.m_syn_z_tvalid, got.m_syn_z_tvalid, 1);
  if (exp.m_syn_z_tvalid && !stopped_ &&
      (exp.m_syn_z_tdata != got.m_syn_z_tdata || exp.m_syn_z_tuser != got.m_syn_z_tuser ||
       exp.m_syn_z_tlast != got.m_syn_z_tlast))
    mismatch("m_syn_z", hex_round(exp.m_syn_z_tdata, exp.m_syn_z_tuser, exp.m_syn_z_tlast),
             hex_round(got.m_syn_z_tdata, got.m_syn_z_tuser, got.m_syn_z_tlast));

  one("s_frame_x_tready", exp.s_frame_x_tready, got.s_frame_x_tready, 1);
  one("s_frame_z_tready", exp.s_frame_z_tready, got.s_frame_z_tready, 1);
  one("m_result_tvalid", exp.m_result_tvalid, got.m_result_tvalid, 1);
  if (exp.m_result_tvalid) one("m_result_tdata", exp.m_result_tdata, got.m_result_tdata, 16);

  one("s_apb_pready", exp.pready, got.pready, 1);
  if (in.psel && in.penable && exp.pready) {
    one("s_apb_pslverr", exp.pslverr, got.pslverr, 1);
    int lagged = lagged_index(in.paddr);
    bool compared = lagged < 0 || settled(lagged_changed_[lagged]);
    if (exact_reads_ && !compared) {
      ++unsettled_closing_;
      compared = true;
    }
    if (!in.pwrite && compared) {
      std::string port = "s_apb_prdata (read of " + hex(in.paddr, 3) + ")";
      one(port.c_str(), exp.prdata, got.prdata, 8);
    }
  }
  if (settled(irq_changed_)) one("irq", exp.irq, got.irq, 1);
}

void SeqBench::check_stream(const char* port, Held& held, bool valid, bool ready, uint64_t data, const Round& round) {
  if (held.valid && (!valid || data != held.data || round != held.round))
    fail(std::string(port) + " withdrawn or changed while waiting for ready");
  held.valid = valid && !ready;
  held.data = data;
  held.round = round;
}

void SeqBench::observe(const SeqInputs& in, const SeqOutputs& out) {
  const Round none{};
  check_stream("m_cmd", held_cmd_, out.m_cmd_tvalid, in.m_cmd_tready, out.m_cmd_tdata, none);
  check_stream("m_result", held_result_, out.m_result_tvalid, in.m_result_tready, out.m_result_tdata, none);
  check_stream("m_syn_x", held_syn_x_, out.m_syn_x_tvalid, in.m_syn_x_tready,
               out.m_syn_x_tuser | static_cast<uint64_t>(out.m_syn_x_tlast) << 1, out.m_syn_x_tdata);
  check_stream("m_syn_z", held_syn_z_, out.m_syn_z_tvalid, in.m_syn_z_tready,
               out.m_syn_z_tuser | static_cast<uint64_t>(out.m_syn_z_tlast) << 1, out.m_syn_z_tdata);

  if (out.m_cmd_tvalid && !cmd_presenting_) {
    commands_.push_back({out.m_cmd_tdata, now_, 0});
    cmd_presenting_ = true;
  }
  if (out.m_cmd_tvalid && in.m_cmd_tready) {
    commands_.back().accepted = now_;
    cmd_presenting_ = false;
  }
  if (out.m_result_tvalid && !result_presenting_) {
    results_.push_back({out.m_result_tdata, now_, 0});
    result_presenting_ = true;
  }
  if (out.m_result_tvalid && in.m_result_tready) {
    results_.back().accepted = now_;
    result_presenting_ = false;
  }

  fabric.observe(in, out, rng_, now_);
  decoder_x.observe(in, out, now_);
  decoder_z.observe(in, out, now_);
  if (in.psel && in.penable && out.pready) last_access_ = now_;
  std::string problem = apb.observe(in, out, now_);
  if (!problem.empty()) fail(problem);
  for (auto& monitor : monitors) monitor(in, out, now_);
}

// ============================================================================
// Run loops
// ============================================================================
void SeqBench::run_cycles(uint64_t cycles) {
  for (uint64_t c = 0; c < cycles && !stopped_; ++c) step();
}

bool SeqBench::run_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what) {
  if (options_.watchdog > 0) max_cycles = static_cast<uint64_t>(options_.watchdog);
  uint64_t end = now_ + max_cycles;
  while (!stopped_ && !done()) {
    if (now_ >= end) {
      fail("watchdog: " + what + " not done after " + std::to_string(max_cycles) + " cycles");
      stopped_ = true;
      watchdog_fired_ = true;
      return false;
    }
    step();
  }
  return !stopped_;
}

bool SeqBench::run_apb(uint64_t max_cycles) {
  return run_until([this] { return apb.idle(); }, max_cycles, "APB queue");
}

bool SeqBench::wait_stopped(uint64_t max_cycles) {
  uint32_t status = seqreg::STATUS_RUNNING;
  bool pending = false;
  uint64_t next_poll = now_;
  return run_until(
      [&] {
        if (!pending && now_ >= next_poll && apb.idle()) {
          pending = true;
          read(seqreg::STATUS, [&](uint32_t data, bool, uint64_t) {
            status = data;
            pending = false;
            next_poll = now_ + 200;
          });
        }
        return !pending && (status & (seqreg::STATUS_RUNNING | seqreg::STATUS_BUSY)) == 0;
      },
      max_cycles, "core stop");
}

// Polls STATUS until the core has stopped, no experiment is open and every
// expected result is out; held frames are released once the core stops.
bool SeqBench::finish_program(int results, uint64_t max_cycles) {
  uint32_t status = seqreg::STATUS_RUNNING;
  bool pending = false;
  uint64_t next_poll = now_;
  bool ok = run_until(
      [&] {
        if (!pending && now_ >= next_poll && apb.idle()) {
          pending = true;
          read(seqreg::STATUS, [&](uint32_t data, bool, uint64_t) {
            status = data;
            pending = false;
            next_poll = now_ + 200;
          });
        }
        bool stopped_core = (status & (seqreg::STATUS_RUNNING | seqreg::STATUS_BUSY | seqreg::STATUS_OPEN)) == 0;
        if (stopped_core) {
          decoder_x.flush();
          decoder_z.flush();
        }
        return !pending && stopped_core && static_cast<int>(results_.size()) >= results && !result_presenting_ &&
               fabric.idle() && decoder_x.idle() && decoder_z.idle();
      },
      max_cycles, "program end and " + std::to_string(results) + " results");
  if (!ok) {
    if (watchdog_fired_)
      note("at the watchdog: " + std::to_string(results_.size()) + " results, status " + hex(status, 8) +
           ", fabric " + (fabric.idle() ? "idle" : "busy") + ", frames X " + (decoder_x.idle() ? "idle" : "pending") +
           ", frames Z " + (decoder_z.idle() ? "idle" : "pending"));
    return false;
  }
  run_cycles(50);
  if (static_cast<int>(results_.size()) != results)
    fail("expected " + std::to_string(results) + " results, got " + std::to_string(results_.size()));
  return !stopped_;
}

void SeqBench::closing_reads() {
  exact_reads_ = true;
  unsettled_closing_ = 0;
  for (uint32_t addr : seqreg::kClosingReads) read(addr, nullptr);
  for (int w = 0; w < kSnapWords; ++w) {
    read(seqreg::SNAP_Z + 4 * w, nullptr);
    read(seqreg::SNAP_X + 4 * w, nullptr);
  }
  run_apb(4000);
  exact_reads_ = false;
  if (unsettled_closing_ > 0)
    fail(std::to_string(unsettled_closing_) + " closing reads of counters or ERRORS came within six cycles of a " +
         "change in the model, so the block was not idle");
}

// ============================================================================
// Rounds and logicals against the noise
// ============================================================================
// The decoder of the basis type must see the generator's rounds, and the
// other decoder the same rounds with round 0 XORed out. The closing word of
// the other type repeats its last syndrome word.
void SeqBench::check_rounds_and_logicals() {
  const std::vector<PlannedExperiment>& planned = fabric.experiments();
  int checked = 0;
  for (size_t k = 0;; ++k) {
    size_t index = experiment_base_ + k;
    if (index >= planned.size()) break;
    const PlannedExperiment& exp = planned[index];
    if (exp.disturbed || !exp.final_seen || exp.syndrome_seen != exp.rounds) continue;
    for (int type = 0; type < 2; ++type) {
      const DecoderStandIn& decoder = type == 0 ? decoder_z : decoder_x;
      if (k >= decoder.experiments().size()) continue;
      const std::vector<ReceivedRound>& got = decoder.experiments()[k];
      if (got.empty() || !(got.back().tuser && got.back().tlast)) continue;
      const cq::NoisyExperiment& noise = type == 0 ? exp.noise_z : exp.noise_x;
      bool basis_type = exp.basis == type;
      std::string name = std::string(type == 0 ? "Z" : "X") + "-check rounds of experiment " + std::to_string(k);
      if (got.size() != static_cast<size_t>(exp.rounds + 1)) {
        fail(name + ": " + std::to_string(got.size()) + " rounds, expected " + std::to_string(exp.rounds + 1));
        continue;
      }
      for (int r = 0; r <= exp.rounds; ++r) {
        Round want{};
        bool closing = r == exp.rounds;
        if (basis_type || !closing) {
          for (int s = 0; s < kStabs; ++s) {
            bool value = noise.beats[r].outcome[s];
            if (!basis_type) value ^= noise.beats[0].outcome[s];
            set_round_bit(want, s, value);
          }
        } else if (r > 0) {
          want = got[r - 1].word;
        }
        if (got[r].word != want || got[r].tuser != closing || got[r].tlast != closing) {
          fail(name + " round " + std::to_string(r) + ": expected " + hex_round(want, closing, closing) + " got " +
               hex_round(got[r].word, got[r].tuser, got[r].tlast));
          break;
        }
      }
    }

    // Corrected logical of a valid result
    if (k < results_.size()) {
      uint64_t word = results_[k].word;
      if (seqreg::result_experiment(word) != (k & 0xffff) || !seqreg::result_valid(word) ||
          seqreg::result_aborted(word))
        continue;
      int type = exp.basis;
      cq::Geometry geometry(kD, type);
      const cq::NoisyExperiment& noise = type == 0 ? exp.noise_z : exp.noise_x;
      bool raw = geometry.logical_parity(noise.total_data_error());
      std::vector<cq::SegmentOut> segments = cq::decode_stream(geometry, noise.beats, {{2, 2}});
      bool residual = raw ^ geometry.logical_parity(cq::total_correction(geometry, segments));
      if (seqreg::result_raw(word) != raw)
        fail("experiment " + std::to_string(k) + ": raw logical " + bit(seqreg::result_raw(word)) +
             ", injected error gives " + bit(raw));
      if (seqreg::result_corrected(word) != residual)
        fail("experiment " + std::to_string(k) + ": corrected logical " + bit(seqreg::result_corrected(word)) +
             ", decoding the injected error gives " + bit(residual));
      logical_failures_ += residual;
      ++checked;
    }
  }
  if (options_.verbose) note(std::to_string(checked) + " experiments checked against the noise");
}

// ============================================================================
// Registry
// ============================================================================
std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> tests;
  return tests;
}

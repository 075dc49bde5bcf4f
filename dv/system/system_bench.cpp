// ============================================================================
// system_bench.cpp : system testbench harness, fabric and checks
// ============================================================================
#include "system_bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstring>

#include "cq_regs.h"

#ifdef CQ_SYSTEM_SEQ_RTL
#include "Vcq_system_top__Dpi.h"
#else
#include "Vcq_system_pair__Dpi.h"
#endif

// ============================================================================
// Checker events
// ============================================================================
// The decoder's cover checkers report engine and peel events, which only the
// decoder's own testbench counts.
void cq_dv_engine_event(int, int) {}
void cq_dv_peel_event(int) {}

// ============================================================================
// Words
// ============================================================================
std::string word_hex(const Word& word) {
  char text[64];
  std::snprintf(text, sizeof(text), "%04x_%08x_%08x_%08x_%08x", word[4] & 0xffff, word[3], word[2], word[1],
                word[0]);
  return text;
}

namespace {

Word word_of(const std::vector<uint8_t>& bits) {
  Word word{};
  for (size_t s = 0; s < bits.size(); ++s) set_word_bit(word, static_cast<int>(s), bits[s]);
  return word;
}

std::vector<uint8_t> bits_of(const Word& word) {
  std::vector<uint8_t> bits(kStabs);
  for (int s = 0; s < kStabs; ++s) bits[s] = word_bit(word, s);
  return bits;
}

Word word_xor(const Word& a, const Word& b) {
  Word out;
  for (int i = 0; i < 5; ++i) out[i] = a[i] ^ b[i];
  return out;
}

const char* type_name(int type) { return type == kTypeZ ? "Z-check" : "X-check"; }

}  // namespace

// ============================================================================
// APB master
// ============================================================================
void ApbMaster::drive(ApbWires& wires) {
  if (state_ == 0 && !queue_.empty()) state_ = 1;
  wires.psel = state_ != 0;
  wires.penable = state_ == 2;
  if (state_ != 0) {
    const ApbOp& op = queue_.front();
    wires.pwrite = op.write;
    wires.paddr = op.addr;
    wires.pwdata = op.data;
  } else {
    wires.pwrite = false;
    wires.paddr = 0;
    wires.pwdata = 0;
  }
}

void ApbMaster::observe(const ApbWires& wires) {
  if (state_ == 2 && wires.pready) {
    ApbOp op = queue_.front();
    queue_.pop_front();
    state_ = 0;
    if (op.done) op.done(wires.prdata, wires.pslverr);
  } else if (state_ == 1) {
    state_ = 2;
  }
}

// ============================================================================
// Planned experiments
// ============================================================================
// The opposite type to the basis starts from a random eigenvalue, which the
// fabric adds to every outcome of that type. The sequencer subtracts its
// round-0 outcome, so that decoder sees every round XOR round 0.
Experiment plan_experiment(int basis, int mode, const cq::NoisyExperiment& noise_z,
                           const cq::NoisyExperiment& noise_x, uint64_t seed) {
  static const cq::Geometry geo_z(kD, kTypeZ), geo_x(kD, kTypeX);
  const cq::NoisyExperiment* noise[2] = {&noise_z, &noise_x};
  const cq::Geometry* geo[2] = {&geo_z, &geo_x};
  Experiment exp;
  exp.basis = basis;
  exp.mode = mode;
  exp.rounds = static_cast<int>(noise_z.beats.size()) - 1;
  int basis_type = basis;
  int opposite = 1 - basis;

  cq::Rng rng(seed * 3 + 11);
  std::vector<uint8_t> reference(kStabs);
  for (auto& bit : reference) bit = rng.chance(0.5);

  // Results of the ancillas, round by round
  std::vector<uint8_t> previous(kAncillas, 0);
  for (int k = 0; k < exp.rounds; ++k) {
    std::vector<uint8_t> results(kAncillas);
    for (int s = 0; s < kStabs; ++s) {
      uint8_t outcome_x = noise_x.beats[k].outcome[s] ^ (opposite == kTypeX ? reference[s] : 0);
      uint8_t outcome_z = noise_z.beats[k].outcome[s] ^ (opposite == kTypeZ ? reference[s] : 0);
      results[s] = outcome_x;
      results[kStabs + s] = outcome_z;
    }
    if (mode == 1) {
      for (int i = 0; i < kAncillas; ++i) {
        results[i] ^= previous[i];
        previous[i] = results[i];
      }
    }
    exp.ancilla.push_back(results);
  }

  // Final readout in the basis
  exp.data = noise[basis_type]->total_data_error();
  exp.injected = geo[basis_type]->logical_parity(exp.data);

  // Rounds each decoder must receive
  for (int t = 0; t < 2; ++t) {
    Word zero{};
    Word round0 = exp.rounds > 0 ? word_of(noise[t]->beats[0].outcome) : zero;
    for (int k = 0; k < exp.rounds; ++k) {
      Word word = word_of(noise[t]->beats[k].outcome);
      exp.ideal[t].push_back(t == opposite ? word_xor(word, round0) : word);
    }
    if (t == basis_type)
      exp.ideal[t].push_back(word_of(geo[t]->syndrome(exp.data)));
    else
      exp.ideal[t].push_back(exp.rounds > 0 ? exp.ideal[t].back() : zero);
  }
  return exp;
}

void refill_expected(Experiment& exp) {
  static const cq::Geometry geo_z(kD, kTypeZ), geo_x(kD, kTypeX);
  const cq::Geometry* geo[2] = {&geo_z, &geo_x};
  int opposite = 1 - exp.basis;
  std::vector<uint8_t> previous_result(kAncillas, 0), previous_outcome(kAncillas, 0), reference(kStabs, 0);
  for (int t = 0; t < 2; ++t) exp.ideal[t].clear();
  for (int k = 0; k < exp.rounds; ++k) {
    std::vector<uint8_t> outcome(kAncillas);
    for (int i = 0; i < kAncillas; ++i) {
      bool missing = k < static_cast<int>(exp.missing.size()) && exp.missing[k][i];
      if (missing) {
        outcome[i] = previous_outcome[i];
        if (exp.mode == 1) previous_result[i] ^= outcome[i];
      } else {
        uint8_t result = exp.ancilla[k][i];
        outcome[i] = exp.mode == 1 ? result ^ previous_result[i] : result;
        previous_result[i] = result;
      }
      previous_outcome[i] = outcome[i];
    }
    // X ancillas first, then Z ancillas
    for (int s = 0; s < kStabs; ++s)
      if (k == 0) reference[s] = outcome[(opposite == kTypeX ? 0 : kStabs) + s];
    for (int t = 0; t < 2; ++t) {
      Word word{};
      int base = t == kTypeX ? 0 : kStabs;
      for (int s = 0; s < kStabs; ++s) set_word_bit(word, s, outcome[base + s] ^ (t == opposite ? reference[s] : 0));
      exp.ideal[t].push_back(word);
    }
  }
  std::vector<uint8_t> data = exp.data;
  for (int t = 0; t < 2; ++t) {
    if (t == exp.basis)
      exp.ideal[t].push_back(word_of(geo[t]->syndrome(data)));
    else
      exp.ideal[t].push_back(exp.rounds > 0 ? exp.ideal[t].back() : Word{});
  }
}

Experiment plan_noisy(int basis, int mode, int rounds, double p, double q, uint64_t seed) {
  static const cq::Geometry geo_z(kD, kTypeZ), geo_x(kD, kTypeX);
  cq::NoisyExperiment noise_z = cq::make_noisy_experiment(geo_z, rounds + 1, p, q, seed * 2 + 1);
  cq::NoisyExperiment noise_x = cq::make_noisy_experiment(geo_x, rounds + 1, p, q, seed * 2 + 2);
  return plan_experiment(basis, mode, noise_z, noise_x, seed);
}

// ============================================================================
// Readout fabric
// ============================================================================
Fabric::Fabric() {}

// X ancillas on feedlines 0 to 17, Z ancillas on 18 to 35, data on 36 to 72
std::array<uint32_t, 3> Fabric::map_entry(int feedline) {
  std::array<uint32_t, 3> words{};
  for (int slot = 0; slot < kFeedSlots; ++slot) {
    uint32_t role = 0, index = 0;
    int position = feedline * kFeedSlots + slot;
    if (feedline < 18) {
      role = 1;
      index = position;
    } else if (feedline < 36) {
      role = 2;
      index = position - kStabs;
    } else if (position - 36 * kFeedSlots < kData) {
      role = 3;
      index = position - 36 * kFeedSlots;
    }
    uint32_t value = role << 9 | index;
    for (int b = 0; b < 11; ++b) {
      int bit = 11 * slot + b;
      if ((value >> b) & 1u) words[bit / 32] |= 1u << (bit % 32);
    }
  }
  return words;
}

void Fabric::trigger(int kind, int tag, uint64_t now, cq::Rng& rng) {
  std::vector<uint8_t> values(kind == 2 ? kData : kAncillas, 0);
  Experiment* exp = plan && current_ < static_cast<int>(plan->size()) ? &(*plan)[current_] : nullptr;
  if (!exp || (kind == 1 && exp->answered >= exp->rounds)) {
    ++stray_;
    exp = nullptr;
  } else if (kind == 1) {
    values = exp->ancilla[exp->answered++];
  } else {
    values = exp->data;
    exp->final_answered = true;
    ++current_;
  }

  std::vector<uint32_t> beats;
  int first = kind == 2 ? 36 : 0, last = kind == 2 ? 72 : 35;
  for (int f = first; f <= last; ++f) {
    uint32_t bits = 0, mask = 0;
    for (int slot = 0; slot < kFeedSlots; ++slot) {
      int index = (f - first) * kFeedSlots + slot;
      if (index >= static_cast<int>(values.size())) continue;
      mask |= 1u << slot;
      if (values[index]) bits |= 1u << slot;
    }
    beats.push_back(bits | mask << 8 | static_cast<uint32_t>(f) << 16 | static_cast<uint32_t>(tag & 0xff) << 24);
  }
  // One result left out, which the sequencer must fill
  if (exp && drop > 0.0 && rng.chance(drop)) {
    size_t b = rng.below(static_cast<int>(beats.size()));
    std::vector<int> set;
    for (int slot = 0; slot < kFeedSlots; ++slot)
      if ((beats[b] >> (8 + slot)) & 1u) set.push_back(slot);
    int slot = set[rng.below(static_cast<int>(set.size()))];
    int index = static_cast<int>(((beats[b] >> 16) & 0x7f) - first) * kFeedSlots + slot;
    beats[b] &= ~((1u << slot) | (1u << (8 + slot)));
    if (((beats[b] >> 8) & 0xff) == 0) beats.erase(beats.begin() + b);
    if (kind == 1) {
      int k = exp->answered - 1;
      if (static_cast<int>(exp->missing.size()) <= k) exp->missing.resize(k + 1, std::vector<uint8_t>(kAncillas, 0));
      exp->missing[k][index] = 1;
    } else {
      if (exp->data_missing.empty()) exp->data_missing.assign(kData, 0);
      exp->data_missing[index] = 1;
      exp->data[index] = 0;
    }
    ++exp->incomplete_rounds;
    ++dropped_;
    refill_expected(*exp);
  }
  for (size_t i = beats.size() - 1; i > 0; --i) std::swap(beats[i], beats[rng.below(static_cast<int>(i) + 1)]);

  Readout readout;
  readout.ready = now + latency_low + rng.below(latency_high - latency_low + 1);
  readout.index = static_cast<int>(done_.size());
  done_.push_back(0);
  readout.beats.assign(beats.begin(), beats.end());
  readouts_.push_back(readout);
}

void Fabric::drive(Wires& wires, uint64_t now) {
  if (!presenting_) {
    auto best = readouts_.end();
    for (auto it = readouts_.begin(); it != readouts_.end(); ++it)
      if (it->ready <= now && (best == readouts_.end() || it->ready < best->ready)) best = it;
    if (best != readouts_.end()) {
      beat_ = best->beats.front();
      best->beats.pop_front();
      beat_readout_ = best->beats.empty() ? best->index : -1;
      if (best->beats.empty()) readouts_.erase(best);
      presenting_ = true;
    }
  }
  wires.meas_valid = presenting_;
  wires.meas_data = presenting_ ? beat_ : 0x5a5a5a5au;
}

void Fabric::observe(const Wires& wires, uint64_t now) {
  if (presenting_ && wires.meas_ready) {
    presenting_ = false;
    ++beats_;
    if (beat_readout_ >= 0) done_[beat_readout_] = now;
  }
}

void Fabric::abandon() {
  if (plan && current_ < static_cast<int>(plan->size())) (*plan)[current_].abandoned = true;
  ++current_;
}

// ============================================================================
// Construction and reset
// ============================================================================
Bench::Bench(const Options& options, uint64_t seed)
    : options_(options),
      geo_z_(kD, kTypeZ),
      geo_x_(kD, kTypeX),
      rng_(seed * 0x9e3779b97f4a7c15ull + 5),
      context_(new VerilatedContext),
      model_(cqseq::Params{kD, kFeedlines}) {
  std::vector<const char*> argv;
  argv.push_back("tb");
  for (const std::string& arg : options_.args) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  // Assertion failures are counted, and the test fails on them
  context_->errorLimit(1000000);
  top_.reset(new SystemTop(context_.get(), "system"));
#ifdef CQ_SYSTEM_SEQ_RTL
  model_lockstep_ = options_.model;
#endif
  fabric.plan = &plan;
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

Bench::~Bench() {
  if (top_) top_->final();
}

int Bench::assertion_errors() const { return context_->errorCount(); }

void Bench::reset(int cycles) {
  in_reset_ = true;
  for (int c = 0; c < cycles; ++c) {
    top_->clk = 0;
    top_->rst_n = 0;
#ifdef CQ_SYSTEM_SEQ_RTL
    top_->m_cmd_tready = 0;
    top_->s_meas_tvalid = 0;
    top_->m_result_tready = 0;
    top_->s_apb_psel = 0;
    top_->s_apb_penable = 0;
#else
    top_->s_syn_z_tvalid = 0;
    top_->s_syn_x_tvalid = 0;
    top_->m_frame_z_tready = 0;
    top_->m_frame_x_tready = 0;
#endif
    top_->hold_frame_z = 0;
    top_->hold_frame_x = 0;
    top_->s_apb_z_psel = 0;
    top_->s_apb_z_penable = 0;
    top_->s_apb_x_psel = 0;
    top_->s_apb_x_penable = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }
  model_.reset();
  for (auto& apb : apb_) apb.reset();
  in_reset_ = false;
  since_reset_ = 0;
}

// Readouts in flight are dropped with the reset, as the fabric would drop
// the triggers of a sequencer that was reset
void Bench::restart(int cycles) {
  reset(cycles);
  log_[0] = DecoderLog();
  log_[1] = DecoderLog();
  results_.clear();
  fabric.clear();
  late_seen_ = commands_seen_ = meas_ready_low_ = 0;
  logical_failures_ = valid_experiments_ = 0;
}

// ============================================================================
// One cycle
// ============================================================================
void Bench::drive(Wires& wires) {
  wires.rst_n = true;
  wires.cmd_ready = cmd_ready;
  fabric.drive(wires, since_reset_);
  bool result_low = since_reset_ >= result_low_from && since_reset_ < result_low_until;
  wires.result_ready = result_ready && !result_low;
  for (int t = 0; t < 2; ++t)
    wires.hold[t] = hold[t] || (since_reset_ >= hold_from[t] && since_reset_ < hold_until[t]);
  for (int p = 0; p < 3; ++p) apb_[p].drive(wires.apb[p]);
}

cqseq::Inputs Bench::model_inputs(const Wires& w) const {
  cqseq::Inputs in;
  in.cmd_tready = w.cmd_ready;
  in.meas_tvalid = w.meas_valid;
  in.meas_tdata = w.meas_data;
  in.syn_x_tready = w.syn_ready[kTypeX];
  in.syn_z_tready = w.syn_ready[kTypeZ];
  in.frame_x_tvalid = w.frame_valid[kTypeX];
  in.frame_x_tdata = w.frame_data[kTypeX];
  in.frame_x_tlast = w.frame_last[kTypeX];
  in.frame_z_tvalid = w.frame_valid[kTypeZ];
  in.frame_z_tdata = w.frame_data[kTypeZ];
  in.frame_z_tlast = w.frame_last[kTypeZ];
  in.result_tready = w.result_ready;
  in.psel = w.apb[APB_SEQ].psel;
  in.penable = w.apb[APB_SEQ].penable;
  in.pwrite = w.apb[APB_SEQ].pwrite;
  in.paddr = w.apb[APB_SEQ].paddr;
  in.pwdata = w.apb[APB_SEQ].pwdata;
  return in;
}

#define CQ_SET_APB(prefix, wires)          \
  top_->prefix##psel = (wires).psel;       \
  top_->prefix##penable = (wires).penable; \
  top_->prefix##pwrite = (wires).pwrite;   \
  top_->prefix##paddr = (wires).paddr;     \
  top_->prefix##pwdata = (wires).pwdata;   \
  top_->prefix##pstrb = 0xf
#define CQ_GET_APB(prefix, wires)          \
  (wires).prdata = top_->prefix##prdata;   \
  (wires).pready = top_->prefix##pready;   \
  (wires).pslverr = top_->prefix##pslverr

void Bench::evaluate(Wires& w) {
  top_->clk = 0;
  top_->rst_n = 1;
  top_->hold_frame_z = w.hold[kTypeZ];
  top_->hold_frame_x = w.hold[kTypeX];
  CQ_SET_APB(s_apb_z_, w.apb[APB_DEC_Z]);
  CQ_SET_APB(s_apb_x_, w.apb[APB_DEC_X]);

#ifdef CQ_SYSTEM_SEQ_RTL
  top_->m_cmd_tready = w.cmd_ready;
  top_->s_meas_tvalid = w.meas_valid;
  top_->s_meas_tdata = w.meas_data;
  top_->m_result_tready = w.result_ready;
  CQ_SET_APB(s_apb_, w.apb[APB_SEQ]);
  top_->eval();
  context_->timeInc(1);

  w.cmd_valid = top_->m_cmd_tvalid;
  w.cmd_data = top_->m_cmd_tdata;
  w.meas_ready = top_->s_meas_tready;
  w.syn_valid[kTypeZ] = top_->syn_z_tvalid;
  w.syn_ready[kTypeZ] = top_->syn_z_tready;
  w.syn_user[kTypeZ] = top_->syn_z_tuser;
  w.syn_last[kTypeZ] = top_->syn_z_tlast;
  w.syn_valid[kTypeX] = top_->syn_x_tvalid;
  w.syn_ready[kTypeX] = top_->syn_x_tready;
  w.syn_user[kTypeX] = top_->syn_x_tuser;
  w.syn_last[kTypeX] = top_->syn_x_tlast;
  for (int i = 0; i < 5; ++i) {
    w.syn_data[kTypeZ][i] = top_->syn_z_tdata[i];
    w.syn_data[kTypeX][i] = top_->syn_x_tdata[i];
  }
  w.frame_valid[kTypeZ] = top_->frame_z_tvalid;
  w.frame_ready[kTypeZ] = top_->frame_z_tready;
  w.frame_data[kTypeZ] = top_->frame_z_tdata;
  w.frame_last[kTypeZ] = top_->frame_z_tlast;
  w.frame_valid[kTypeX] = top_->frame_x_tvalid;
  w.frame_ready[kTypeX] = top_->frame_x_tready;
  w.frame_data[kTypeX] = top_->frame_x_tdata;
  w.frame_last[kTypeX] = top_->frame_x_tlast;
  w.result_valid = top_->m_result_tvalid;
  w.result_data = top_->m_result_tdata;
  CQ_GET_APB(s_apb_, w.apb[APB_SEQ]);
  w.irq[APB_SEQ] = top_->irq;
#else
  // The model is the sequencer. Its outputs drive the decoders, whose
  // outputs are inputs of the model, so the cycle is evaluated until it is
  // stable.
  cqseq::Outputs out;
  bool stable = false;
  for (int pass = 0; pass < 4 && !stable; ++pass) {
    top_->s_syn_z_tvalid = out.syn_z_tvalid;
    top_->s_syn_z_tuser = out.syn_z_tuser;
    top_->s_syn_z_tlast = out.syn_z_tlast;
    top_->s_syn_x_tvalid = out.syn_x_tvalid;
    top_->s_syn_x_tuser = out.syn_x_tuser;
    top_->s_syn_x_tlast = out.syn_x_tlast;
    Word word_z = out.syn_z_tdata.empty() ? Word{} : word_of(out.syn_z_tdata);
    Word word_x = out.syn_x_tdata.empty() ? Word{} : word_of(out.syn_x_tdata);
    for (int i = 0; i < 5; ++i) {
      top_->s_syn_z_tdata[i] = word_z[i];
      top_->s_syn_x_tdata[i] = word_x[i];
    }
    top_->m_frame_z_tready = out.frame_z_tready;
    top_->m_frame_x_tready = out.frame_x_tready;
    top_->eval();

    w.syn_ready[kTypeZ] = top_->s_syn_z_tready;
    w.syn_ready[kTypeX] = top_->s_syn_x_tready;
    w.frame_valid[kTypeZ] = top_->m_frame_z_tvalid;
    w.frame_data[kTypeZ] = top_->m_frame_z_tdata;
    w.frame_last[kTypeZ] = top_->m_frame_z_tlast;
    w.frame_valid[kTypeX] = top_->m_frame_x_tvalid;
    w.frame_data[kTypeX] = top_->m_frame_x_tdata;
    w.frame_last[kTypeX] = top_->m_frame_x_tlast;
    cqseq::Outputs next = model_.outputs(model_inputs(w));
    stable = pass > 0 && next.syn_z_tvalid == out.syn_z_tvalid && next.syn_x_tvalid == out.syn_x_tvalid &&
             next.frame_z_tready == out.frame_z_tready && next.frame_x_tready == out.frame_x_tready &&
             next.syn_z_tdata == out.syn_z_tdata && next.syn_x_tdata == out.syn_x_tdata;
    out = next;
  }
  if (!stable) fail("cycle %llu: decoder and model outputs did not settle", (unsigned long long)since_reset_);
  context_->timeInc(1);

  w.cmd_valid = out.cmd_tvalid;
  w.cmd_data = out.cmd_tdata;
  w.meas_ready = out.meas_tready;
  w.syn_valid[kTypeZ] = out.syn_z_tvalid;
  w.syn_user[kTypeZ] = out.syn_z_tuser;
  w.syn_last[kTypeZ] = out.syn_z_tlast;
  w.syn_data[kTypeZ] = out.syn_z_tdata.empty() ? Word{} : word_of(out.syn_z_tdata);
  w.syn_valid[kTypeX] = out.syn_x_tvalid;
  w.syn_user[kTypeX] = out.syn_x_tuser;
  w.syn_last[kTypeX] = out.syn_x_tlast;
  w.syn_data[kTypeX] = out.syn_x_tdata.empty() ? Word{} : word_of(out.syn_x_tdata);
  w.frame_ready[kTypeZ] = out.frame_z_tready;
  w.frame_ready[kTypeX] = out.frame_x_tready;
  w.result_valid = out.result_tvalid;
  w.result_data = out.result_tdata;
  w.apb[APB_SEQ].prdata = out.prdata;
  w.apb[APB_SEQ].pready = out.pready;
  w.apb[APB_SEQ].pslverr = out.pslverr;
  w.irq[APB_SEQ] = out.irq;
#endif

  w.dec_frame_valid[kTypeZ] = top_->dec_frame_z_tvalid;
  w.dec_frame_ready[kTypeZ] = top_->dec_frame_z_tready;
  w.dec_frame_valid[kTypeX] = top_->dec_frame_x_tvalid;
  w.dec_frame_ready[kTypeX] = top_->dec_frame_x_tready;
  CQ_GET_APB(s_apb_z_, w.apb[APB_DEC_Z]);
  CQ_GET_APB(s_apb_x_, w.apb[APB_DEC_X]);
  w.irq[APB_DEC_Z] = top_->irq_z;
  w.irq[APB_DEC_X] = top_->irq_x;

  if (model_lockstep_) compare_model(w, model_.outputs(model_inputs(w)));
}

void Bench::step() {
  Wires wires;
  drive(wires);
  evaluate(wires);
  if (since_reset_ >= options_.trace_from && since_reset_ <= options_.trace_to) {
    std::printf("  trace %llu: cmd %d%d %016llx meas %d%d %08x syn_z %d%d%d%d syn_x %d%d%d%d frame_z %d%d %08x "
                "frame_x %d%d %08x result %d%d %016llx apb %d%d%d %03x %08x %08x %d%d irq %d%d%d\n",
                (unsigned long long)since_reset_, wires.cmd_valid, wires.cmd_ready,
                (unsigned long long)wires.cmd_data, wires.meas_valid, wires.meas_ready, wires.meas_data,
                wires.syn_valid[0], wires.syn_ready[0], wires.syn_user[0], wires.syn_last[0], wires.syn_valid[1],
                wires.syn_ready[1], wires.syn_user[1], wires.syn_last[1], wires.frame_valid[0],
                wires.frame_ready[0], wires.frame_data[0], wires.frame_valid[1], wires.frame_ready[1],
                wires.frame_data[1], wires.result_valid, wires.result_ready, (unsigned long long)wires.result_data,
                wires.apb[0].psel, wires.apb[0].penable, wires.apb[0].pwrite, wires.apb[0].paddr, wires.apb[0].pwdata,
                wires.apb[0].prdata, wires.apb[0].pready, wires.apb[0].pslverr, wires.irq[0], wires.irq[1],
                wires.irq[2]);
  }
  observe(wires);
  if (on_cycle) on_cycle(wires, since_reset_);

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
#ifdef CQ_SYSTEM_SEQ_RTL
  if (model_lockstep_) model_.step(model_inputs(wires));
#else
  model_.step(model_inputs(wires));
#endif
  ++cycle_;
  ++since_reset_;
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit) {
  uint64_t end = since_reset_ + limit;
  while (!done()) {
    if (since_reset_ >= end) {
      fail("watchdog: no progress after %llu cycles, at cycle %llu", (unsigned long long)limit,
           (unsigned long long)since_reset_);
      return false;
    }
    step();
  }
  return true;
}

// ============================================================================
// Lockstep comparison with the sequencer model
// ============================================================================
void Bench::compare_model(const Wires& w, const cqseq::Outputs& model_out) {
  cqseq::Outputs out = model_out;
  const cqseq::Counters& counters = model_.counters();
  if (model_.errors() != model_errors_ || std::memcmp(&counters, &model_counters_, sizeof(counters)) != 0) {
    model_counters_ = counters;
    model_errors_ = model_.errors();
    model_event_ = since_reset_;
    model_event_seen_ = true;
  }
  bool in_slack = model_event_seen_ && since_reset_ <= model_event_ + kEventSlack;
  if (options_.selfcheck && out.cmd_tvalid && commands_seen_ == 1) out.cmd_tdata ^= 1u;
  auto mismatch = [&](const char* port, unsigned long long expected, unsigned long long got) {
    ++model_mismatches_;
    fail("cycle %llu: %s: model 0x%llx, RTL 0x%llx", (unsigned long long)since_reset_, port, expected, got);
  };
  if (out.cmd_tvalid != w.cmd_valid) mismatch("m_cmd_tvalid", out.cmd_tvalid, w.cmd_valid);
  if (out.cmd_tvalid && w.cmd_valid && out.cmd_tdata != w.cmd_data) mismatch("m_cmd_tdata", out.cmd_tdata, w.cmd_data);
  if (out.meas_tready != w.meas_ready) mismatch("s_meas_tready", out.meas_tready, w.meas_ready);
  const bool* valid[2] = {&out.syn_z_tvalid, &out.syn_x_tvalid};
  const std::vector<uint8_t>* data[2] = {&out.syn_z_tdata, &out.syn_x_tdata};
  const bool* user[2] = {&out.syn_z_tuser, &out.syn_x_tuser};
  const bool* last[2] = {&out.syn_z_tlast, &out.syn_x_tlast};
  const char* names[2][4] = {{"m_syn_z_tvalid", "m_syn_z_tdata", "m_syn_z_tuser", "m_syn_z_tlast"},
                             {"m_syn_x_tvalid", "m_syn_x_tdata", "m_syn_x_tuser", "m_syn_x_tlast"}};
  for (int t = 0; t < 2; ++t) {
    if (*valid[t] != w.syn_valid[t]) mismatch(names[t][0], *valid[t], w.syn_valid[t]);
    if (!*valid[t] || !w.syn_valid[t]) continue;
    Word expected = word_of(*data[t]);
    if (expected != w.syn_data[t]) {
      ++model_mismatches_;
      fail("cycle %llu: %s: model %s, RTL %s", (unsigned long long)since_reset_, names[t][1],
           word_hex(expected).c_str(), word_hex(w.syn_data[t]).c_str());
    }
    if (*user[t] != w.syn_user[t]) mismatch(names[t][2], *user[t], w.syn_user[t]);
    if (*last[t] != w.syn_last[t]) mismatch(names[t][3], *last[t], w.syn_last[t]);
  }
  if (out.frame_z_tready != w.frame_ready[kTypeZ]) mismatch("s_frame_z_tready", out.frame_z_tready, w.frame_ready[kTypeZ]);
  if (out.frame_x_tready != w.frame_ready[kTypeX]) mismatch("s_frame_x_tready", out.frame_x_tready, w.frame_ready[kTypeX]);
  if (out.result_tvalid != w.result_valid) mismatch("m_result_tvalid", out.result_tvalid, w.result_valid);
  if (out.result_tvalid && w.result_valid && out.result_tdata != w.result_data)
    mismatch("m_result_tdata", out.result_tdata, w.result_data);
  const ApbWires& apb = w.apb[APB_SEQ];
  if (out.pready != apb.pready) mismatch("s_apb_pready", out.pready, apb.pready);
  if (apb.psel && apb.penable) {
    if (out.pslverr != apb.pslverr) mismatch("s_apb_pslverr", out.pslverr, apb.pslverr);
    bool counted = apb.paddr == cqseq::REG_ERRORS ||
                   (apb.paddr >= cqseq::REG_CNT_COMMANDS && apb.paddr <= cqseq::REG_PEAK_FIFO);
    if (!apb.pwrite && out.prdata != apb.prdata && counted && in_slack) {
      ++slack_reads_;
    } else if (!apb.pwrite && out.prdata != apb.prdata) {
      char port[48];
      std::snprintf(port, sizeof(port), "s_apb_prdata of 0x%03x", apb.paddr);
      mismatch(port, out.prdata, apb.prdata);
    }
  }
  if (out.irq != w.irq[APB_SEQ]) {
    ++slack_irq_cycles_;
    if (++irq_differs_ > kEventSlack) mismatch("irq", out.irq, w.irq[APB_SEQ]);
  } else {
    irq_differs_ = 0;
  }
}

// ============================================================================
// Monitors
// ============================================================================
void Bench::observe(const Wires& w) {
  wires_ = w;
  if (!w.meas_ready) ++meas_ready_low_;
  fabric.observe(w, since_reset_);

  if (w.cmd_valid && w.cmd_ready) {
    ++commands_seen_;
    if ((w.cmd_data & 0xfffffffull) != (since_reset_ & 0xfffffffull)) ++late_seen_;
    int kind = static_cast<int>(w.cmd_data >> 62);
    int tag = static_cast<int>((w.cmd_data >> 28) & 0xff);
    if (kind == 1 || kind == 2) fabric.trigger(kind, tag, since_reset_, rng_);
  }

  for (int t = 0; t < 2; ++t) {
    DecoderLog& log = log_[t];
    if (w.syn_valid[t] && !w.syn_ready[t]) ++log.stall_cycles;
    if (w.syn_valid[t] && w.syn_ready[t]) {
      ReceivedRound round;
      round.word = w.syn_data[t];
      round.word[4] &= 0xffff;
      round.user = w.syn_user[t];
      round.last = w.syn_last[t];
      round.cycle = since_reset_;
      log.rounds.back().push_back(round);
      check_round(t, round);
      if (round.user || round.last) log.rounds.emplace_back();
    }
    if (w.frame_valid[t] && w.frame_ready[t]) {
      log.partial.push_back(w.frame_data[t]);
      if (w.frame_last[t]) {
        Segment segment;
        segment.words = log.partial;
        segment.status_cycle = since_reset_;
        log.partial.clear();
        log.segments.back().push_back(segment);
        if ((segment.words.back() >> 18) & 1u) {
          int experiment = static_cast<int>(log.segments.size()) - 1;
          check_frames(t, experiment);
          log.segments.emplace_back();
        }
      }
    }
  }

  if (w.result_valid && w.result_ready) {
    ResultSeen result;
    result.word = w.result_data;
    result.cycle = since_reset_;
    results_.push_back(result);
    check_result(result);
  }

  for (int p = 0; p < 3; ++p) apb_[p].observe(w.apb[p]);
}

void Bench::check_round(int type, const ReceivedRound& round) {
  const DecoderLog& log = log_[type];
  int e = static_cast<int>(log.rounds.size()) - 1;
  int k = static_cast<int>(log.rounds.back().size()) - 1;
  if (e >= static_cast<int>(plan.size())) {
    fail("cycle %llu: %s round %d of experiment %d, which is not planned", (unsigned long long)round.cycle,
         type_name(type), k, e);
    return;
  }
  const Experiment& exp = plan[e];
  bool closing = round.user || round.last;
  if (round.user != round.last)
    fail("cycle %llu: %s experiment %d round %d: tuser %d and tlast %d", (unsigned long long)round.cycle,
         type_name(type), e, k, round.user, round.last);
  Word expected{};
  if (!closing) {
    if (k >= exp.rounds) {
      fail("cycle %llu: %s experiment %d: syndrome round %d past the %d planned", (unsigned long long)round.cycle,
           type_name(type), e, k, exp.rounds);
      return;
    }
    expected = exp.ideal[type][k];
  } else if (exp.final_answered && !exp.abandoned) {
    if (k != exp.rounds)
      fail("cycle %llu: %s experiment %d: closing round after %d rounds, planned %d", (unsigned long long)round.cycle,
           type_name(type), e, k, exp.rounds);
    expected = exp.ideal[type][exp.rounds];
  } else {
    expected = k > 0 ? log.rounds.back()[k - 1].word : Word{};
  }
  if (options_.selfcheck && e == 0 && k == 1 && type == kTypeZ) expected[0] ^= 1u;
  if (round.word != expected)
    fail("cycle %llu: m_syn_%s experiment %d round %d%s: expected %s, got %s", (unsigned long long)round.cycle,
         type == kTypeZ ? "z" : "x", e, k, closing ? " (closing)" : "", word_hex(expected).c_str(),
         word_hex(round.word).c_str());
}

void Bench::check_frames(int type, int experiment) {
  DecoderLog& log = log_[type];
  if (static_cast<int>(log.checked.size()) <= experiment) log.checked.resize(experiment + 1, false);
  log.checked[experiment] = true;
  if (static_cast<int>(log.rounds.size()) <= experiment + 1) {
    fail("%s experiment %d: last segment before the closing round", type_name(type), experiment);
    return;
  }
  const cq::Geometry& geo = geometry(type);
  std::vector<cq::SynBeat> beats;
  for (const ReceivedRound& round : log.rounds[experiment]) {
    cq::SynBeat beat;
    beat.outcome = bits_of(round.word);
    beat.tuser = round.user;
    beat.tlast = round.last;
    beats.push_back(beat);
  }
  std::vector<cq::SegmentOut> expected = cq::decode_stream(geo, beats, {{2, 2}});
  const std::vector<Segment>& got = log.segments[experiment];
  if (expected.size() != got.size())
    fail("%s experiment %d: %zu segments, the decoder model gives %zu", type_name(type), experiment, got.size(),
         expected.size());
  for (size_t n = 0; n < std::min(expected.size(), got.size()); ++n) {
    std::vector<uint32_t> words = expected[n].beats(geo);
    if (options_.selfcheck && experiment == 0 && n == 0 && type == kTypeX) words[0] ^= 1u;
    if (words == got[n].words) continue;
    size_t w = 0;
    while (w < words.size() && w < got[n].words.size() && words[w] == got[n].words[w]) ++w;
    fail("cycle %llu: m_frame of the %s decoder, experiment %d segment %zu word %zu: expected 0x%08x, got 0x%08x "
         "(%zu words)",
         (unsigned long long)got[n].status_cycle, type_name(type), experiment, n, w,
         w < words.size() ? words[w] : 0u, w < got[n].words.size() ? got[n].words[w] : 0u, got[n].words.size());
  }
}

void Bench::check_result(const ResultSeen& seen) {
  int e = static_cast<int>(results_.size()) - 1;
  cqseq::Result got = cqseq::Result::decode(seen.word);
  if (e >= static_cast<int>(plan.size())) {
    fail("cycle %llu: result %d, which is not planned", (unsigned long long)seen.cycle, e);
    return;
  }
  const Experiment& exp = plan[e];

  // Summaries of both frame streams
  bool flip[2] = {}, invalid[2] = {}, order[2] = {};
  for (int t = 0; t < 2; ++t) {
    const DecoderLog& log = log_[t];
    if (static_cast<int>(log.checked.size()) <= e || !log.checked[e]) {
      fail("cycle %llu: result %d before the last segment of the %s decoder", (unsigned long long)seen.cycle, e,
           type_name(t));
      return;
    }
    const std::vector<Segment>& segments = log.segments[e];
    for (size_t n = 0; n < segments.size(); ++n) {
      uint32_t status = segments[n].words.back();
      flip[t] ^= (status >> 16) & 1u;
      invalid[t] |= !((status >> 17) & 1u);
      order[t] |= (status & 0xffffu) != n || segments[n].words.size() != kFrameWords + 1;
    }
  }

  bool aborted = exp.abandoned || !exp.final_answered;
  int basis_type = exp.basis;
  bool raw = aborted ? false : geometry(basis_type).logical_parity(exp.data);
  cqseq::Result want = got;
  want.experiment = e & 0xffff;
  want.raw = raw;
  want.flip_z = flip[kTypeZ];
  want.flip_x = flip[kTypeX];
  want.corrected = raw ^ flip[basis_type];
  want.invalid_z = invalid[kTypeZ];
  want.invalid_x = invalid[kTypeX];
  want.order_z = order[kTypeZ];
  want.order_x = order[kTypeX];
  want.valid = !(invalid[0] || invalid[1] || order[0] || order[1]);
  want.aborted = aborted;
  want.basis_x = exp.basis == 1;
  if (!aborted) want.readout = exp.incomplete_rounds > 0;
  want.rounds = static_cast<int>(log_[kTypeZ].rounds[e].size());
  if (log_[kTypeX].rounds[e].size() != log_[kTypeZ].rounds[e].size())
    fail("experiment %d: %zu rounds to the Z-check decoder, %zu to the X-check decoder", e,
         log_[kTypeZ].rounds[e].size(), log_[kTypeX].rounds[e].size());
  uint64_t expected = want.encode();
  if (expected != seen.word)
    fail("cycle %llu: m_result_tdata of experiment %d: expected 0x%016llx, got 0x%016llx (timing and readout as "
         "received)",
         (unsigned long long)seen.cycle, e, (unsigned long long)expected, (unsigned long long)seen.word);

  if (!aborted && want.valid && exp.incomplete_rounds == 0) {
    ++valid_experiments_;
    if (flip[basis_type] != exp.injected) ++logical_failures_;
  }
}

// ============================================================================
// Registers
// ============================================================================
void Bench::write(int port, uint32_t addr, uint32_t data) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.done = [this, port, addr](uint32_t, bool error) {
    if (error) fail("APB port %d: write of 0x%03x answered with pslverr", port, addr);
  };
  apb_[port].push(op);
}

void Bench::read(int port, uint32_t addr, uint32_t* value) {
  ApbOp op;
  op.addr = addr;
  op.done = [this, port, addr, value](uint32_t data, bool error) {
    if (error) fail("APB port %d: read of 0x%03x answered with pslverr", port, addr);
    if (value) *value = data;
  };
  apb_[port].push(op);
}

bool Bench::settle(uint64_t limit) {
  return run_until([this] { return apb_[0].idle() && apb_[1].idle() && apb_[2].idle(); }, limit);
}

uint32_t Bench::read_now(int port, uint32_t addr) {
  uint32_t value = 0;
  read(port, addr, &value);
  settle();
  return value;
}

void Bench::load_map() {
  write(APB_SEQ, cqseq::REG_MAP_ADDR, 0);
  for (int f = 0; f < kFeedlines; ++f) {
    std::array<uint32_t, 3> entry = Fabric::map_entry(f);
    write(APB_SEQ, cqseq::REG_MAP_WDATA0, entry[0]);
    write(APB_SEQ, cqseq::REG_MAP_WDATA1, entry[1]);
    write(APB_SEQ, cqseq::REG_MAP_WDATA2, entry[2]);
  }
  settle();
}

void Bench::load_program(const std::vector<uint64_t>& words, uint32_t base) {
  write(APB_SEQ, cqseq::REG_PROG_ADDR, base);
  for (uint64_t word : words) {
    write(APB_SEQ, cqseq::REG_PROG_WDATA_LO, static_cast<uint32_t>(word));
    write(APB_SEQ, cqseq::REG_PROG_WDATA_HI, static_cast<uint32_t>(word >> 32));
  }
  settle();
}

void Bench::start_run(uint32_t start_pc) {
  write(APB_SEQ, cqseq::REG_START_PC, start_pc);
  write(APB_SEQ, cqseq::REG_CTRL, 1);
  settle();
}

bool Bench::streams_idle() const {
  return fabric.idle() && log_[0].partial.empty() && log_[1].partial.empty() && apb_[0].idle() && apb_[1].idle() &&
         apb_[2].idle();
}

// ============================================================================
// Failures and the end of a test
// ============================================================================
void Bench::fail(const char* format, ...) {
  ++failures_;
  if (printed_ >= 25) return;
  if (++printed_ == 25) {
    std::printf("  mismatch: further mismatches are counted, not printed\n");
    return;
  }
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  std::printf("  mismatch: %s\n", text);
}

void Bench::final_checks(int expected_results) {
  if (static_cast<int>(results_.size()) != expected_results)
    fail("%zu results on m_result, expected %d", results_.size(), expected_results);
  for (int t = 0; t < 2; ++t) {
    const DecoderLog& log = log_[t];
    int closed = static_cast<int>(log.rounds.size()) - 1;
    for (int e = 0; e < closed; ++e)
      if (static_cast<int>(log.checked.size()) <= e || !log.checked[e])
        fail("%s decoder: experiment %d closed but its last segment never arrived", type_name(t), e);
    if (!log.rounds.back().empty())
      fail("%s decoder: %zu rounds of an experiment that never closed", type_name(t), log.rounds.back().size());
  }
  if (!fabric.idle()) fail("readouts still in flight at the end");
  if (fabric.stray_triggers()) fail("%llu triggers that no planned round asked for", (unsigned long long)fabric.stray_triggers());
  if (meas_ready_low_) fail("s_meas_tready low in %llu cycles out of reset", (unsigned long long)meas_ready_low_);
  if (assertion_errors()) fail("%d bound checker assertion failures", assertion_errors());
  if (slack_reads_ || slack_irq_cycles_)
    std::printf("  model: %llu register reads and %llu cycles of irq differed within the %d-cycle event slack\n",
                (unsigned long long)slack_reads_, (unsigned long long)slack_irq_cycles_, kEventSlack);
}

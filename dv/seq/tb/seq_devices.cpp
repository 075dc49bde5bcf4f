// ============================================================================
// seq_devices.cpp : the RTL and the reference model behind one interface
// ============================================================================
#include <memory>

#include "cq_seq_model.h"
#include "seq_bench.h"

#ifdef CQ_SEQ_RTL
#include "Vcq_sequencer.h"
#include "verilated.h"
#endif

namespace {

// ============================================================================
// Reference model
// ============================================================================
// The model has no reset input: a cycle with rst_n low shows the reset
// values on the outputs and resets the model at its edge.
class ModelDevice : public SeqDevice {
 public:
  explicit ModelDevice(bool trace) : model_(params()) { model_.set_trace(trace); }

  void apply(const SeqInputs& in) override {
    in_reset_ = !in.rst_n;
    inputs_.cmd_tready = in.m_cmd_tready;
    inputs_.meas_tvalid = in.s_meas_tvalid;
    inputs_.meas_tdata = in.s_meas_tdata;
    inputs_.syn_x_tready = in.m_syn_x_tready;
    inputs_.syn_z_tready = in.m_syn_z_tready;
    inputs_.frame_x_tvalid = in.s_frame_x_tvalid;
    inputs_.frame_x_tdata = in.s_frame_x_tdata;
    inputs_.frame_x_tlast = in.s_frame_x_tlast;
    inputs_.frame_z_tvalid = in.s_frame_z_tvalid;
    inputs_.frame_z_tdata = in.s_frame_z_tdata;
    inputs_.frame_z_tlast = in.s_frame_z_tlast;
    inputs_.result_tready = in.m_result_tready;
    inputs_.psel = in.psel;
    inputs_.penable = in.penable;
    inputs_.pwrite = in.pwrite;
    inputs_.paddr = in.paddr;
    inputs_.pwdata = in.pwdata;
  }

  SeqOutputs outputs() override {
    SeqOutputs out;
    if (in_reset_) return out;
    cqseq::Outputs o = model_.outputs(inputs_);
    out.m_cmd_tvalid = o.cmd_tvalid;
    out.m_cmd_tdata = o.cmd_tdata;
    out.s_meas_tready = o.meas_tready;
    out.m_syn_x_tvalid = o.syn_x_tvalid;
    out.m_syn_x_tdata = pack(o.syn_x_tdata);
    out.m_syn_x_tuser = o.syn_x_tuser;
    out.m_syn_x_tlast = o.syn_x_tlast;
    out.m_syn_z_tvalid = o.syn_z_tvalid;
    out.m_syn_z_tdata = pack(o.syn_z_tdata);
    out.m_syn_z_tuser = o.syn_z_tuser;
    out.m_syn_z_tlast = o.syn_z_tlast;
    out.s_frame_x_tready = o.frame_x_tready;
    out.s_frame_z_tready = o.frame_z_tready;
    out.m_result_tvalid = o.result_tvalid;
    out.m_result_tdata = o.result_tdata;
    out.prdata = o.prdata;
    out.pready = o.pready;
    out.pslverr = o.pslverr;
    out.irq = o.irq;
    return out;
  }

  uint32_t peek(uint32_t addr) override { return in_reset_ ? 0 : model_.read_register(addr); }
  void clock() override {
    if (in_reset_)
      model_.reset();
    else
      model_.step(inputs_);
  }

 private:
  static cqseq::Params params() {
    cqseq::Params p;
    p.d = kD;
    p.feedlines = kFeedlines;
    p.time_reset = kTimeReset;
    return p;
  }

  static Round pack(const std::vector<uint8_t>& bits) {
    Round round{};
    for (size_t s = 0; s < bits.size() && s < static_cast<size_t>(kStabs); ++s)
      if (bits[s]) round[s / 32] |= 1u << (s % 32);
    return round;
  }

  cqseq::Model model_;
  cqseq::Inputs inputs_;
  bool in_reset_ = true;
};

#ifdef CQ_SEQ_RTL
// ============================================================================
// RTL through Verilator
// ============================================================================
// A round port is a plain integer below 65 bits and a word array above
template <typename T>
Round unpack(const T& port) {
  Round round{};
  uint64_t value = static_cast<uint64_t>(port);
  round[0] = static_cast<uint32_t>(value);
  round[1] = static_cast<uint32_t>(value >> 32);
  return round;
}

template <std::size_t N>
Round unpack(const VlWide<N>& port) {
  Round round{};
  for (std::size_t w = 0; w < N && w < round.size(); ++w) round[w] = port[w];
  return round;
}

Round round_bits(Round round) {
  for (int w = 0; w < static_cast<int>(round.size()); ++w) {
    int low = 32 * w;
    if (low >= kStabs) round[w] = 0;
    else if (kStabs - low < 32) round[w] &= (1u << (kStabs - low)) - 1;
  }
  return round;
}

class RtlDevice : public SeqDevice {
 public:
  RtlDevice(const Options& options, uint64_t seed) : context_(new VerilatedContext) {
    std::vector<const char*> argv;
    argv.push_back("tb");
    for (const std::string& arg : options.args) argv.push_back(arg.c_str());
    context_->commandArgs(static_cast<int>(argv.size()), argv.data());
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    context_->errorLimit(1000000);
    dut_.reset(new Vcq_sequencer(context_.get(), "dut"));
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }

  void apply(const SeqInputs& in) override {
    dut_->clk = 0;
    dut_->rst_n = in.rst_n;
    dut_->m_cmd_tready = in.m_cmd_tready;
    dut_->s_meas_tvalid = in.s_meas_tvalid;
    dut_->s_meas_tdata = in.s_meas_tdata;
    dut_->m_syn_x_tready = in.m_syn_x_tready;
    dut_->m_syn_z_tready = in.m_syn_z_tready;
    dut_->s_frame_x_tvalid = in.s_frame_x_tvalid;
    dut_->s_frame_x_tdata = in.s_frame_x_tdata;
    dut_->s_frame_x_tlast = in.s_frame_x_tlast;
    dut_->s_frame_z_tvalid = in.s_frame_z_tvalid;
    dut_->s_frame_z_tdata = in.s_frame_z_tdata;
    dut_->s_frame_z_tlast = in.s_frame_z_tlast;
    dut_->m_result_tready = in.m_result_tready;
    dut_->s_apb_psel = in.psel;
    dut_->s_apb_penable = in.penable;
    dut_->s_apb_pwrite = in.pwrite;
    dut_->s_apb_paddr = in.paddr;
    dut_->s_apb_pwdata = in.pwdata;
    dut_->s_apb_pstrb = in.pstrb;
    dut_->eval();
    context_->timeInc(1);
  }

  SeqOutputs outputs() override {
    SeqOutputs out;
    out.m_cmd_tvalid = dut_->m_cmd_tvalid;
    out.m_cmd_tdata = dut_->m_cmd_tdata;
    out.s_meas_tready = dut_->s_meas_tready;
    out.m_syn_x_tvalid = dut_->m_syn_x_tvalid;
    out.m_syn_z_tvalid = dut_->m_syn_z_tvalid;
    out.m_syn_x_tdata = round_bits(unpack(dut_->m_syn_x_tdata));
    out.m_syn_z_tdata = round_bits(unpack(dut_->m_syn_z_tdata));
    out.m_syn_x_tuser = dut_->m_syn_x_tuser;
    out.m_syn_x_tlast = dut_->m_syn_x_tlast;
    out.m_syn_z_tuser = dut_->m_syn_z_tuser;
    out.m_syn_z_tlast = dut_->m_syn_z_tlast;
    out.s_frame_x_tready = dut_->s_frame_x_tready;
    out.s_frame_z_tready = dut_->s_frame_z_tready;
    out.m_result_tvalid = dut_->m_result_tvalid;
    out.m_result_tdata = dut_->m_result_tdata;
    out.prdata = dut_->s_apb_prdata;
    out.pready = dut_->s_apb_pready;
    out.pslverr = dut_->s_apb_pslverr;
    out.irq = dut_->irq;
    return out;
  }

  void clock() override {
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
  }

  int assertion_errors() override { return context_->errorCount(); }
  void finish() override { dut_->final(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcq_sequencer> dut_;
};
#endif

}  // namespace

// ============================================================================
// Factories
// ============================================================================
#ifdef CQ_SEQ_RTL
std::unique_ptr<SeqDevice> make_dut(const Options& options, uint64_t seed) {
  return std::unique_ptr<SeqDevice>(new RtlDevice(options, seed));
}
bool reference_is_separate() { return true; }
#else
// The model-only build runs the agents against the model alone
std::unique_ptr<SeqDevice> make_dut(const Options& options, uint64_t) {
  return std::unique_ptr<SeqDevice>(new ModelDevice(options.trace));
}
bool reference_is_separate() { return false; }
#endif

std::unique_ptr<SeqDevice> make_reference(const Options& options) {
  return std::unique_ptr<SeqDevice>(new ModelDevice(options.trace));
}

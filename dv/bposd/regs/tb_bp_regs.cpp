// ============================================================================
// tb_bp_regs.cpp : BP+OSD register map unit test
// ============================================================================
// Expected values are the register table of the BP+OSD Interface
// Specification, section 5, written out here as numbers.

#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>

#include "Vcq_bp_regs.h"
#include "cq_bp_regs.h"
#include "verilated.h"

#ifndef BP_CODE
#error "BP_CODE must be defined"
#endif
#ifndef BP_CHECK_TYPE
#error "BP_CHECK_TYPE must be defined"
#endif

namespace {

// ----------------------------------------------------------------------------
// Build sizes
// ----------------------------------------------------------------------------
constexpr uint32_t kChecks = BP_CODE == 0 ? 72 : 36;
constexpr uint32_t kW = BP_CODE == 0 ? 12 : 6;
constexpr uint32_t kC = BP_CODE == 0 ? 6 : 3;
constexpr uint32_t kKMax = BP_CODE == 0 ? 128 : 64;
constexpr uint32_t kRMax = BP_CODE == 0 ? 256 : 128;
constexpr uint32_t kEMax = 2 * kKMax;
constexpr uint32_t kIterMax = BP_CODE == 0 ? 34 : 63;

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
struct Access {
  uint32_t rdata;
  bool error;
  bool ready;
};

class Bench {
 public:
  Bench() : context_(new VerilatedContext), dut_(new Vcq_bp_regs(context_.get())) {
    idle_inputs();
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  Vcq_bp_regs& dut() { return *dut_; }

  void idle_inputs() {
    dut_->s_apb_psel = 0;
    dut_->s_apb_penable = 0;
    dut_->s_apb_pwrite = 0;
    dut_->s_apb_paddr = 0;
    dut_->s_apb_pwdata = 0;
    dut_->s_apb_pstrb = 0xF;
    dut_->busy = 0;
    dut_->osd_busy = 0;
    dut_->ring_count = 0;
    clear_events();
  }

  void clear_events() {
    dut_->ev_round = 0;
    dut_->ev_protocol = 0;
    dut_->ev_segment = 0;
    dut_->ev_valid = 0;
    dut_->ev_converged = 0;
    dut_->ev_osd_ran = 0;
    dut_->ev_reasons = 0;
    dut_->ev_iterations = 0;
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 0;
    dut_->eval();
  }

  void reset(int cycles = 3) {
    dut_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) tick();
    dut_->rst_n = 1;
    dut_->eval();
  }

  // Setup phase, then the access phase. The block registers its event
  // inputs, so the caller's events are held through the setup cycle only
  // and reach the counters and error bits in the access cycle.
  Access apb(bool write, uint32_t addr, uint32_t data) {
    dut_->s_apb_psel = 1;
    dut_->s_apb_penable = 0;
    dut_->s_apb_pwrite = write;
    dut_->s_apb_paddr = addr;
    dut_->s_apb_pwdata = data;
    tick();
    clear_events();
    dut_->s_apb_penable = 1;
    dut_->eval();
    Access result{dut_->s_apb_prdata, dut_->s_apb_pslverr != 0, dut_->s_apb_pready != 0};
    tick();
    dut_->s_apb_psel = 0;
    dut_->s_apb_penable = 0;
    dut_->eval();
    return result;
  }

  Access read(uint32_t addr) { return apb(false, addr, 0); }
  Access write(uint32_t addr, uint32_t data) { return apb(true, addr, data); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcq_bp_regs> dut_;
};

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
int g_passed = 0;
int g_failed = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    ++g_passed;
  } else {
    ++g_failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

void expect_read(Bench& bench, uint32_t addr, uint32_t expected, const std::string& what) {
  Access a = bench.read(addr);
  check(!a.error && a.ready && a.rdata == expected,
        what + ": read " + hex(a.rdata) + (a.error ? " with pslverr" : "") + ", expected " +
            hex(expected));
}

void expect_write(Bench& bench, uint32_t addr, uint32_t data, bool refused,
                  const std::string& what) {
  Access a = bench.write(addr, data);
  check(a.ready && a.error == refused,
        what + ": write " + hex(data) + (a.error ? " refused" : " accepted"));
}

// one segment event held through the setup cycle of the next APB access
void segment_event(Bench& bench, uint32_t reasons, bool converged, bool osd_ran,
                   uint32_t iterations) {
  auto& dut = bench.dut();
  dut.ev_segment = 1;
  dut.ev_valid = reasons == 0;
  dut.ev_converged = converged;
  dut.ev_osd_ran = osd_ran;
  dut.ev_reasons = reasons;
  dut.ev_iterations = iterations;
}

// one cycle with the given events and no access
void event_cycle(Bench& bench) {
  bench.tick();
  bench.clear_events();
  bench.dut().eval();
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
const uint32_t kParams =
    kChecks | (kW << 8) | (kC << 16) | (uint32_t(BP_CHECK_TYPE) << 24) | (uint32_t(BP_CODE) << 25);
const uint32_t kLimits = kKMax | (kRMax << 10) | (kEMax << 20);

const uint32_t kCounters[] = {0x02C, 0x030, 0x034, 0x038, 0x03C, 0x040, 0x044, 0x048, 0x04C};

void test_header(Bench&) {
  check(CQB_REG_ID == 0x000 && CQB_REG_CNT_ROUNDS == 0x04C && CQB_REG_CNT_CLEAR == 0x028,
        "header offsets");
  check(CQB_ID_RESET == 0x43510300u && CQB_LLR_RESET == 0x1212u && CQB_SCALE_RESET == 2u &&
            CQB_CTRL_RESET == 3u,
        "header reset values");
  check(CQB_ITER_MAX(BP_CODE) == kIterMax, "header I_MAX");
  check(CQB_PARAMS_DEFAULT(BP_CODE, BP_CHECK_TYPE) == kParams, "header PARAMS");
  check(CQB_LIMITS_DEFAULT(BP_CODE) == kLimits, "header LIMITS");
  check(CQB_FRAME_SEGMENT_SHIFT == 27 && CQB_FRAME_ITER_SHIFT == 21 &&
            CQB_FRAME_REASON_MASK == 0x001F0000u && CQB_REASON_PROTOCOL == 0x10u,
        "header status fields");
}

void test_reset_values(Bench& bench) {
  bench.reset();
  expect_read(bench, 0x000, 0x43510300u, "ID reset");
  expect_read(bench, 0x004, kParams, "PARAMS");
  expect_read(bench, 0x008, kLimits, "LIMITS");
  expect_read(bench, 0x00C, 0x00000003u, "CTRL reset");
  expect_read(bench, 0x010, 0x00001212u, "LLR reset");
  expect_read(bench, 0x014, kIterMax, "ITER_LIMIT reset");
  expect_read(bench, 0x018, 0x00000002u, "SCALE reset");
  expect_read(bench, 0x01C, 0, "STATUS reset");
  expect_read(bench, 0x020, 0, "ERRORS reset");
  expect_read(bench, 0x024, 0, "IRQ_ENABLE reset");
  expect_read(bench, 0x028, 0, "CNT_CLEAR reads zero");
  for (uint32_t addr : kCounters) expect_read(bench, addr, 0, "counter reset " + hex(addr));
  auto& dut = bench.dut();
  check(dut.cfg_enable == 1 && dut.cfg_osd_enable == 1 && dut.cfg_llr_data == 0x12 &&
            dut.cfg_llr_meas == 0x12 && dut.cfg_limit == kIterMax && dut.cfg_scale == 2 &&
            dut.irq == 0,
        "settings outputs at reset");
}

void test_reset_behaviour(Bench& bench) {
  bench.reset();
  expect_write(bench, 0x00C, 0, false, "CTRL before reset");
  auto& dut = bench.dut();
  dut.rst_n = 0;
  dut.eval();
  check(dut.s_apb_pready == 0, "pready low in reset");
  Access a = bench.write(0x018, 4);
  check(!a.ready && !a.error, "access in reset not completed");
  dut.ev_round = 1;
  event_cycle(bench);
  bench.reset();
  check(dut.s_apb_pready == 1, "pready high after reset");
  expect_read(bench, 0x00C, 3, "CTRL back at reset value");
  expect_read(bench, 0x018, 2, "SCALE write in reset not taken");
  expect_read(bench, 0x04C, 0, "round in reset not counted");
}

void test_unmapped(Bench& bench) {
  bench.reset();
  const uint32_t bad[] = {0x050, 0x054, 0x0FC, 0x100, 0xFFC, 0x001, 0x002, 0x00E, 0x013};
  for (uint32_t addr : bad) {
    Access r = bench.read(addr);
    check(r.error && r.ready, "read of unmapped " + hex(addr) + " answers pslverr");
    Access w = bench.write(addr, 0);
    check(w.error && w.ready, "write of unmapped " + hex(addr) + " answers pslverr");
  }
  expect_read(bench, 0x00C, 3, "CTRL untouched by unmapped writes");
  expect_read(bench, 0x010, 0x1212, "LLR untouched by unmapped writes");
  expect_read(bench, 0x018, 2, "SCALE untouched by unmapped writes");
}

void test_read_only(Bench& bench) {
  bench.reset();
  const uint32_t ro[] = {0x000, 0x004, 0x008, 0x01C};
  for (uint32_t addr : ro) expect_write(bench, addr, 0xFFFFFFFFu, false, "RO " + hex(addr));
  for (uint32_t addr : kCounters) expect_write(bench, addr, 0xFFFFFFFFu, false, "RO " + hex(addr));
  expect_read(bench, 0x000, 0x43510300u, "ID after write");
  expect_read(bench, 0x004, kParams, "PARAMS after write");
  expect_read(bench, 0x008, kLimits, "LIMITS after write");
  expect_read(bench, 0x01C, 0, "STATUS after write");
  for (uint32_t addr : kCounters) expect_read(bench, addr, 0, "counter after write " + hex(addr));
}

void test_ctrl(Bench& bench) {
  bench.reset();
  auto& dut = bench.dut();
  expect_write(bench, 0x00C, 0, false, "CTRL clear");
  expect_read(bench, 0x00C, 0, "CTRL cleared");
  check(dut.cfg_enable == 0 && dut.cfg_osd_enable == 0, "CTRL outputs cleared");
  expect_write(bench, 0x00C, 0x2, false, "CTRL OSD only");
  check(dut.cfg_enable == 0 && dut.cfg_osd_enable == 1, "CTRL OSD only outputs");
  expect_write(bench, 0x00C, 0xFFFFFFFFu, false, "CTRL all ones");
  expect_read(bench, 0x00C, 3, "CTRL unlisted bits read zero");
  expect_write(bench, 0x024, 0xFFFFFFFFu, false, "IRQ_ENABLE all ones");
  expect_read(bench, 0x024, 3, "IRQ_ENABLE two bits");
}

void test_llr(Bench& bench) {
  bench.reset();
  auto& dut = bench.dut();
  expect_write(bench, 0x010, 0x7F01, false, "LLR 1 and 127");
  expect_read(bench, 0x010, 0x7F01, "LLR 1 and 127");
  check(dut.cfg_llr_data == 1 && dut.cfg_llr_meas == 127, "LLR outputs");
  const uint32_t refused[] = {0x0000, 0x0100, 0x0001, 0x0180, 0x8001, 0xFF7F, 0x7FFF, 0x8080};
  for (uint32_t value : refused) {
    expect_write(bench, 0x010, value, true, "LLR outside 1 .. 127");
    expect_read(bench, 0x010, 0x7F01, "LLR kept after refusal " + hex(value));
  }
  expect_write(bench, 0x010, 0xABCD0505u, false, "LLR with unlisted bits set");
  expect_read(bench, 0x010, 0x0505, "LLR ignores unlisted bits");
}

void test_iter_limit(Bench& bench) {
  bench.reset();
  auto& dut = bench.dut();
  struct Case {
    uint32_t write, stored;
  };
  const Case cases[] = {{0, 1},
                        {1, 1},
                        {5, 5},
                        {kIterMax - 1, kIterMax - 1},
                        {kIterMax, kIterMax},
                        {kIterMax + 1, kIterMax},
                        {63, kIterMax},
                        {64, kIterMax},
                        {0x80, kIterMax},
                        {0x85, kIterMax},
                        {0x80 + kIterMax, kIterMax},
                        {0xC0, kIterMax},
                        {255, kIterMax},
                        {0x100, 1},
                        {0xFFFFFF07u, 7}};
  for (const Case& c : cases) {
    expect_write(bench, 0x014, c.write, false, "ITER_LIMIT saturates, never refused");
    expect_read(bench, 0x014, c.stored, "ITER_LIMIT after " + hex(c.write));
    check(dut.cfg_limit == c.stored, "cfg_limit after " + hex(c.write));
  }
}

void test_scale(Bench& bench) {
  bench.reset();
  auto& dut = bench.dut();
  for (uint32_t value = 0; value <= 4; ++value) {
    expect_write(bench, 0x018, value, false, "SCALE " + std::to_string(value));
    expect_read(bench, 0x018, value, "SCALE " + std::to_string(value));
    check(dut.cfg_scale == value, "cfg_scale " + std::to_string(value));
  }
  for (uint32_t value = 5; value <= 7; ++value) {
    expect_write(bench, 0x018, value, true, "SCALE above 4");
    expect_read(bench, 0x018, 4, "SCALE kept after " + std::to_string(value));
  }
}

void test_status(Bench& bench) {
  bench.reset();
  auto& dut = bench.dut();
  const uint32_t ring_max = kW + 2 * kC;
  dut.busy = 1;
  expect_read(bench, 0x01C, 0x1, "STATUS busy");
  dut.busy = 0;
  dut.osd_busy = 1;
  expect_read(bench, 0x01C, 0x2, "STATUS OSD running");
  dut.osd_busy = 0;
  dut.ring_count = ring_max;
  expect_read(bench, 0x01C, ring_max << 8, "STATUS ring full");
  dut.ring_count = 0;
}

void test_errors(Bench& bench) {
  bench.reset();
  auto& dut = bench.dut();
  dut.ev_protocol = 1;
  event_cycle(bench);
  expect_read(bench, 0x020, 0x1, "ERRORS protocol set");
  check(dut.irq == 0, "irq low while disabled");
  expect_write(bench, 0x024, 0x1, false, "IRQ_ENABLE protocol");
  check(dut.irq == 1, "irq on protocol");

  // only the protocol reason leaves the decode bit clear
  segment_event(bench, 0x10, false, false, 3);
  event_cycle(bench);
  expect_read(bench, 0x020, 0x1, "protocol reason is no decode error");
  const uint32_t decode_reasons[] = {0x01, 0x02, 0x04, 0x08, 0x11};
  for (uint32_t reasons : decode_reasons) {
    expect_write(bench, 0x020, 0x2, false, "ERRORS clear decode");
    expect_read(bench, 0x020, 0x1, "ERRORS decode cleared");
    segment_event(bench, reasons, false, true, 5);
    event_cycle(bench);
    expect_read(bench, 0x020, 0x3, "ERRORS decode for reasons " + hex(reasons));
  }
  check(dut.irq == 1, "irq still on protocol");

  expect_write(bench, 0x020, 0x1, false, "ERRORS clear protocol");
  expect_read(bench, 0x020, 0x2, "ERRORS protocol cleared alone");
  check(dut.irq == 0, "irq low, decode not enabled");
  expect_write(bench, 0x024, 0x2, false, "IRQ_ENABLE decode");
  check(dut.irq == 1, "irq on decode");
  expect_write(bench, 0x020, 0xFFFFFFFFu, false, "ERRORS clear all");
  expect_read(bench, 0x020, 0, "ERRORS all clear");
  check(dut.irq == 0, "irq low after clear");

  // an event registered in the cycle of the clearing write leaves its bit set
  dut.ev_protocol = 1;
  expect_write(bench, 0x020, 0x1, false, "ERRORS clear with protocol event");
  expect_read(bench, 0x020, 0x1, "protocol event wins over the clear");
  segment_event(bench, 0x02, false, true, 4);
  expect_write(bench, 0x020, 0x3, false, "ERRORS clear with decode event");
  expect_read(bench, 0x020, 0x2, "decode event wins, protocol cleared");
  expect_write(bench, 0x020, 0x0, false, "ERRORS write of zero");
  expect_read(bench, 0x020, 0x2, "ERRORS write of zero clears nothing");
}

void test_counters(Bench& bench) {
  bench.reset();
  auto& dut = bench.dut();
  struct Segment {
    uint32_t reasons;
    bool converged, osd_ran;
    uint32_t iterations;
  };
  const Segment segments[] = {{0x00, true, false, 1},  {0x00, false, true, 34},
                              {0x01, false, false, 9}, {0x02, false, true, 12},
                              {0x04, false, true, 7},  {0x08, false, true, 63},
                              {0x10, true, false, 2},  {0x12, false, true, 20}};
  uint32_t windows = 0, converged = 0, osd = 0, inconsistent = 0, k_limit = 0, row_limit = 0;
  uint32_t invalid = 0, iterations = 0;
  for (const Segment& s : segments) {
    segment_event(bench, s.reasons, s.converged, s.osd_ran, s.iterations);
    event_cycle(bench);
    ++windows;
    converged += s.converged;
    osd += s.osd_ran;
    inconsistent += (s.reasons >> 1) & 1;
    k_limit += (s.reasons >> 2) & 1;
    row_limit += (s.reasons >> 3) & 1;
    invalid += s.reasons != 0;
    iterations += s.iterations;
  }
  for (int i = 0; i < 5; ++i) {
    dut.ev_round = 1;
    event_cycle(bench);
  }
  expect_read(bench, 0x02C, windows, "CNT_WINDOWS");
  expect_read(bench, 0x030, converged, "CNT_CONVERGED");
  expect_read(bench, 0x034, osd, "CNT_OSD_RUNS");
  expect_read(bench, 0x038, inconsistent, "CNT_OSD_INCONSIST");
  expect_read(bench, 0x03C, k_limit, "CNT_OSD_K_LIMIT");
  expect_read(bench, 0x040, row_limit, "CNT_OSD_ROW_LIMIT");
  expect_read(bench, 0x044, invalid, "CNT_INVALID");
  expect_read(bench, 0x048, iterations, "CNT_ITERATIONS");
  expect_read(bench, 0x04C, 5, "CNT_ROUNDS");

  // counters count during an access to another register
  segment_event(bench, 0, true, false, 3);
  dut.ev_round = 1;
  expect_read(bench, 0x000, 0x43510300u, "ID read during events");
  expect_read(bench, 0x02C, windows + 1, "segment counted during an access");
  expect_read(bench, 0x04C, 6, "round counted during an access");

  expect_write(bench, 0x028, 0x0, false, "CNT_CLEAR write of zero");
  expect_read(bench, 0x02C, windows + 1, "CNT_CLEAR of zero clears nothing");
  expect_read(bench, 0x028, 0, "CNT_CLEAR reads zero");

  // events registered in the cycle of the clear are not counted
  segment_event(bench, 0x02, true, true, 9);
  dut.ev_round = 1;
  expect_write(bench, 0x028, 0x1, false, "CNT_CLEAR with events");
  for (uint32_t addr : kCounters) expect_read(bench, addr, 0, "cleared " + hex(addr));
  expect_read(bench, 0x020, 0x2, "decode error of the clear cycle still set");

  dut.ev_round = 1;
  event_cycle(bench);
  expect_read(bench, 0x04C, 1, "counting resumes after the clear");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  test_header(bench);
  test_reset_values(bench);
  test_reset_behaviour(bench);
  test_unmapped(bench);
  test_read_only(bench);
  test_ctrl(bench);
  test_llr(bench);
  test_iter_limit(bench);
  test_scale(bench);
  test_status(bench);
  test_errors(bench);
  test_counters(bench);
  std::printf("bp_regs CODE=%d CHECK_TYPE=%d\n", BP_CODE, BP_CHECK_TYPE);
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}

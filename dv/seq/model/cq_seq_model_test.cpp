// ============================================================================
// cq_seq_model_test.cpp : directed programs for the sequencer model
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "cq_model.h"
#include "cq_seq_model.h"

using namespace cqseq;

namespace {

constexpr int D      = 17;
constexpr int STABS  = (D * D - 1) / 2;
constexpr int DATA   = D * D;
constexpr int QID_X  = DATA;
constexpr int QID_Z  = DATA + STABS;
constexpr int FEED_DATA = 36;  // first data feedline, ancillas sit on 0 to 35

int failures = 0;

#define CHECK(cond, ...)                                            \
  do {                                                              \
    if (!(cond)) {                                                  \
      ++failures;                                                   \
      std::printf("  FAIL line %d: %s: ", __LINE__, #cond);         \
      std::printf(__VA_ARGS__);                                     \
      std::printf("\n");                                            \
    }                                                               \
  } while (0)

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
struct Accepted {
  int64_t first_valid, cycle;
  uint64_t word;
};

struct SynBeat {
  int64_t first_valid, cycle;
  std::vector<uint8_t> word;
  bool user, last;
};

struct FrameWord {
  uint32_t data;
  bool last;
  int64_t earliest;
};

struct Bench {
  Model model;
  int64_t now = 0;

  // Fabric: result value of a QID in the readout of a tag, and whether it is sent
  int latency = 30;
  std::function<bool(int tag, int qid)> value = [](int, int) { return false; };
  std::function<bool(int tag, int qid)> sent = [](int, int) { return true; };
  std::deque<std::pair<int64_t, uint32_t>> beats;

  // Decoders and consumers
  std::deque<FrameWord> frames[2];  // 0 Z-check, 1 X-check
  bool cmd_ready = true, syn_ready = true, result_ready = true;

  // Logs
  std::vector<Accepted> commands, results;
  std::vector<SynBeat> syn[2];
  int64_t cmd_valid_since = -1, result_valid_since = -1, syn_valid_since[2] = {-1, -1};
  Outputs last;

  explicit Bench(const Params& params = Params{}) : model(params) {
    for (int f = 0; f < 73; ++f) {
      std::array<int, 8> role{}, index{};
      for (int i = 0; i < 8; ++i) {
        if (f < FEED_DATA) {
          int k = 8 * f + i;
          role[i] = k < STABS ? ROLE_X : ROLE_Z;
          index[i] = k < STABS ? k : k - STABS;
        } else {
          int q = 8 * (f - FEED_DATA) + i;
          role[i] = q < DATA ? ROLE_DATA : ROLE_UNUSED;
          index[i] = q < DATA ? q : 0;
        }
      }
      model.write_map(f, MapEntry::from_slots(role, index));
    }
  }

  void schedule_readout(int64_t accepted, int tag, bool final) {
    int64_t t = accepted + latency;
    int first = final ? FEED_DATA : 0, count = final ? 37 : 36;
    for (int f = first; f < first + count; ++f) {
      uint32_t bits = 0, mask = 0;
      for (int i = 0; i < 8; ++i) {
        int qid;
        if (final) {
          int q = 8 * (f - FEED_DATA) + i;
          if (q >= DATA) continue;
          qid = q;
        } else {
          qid = DATA + 8 * f + i;
        }
        if (!sent(tag, qid)) continue;
        mask |= 1u << i;
        if (value(tag, qid)) bits |= 1u << i;
      }
      if (!beats.empty() && beats.back().first >= t) t = beats.back().first + 1;
      beats.push_back({t++, bits | (mask << 8) | (static_cast<uint32_t>(f) << 16) | (static_cast<uint32_t>(tag) << 24)});
    }
  }

  // One segment per experiment and type: ten data words then the status word
  void send_segment(int type, int64_t from, uint16_t index, bool flip, bool valid, bool last_segment,
                    const std::vector<uint32_t>& words = {}) {
    for (int w = 0; w < 10; ++w)
      frames[type].push_back({w < static_cast<int>(words.size()) ? words[w] : 0u, false, from});
    uint32_t status = index | (flip ? 1u << 16 : 0) | (valid ? 1u << 17 : 0) | (last_segment ? 1u << 18 : 0);
    frames[type].push_back({status, true, from});
  }

  Outputs cycle(Inputs in = Inputs{}) {
    in.cmd_tready = cmd_ready;
    in.syn_x_tready = in.syn_z_tready = syn_ready;
    in.result_tready = result_ready;
    bool fabric_beat = !beats.empty() && beats.front().first <= now;
    if (fabric_beat) {
      in.meas_tvalid = true;
      in.meas_tdata = beats.front().second;
    }
    for (int type : {0, 1}) {
      if (frames[type].empty() || frames[type].front().earliest > now) continue;
      (type ? in.frame_x_tvalid : in.frame_z_tvalid) = true;
      (type ? in.frame_x_tdata : in.frame_z_tdata) = frames[type].front().data;
      (type ? in.frame_x_tlast : in.frame_z_tlast) = frames[type].front().last;
    }

    Outputs out = model.outputs(in);
    last = out;

    if (fabric_beat && out.meas_tready) beats.pop_front();
    for (int type : {0, 1}) {
      bool valid = type ? in.frame_x_tvalid : in.frame_z_tvalid;
      bool ready = type ? out.frame_x_tready : out.frame_z_tready;
      if (valid && ready) frames[type].pop_front();
    }

    if (out.cmd_tvalid) {
      if (cmd_valid_since < 0) cmd_valid_since = now;
      if (in.cmd_tready) {
        commands.push_back({cmd_valid_since, now, out.cmd_tdata});
        Command c = Command::decode(out.cmd_tdata);
        if (c.kind != 0) schedule_readout(now, c.tag, c.kind == 2);
        cmd_valid_since = -1;
      }
    } else {
      cmd_valid_since = -1;
    }

    for (int type : {0, 1}) {
      bool valid = type ? out.syn_x_tvalid : out.syn_z_tvalid;
      if (!valid) continue;
      if (syn_valid_since[type] < 0) syn_valid_since[type] = now;
      if (syn_ready) {
        syn[type].push_back({syn_valid_since[type], now, type ? out.syn_x_tdata : out.syn_z_tdata,
                             type ? out.syn_x_tuser : out.syn_z_tuser, type ? out.syn_x_tlast : out.syn_z_tlast});
        syn_valid_since[type] = -1;
      }
    }

    if (out.result_tvalid) {
      if (result_valid_since < 0) result_valid_since = now;
      if (result_ready) {
        results.push_back({result_valid_since, now, out.result_tdata});
        result_valid_since = -1;
      }
    }

    model.step(in);
    ++now;
    return out;
  }

  void run(int cycles) {
    for (int k = 0; k < cycles; ++k) cycle();
  }

  // Setup and access phase; returns the access cycle
  int64_t apb(bool write, uint32_t address, uint32_t data, uint32_t* rdata = nullptr, bool* error = nullptr) {
    Inputs in;
    in.psel = true;
    in.pwrite = write;
    in.paddr = address;
    in.pwdata = data;
    cycle(in);
    in.penable = true;
    int64_t access = now;
    Outputs out = cycle(in);
    if (rdata) *rdata = out.prdata;
    if (error) *error = out.pslverr;
    return access;
  }
  uint32_t read(uint32_t address, bool* error = nullptr) {
    uint32_t value = 0;
    apb(false, address, 0, &value, error);
    return value;
  }
  int64_t write(uint32_t address, uint32_t data, bool* error = nullptr) {
    return apb(true, address, data, nullptr, error);
  }

  void load(const std::vector<uint64_t>& program, int at = 0) {
    for (size_t k = 0; k < program.size(); ++k) model.write_program(at + static_cast<int>(k), program[k]);
  }
  int64_t start_run() { return write(REG_CTRL, 1); }
};

std::vector<uint8_t> support_parity(int type, const std::vector<uint8_t>& data) {
  cq::Geometry geo(D, type);
  std::vector<uint8_t> word(STABS, 0);
  for (int s = 0; s < STABS; ++s)
    for (int q : geo.stab_qubits(s)) word[s] ^= data[q];
  return word;
}

int popcount(const std::vector<uint8_t>& word) {
  int n = 0;
  for (uint8_t b : word) n += b;
  return n;
}

// ----------------------------------------------------------------------------
// Registers and RAM windows
// ----------------------------------------------------------------------------
void test_registers() {
  Bench b;
  bool err = false;
  CHECK(b.read(REG_ID, &err) == 0x43530100 && !err, "ID");
  CHECK(b.read(REG_PARAMS) == (17u | 80u << 8 | 4u << 16 | 64u << 20), "PARAMS");
  CHECK(b.read(REG_ROUND_TIMEOUT) == 1000, "timeout reset value");
  b.read(0x03C, &err);
  CHECK(err, "unmapped read answers pslverr");
  b.write(0x1F0, 5, &err);
  CHECK(err, "unmapped write answers pslverr");
  b.write(REG_ID, 5, &err);
  CHECK(!err && b.read(REG_ID) == 0x43530100, "read-only write ignored without error");
  b.write(REG_IRQ_ENABLE, 0xffffffff);
  CHECK(b.read(REG_IRQ_ENABLE) == ERR_MASK, "IRQ_ENABLE width");

  uint32_t time = 0;
  int64_t access = b.apb(false, REG_TIME_LO, 0, &time);
  CHECK(time == static_cast<uint32_t>(access), "TIME_LO %u at access %lld", time, (long long)access);
  CHECK(b.read(REG_TIME_HI) == 0, "TIME_HI");

  // Program window
  b.write(REG_PROG_ADDR, 5);
  b.write(REG_PROG_WDATA_LO, 0x11223344);
  b.write(REG_PROG_WDATA_HI, 0xa5a5a5a5);
  CHECK(b.read(REG_PROG_ADDR) == 6, "PROG_ADDR increments");
  CHECK(b.model.program_word(5) == 0xa5a5a5a511223344ull, "program word stored");
  b.write(REG_PROG_ADDR, 5);
  CHECK(b.read(REG_PROG_RDATA_LO) == 0x11223344 && b.read(REG_PROG_RDATA_HI) == 0xa5a5a5a5, "program readback");

  // Map window and its last feedline
  b.write(REG_MAP_ADDR, 79);
  b.write(REG_MAP_WDATA0, 0x12345678);
  b.write(REG_MAP_WDATA1, 0x9abcdef0);
  b.write(REG_MAP_WDATA2, 0xff123456, &err);
  CHECK(!err && b.read(REG_MAP_ADDR) == 80, "map write increments MAP_ADDR");
  b.write(REG_MAP_WDATA2, 0, &err);
  CHECK(err && b.read(REG_MAP_ADDR) == 80, "map write past the last feedline refused");
  b.write(REG_MAP_ADDR, 79);
  CHECK(b.read(REG_MAP_RDATA2) == 0x123456 && b.read(REG_MAP_RDATA0) == 0x12345678, "map readback");

  // Sticky bits, irq and counter clear through an IRQ instruction
  b.load({insn(OP_IRQ), insn(OP_HALT)});
  b.write(REG_IRQ_ENABLE, ERR_PROGRAM_IRQ);
  b.start_run();
  b.run(6);
  CHECK(b.model.errors() == ERR_PROGRAM_IRQ && b.last.irq, "IRQ instruction sets bit 9 and irq");
  CHECK(b.read(REG_PC) == 1, "PC of the HALT");
  b.write(REG_ERRORS, ERR_PROGRAM_IRQ);
  CHECK(b.read(REG_ERRORS) == 0 && !b.last.irq, "W1C clears bit 9 and irq");
}

// ----------------------------------------------------------------------------
// Release timing of plays
// ----------------------------------------------------------------------------
void test_play_timing() {
  Bench b;
  b.load({insn_retime(40), insn_play(0, 1, 2, 3), insn_play(0, 2, 0, 0), insn_play(5, 3, 0, 0), insn(OP_HALT)});
  int64_t a = b.start_run();
  b.run(80);
  // RETIME at a+3 sets PT = a+43; plays execute at a+4, a+5 and a+6
  CHECK(b.commands.size() == 3, "three commands, got %zu", b.commands.size());
  if (b.commands.size() == 3) {
    int64_t want[3] = {a + 43, a + 44, a + 48};
    for (int k = 0; k < 3; ++k) {
      CHECK(b.commands[k].first_valid == want[k] && b.commands[k].cycle == want[k], "command %d at %lld, want %lld",
            k, (long long)b.commands[k].cycle, (long long)want[k]);
    }
    Command c = Command::decode(b.commands[0].word);
    CHECK(c.kind == 0 && c.target == 1 && c.wave == 2 && c.param == 3 && c.tag == 0 &&
              c.stamp == static_cast<uint32_t>(a + 43),
          "play fields");
    CHECK(Command::decode(b.commands[1].word).stamp == static_cast<uint32_t>(a + 43), "second stamp");
  }
  CHECK(b.model.counters().commands == 3 && b.model.counters().late == 1, "commands %u late %u",
        b.model.counters().commands, b.model.counters().late);
  CHECK(b.model.errors() == ERR_LATE, "LATE bit");
  CHECK((b.read(REG_STATUS) & 1) == 0 && b.read(REG_PC) == 4, "halted at 4");
}

// ----------------------------------------------------------------------------
// Loops and a stalled consumer
// ----------------------------------------------------------------------------
void test_loop() {
  Bench b;
  b.load({insn_retime(0), insn_loop(2), insn_play(30, 9, 0, 0), insn_wait(10), insn(OP_ENDLOOP), insn(OP_HALT)});
  b.cmd_ready = false;
  int64_t a = b.start_run();
  // Plays execute at a+5, a+10 and a+15 with PT = a+3, a+13, a+23
  while (b.now < a + 40) b.cycle();
  CHECK(b.last.cmd_tvalid && Command::decode(b.last.cmd_tdata).stamp == static_cast<uint32_t>(a + 33),
        "first play held while not ready");
  b.cmd_ready = true;
  b.run(40);
  CHECK(b.commands.size() == 3, "three plays, got %zu", b.commands.size());
  if (b.commands.size() == 3) {
    CHECK(b.commands[0].first_valid == a + 33 && b.commands[0].cycle == a + 40, "first play");
    CHECK(b.commands[1].cycle == a + 43 && b.commands[2].cycle == a + 53, "later plays at %lld %lld",
          (long long)b.commands[1].cycle, (long long)b.commands[2].cycle);
  }
  CHECK(b.model.counters().late == 1, "only the held play is late");
  CHECK(b.read(REG_PC) == 5, "halted at 5");
}

// ----------------------------------------------------------------------------
// One experiment in reset mode, basis Z
// ----------------------------------------------------------------------------
void test_experiment() {
  Bench b;
  // X ancilla s of round r reads (s + r) % 3 == 0, Z ancilla s reads s % 5 == r,
  // data qubit q reads q % 7 == 0
  b.value = [](int tag, int qid) {
    if (qid < DATA) return qid % 7 == 0;
    if (qid < QID_Z) return (qid - QID_X + tag) % 3 == 0;
    return (qid - QID_Z) % 5 == tag;
  };
  b.load({insn_start(0, false, false), insn_retime(20), insn_meas(0, 7, 1, 2, false), insn_wait(200),
          insn_meas(0, 7, 1, 2, false), insn_wait(200), insn_meas(0, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  // START a+3, RETIME a+4 (PT = a+24), MEAS a+5
  while (b.now < a + 1200 && b.syn[0].size() < 3) b.cycle();
  CHECK(b.commands.size() == 3, "three triggers");
  CHECK(b.syn[0].size() == 3 && b.syn[1].size() == 3, "three rounds per decoder");
  if (b.commands.size() != 3 || b.syn[0].size() != 3 || b.syn[1].size() != 3) return;
  int64_t trig[3];
  for (int k = 0; k < 3; ++k) trig[k] = b.commands[k].cycle;
  CHECK(trig[0] == a + 24 && trig[1] == a + 224 && trig[2] == a + 424, "triggers on time");
  Command c = Command::decode(b.commands[2].word);
  CHECK(c.kind == 2 && c.tag == 2 && c.target == 8, "final trigger fields");

  // Last beat at trig + 30 + 35 (36 for the final), round presented six cycles later
  for (int k = 0; k < 3; ++k) {
    int64_t last_beat = trig[k] + 30 + (k == 2 ? 36 : 35);
    for (int type : {0, 1})
      CHECK(b.syn[type][k].first_valid == last_beat + 6, "round %d type %d presented at %lld, want %lld", k, type,
            (long long)b.syn[type][k].first_valid, (long long)(last_beat + 6));
  }

  // Words: Z sent as read, X against round 0
  for (int r = 0; r < 2; ++r) {
    std::vector<uint8_t> z(STABS), x(STABS);
    for (int s = 0; s < STABS; ++s) {
      z[s] = s % 5 == r;
      x[s] = ((s + r) % 3 == 0) ^ (s % 3 == 0);
    }
    CHECK(b.syn[0][r].word == z && !b.syn[0][r].user && !b.syn[0][r].last, "Z word round %d", r);
    CHECK(b.syn[1][r].word == x && !b.syn[1][r].user && !b.syn[1][r].last, "X word round %d", r);
  }
  std::vector<uint8_t> data(DATA);
  for (int q = 0; q < DATA; ++q) data[q] = q % 7 == 0;
  CHECK(b.syn[0][2].word == support_parity(0, data) && b.syn[0][2].user && b.syn[0][2].last, "final Z word");
  CHECK(b.syn[1][2].word == b.syn[1][1].word && b.syn[1][2].user && b.syn[1][2].last, "final X repeats");

  // Frames: one segment per type, Z flips
  int64_t final_formed = trig[2] + 30 + 36 + 3;  // F of the final slot
  int64_t from = b.now + 2;
  std::vector<uint32_t> frame(10, 0);
  frame[0] = 0x5;
  frame[9] = 0x1;
  b.send_segment(0, from, 0, true, true, true, frame);
  b.send_segment(1, from, 0, false, true, true);
  int64_t status = from + 10;
  while (b.now < status + 40) b.cycle();
  CHECK(b.results.size() == 1, "one result");
  if (b.results.size() != 1) return;
  int64_t join = std::max(status + 3, final_formed + 3);
  CHECK(b.results[0].first_valid == join + 1, "result at %lld, want %lld", (long long)b.results[0].first_valid,
        (long long)(join + 1));
  bool raw = false;
  for (int q = 0; q < D; ++q) raw ^= data[q];
  Result r = Result::decode(b.results[0].word);
  CHECK(r.experiment == 0 && r.rounds == 3 && r.raw == raw && r.corrected == !raw && r.valid && !r.aborted &&
            !r.basis_x && !r.timing && !r.readout && r.flip_z && !r.flip_x,
        "result word %016llx", (unsigned long long)b.results[0].word);
  CHECK(b.read(REG_SNAP_Z) == 0x5 && b.read(REG_SNAP_Z + 36) == 0x1 && b.read(REG_SNAP_Z_EXP) == 0x10000,
        "Z snapshot");
  CHECK(b.read(REG_CNT_ROUNDS) == 3 && b.read(REG_CNT_RESULTS) == 1 && b.read(REG_EXPERIMENTS) == 1, "counters");
  CHECK(b.model.errors() == 0 && (b.read(REG_STATUS) & 0x7) == 0, "no errors, idle");
}

// ----------------------------------------------------------------------------
// No-reset mode, basis X, a missing result closed at the deadline
// ----------------------------------------------------------------------------
void test_fill() {
  Bench b;
  // X ancilla 5 reads 1, 1 (missing in round 1), 1; Z ancilla 3 reads 1, 1, 0;
  // data qubit 0 reads 1
  b.value = [](int tag, int qid) {
    if (qid == QID_X + 5) return true;
    if (qid == QID_Z + 3) return tag < 2;
    return qid == 0;
  };
  b.sent = [](int tag, int qid) { return !(tag == 1 && qid == QID_X + 5); };
  b.write(REG_ROUND_TIMEOUT, 100);
  b.load({insn_start(0, true, true), insn_retime(20), insn_meas(0, 7, 1, 2, false), insn_wait(200),
          insn_meas(0, 7, 1, 2, false), insn_wait(200), insn_meas(0, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  while (b.now < a + 1200 && b.syn[1].size() < 3) b.cycle();
  CHECK(b.syn[0].size() == 3 && b.syn[1].size() == 3 && b.commands.size() == 3, "three rounds");
  if (b.syn[0].size() != 3 || b.syn[1].size() != 3 || b.commands.size() != 3) return;

  // Round 1 closes at its deadline: presented at accept + 100 + 2 + 3
  CHECK(b.syn[1][1].first_valid == b.commands[1].cycle + 105, "deadline round at %lld, want %lld",
        (long long)b.syn[1][1].first_valid, (long long)(b.commands[1].cycle + 105));

  // X (basis type): outcome of ancilla 5 is 1, 1 (fill), 1
  for (int r = 0; r < 2; ++r) {
    CHECK(popcount(b.syn[1][r].word) == 1 && b.syn[1][r].word[5] == 1, "X round %d", r);
  }
  // Z against round 0: outcomes 1, 0, so words 0, 1
  CHECK(popcount(b.syn[0][0].word) == 0, "Z round 0 zero");
  CHECK(popcount(b.syn[0][1].word) == 1 && b.syn[0][1].word[3] == 1, "Z round 1");
  std::vector<uint8_t> data(DATA, 0);
  data[0] = 1;
  CHECK(b.syn[1][2].word == support_parity(1, data), "final X word");
  CHECK(b.syn[0][2].word == b.syn[0][1].word, "final Z repeats");

  b.send_segment(0, b.now, 0, false, true, true);
  b.send_segment(1, b.now, 0, true, true, true);
  b.run(40);
  CHECK(b.results.size() == 1, "one result");
  if (b.results.empty()) return;
  Result r = Result::decode(b.results[0].word);
  CHECK(r.basis_x && r.raw && !r.corrected && r.readout && !r.timing && r.valid && r.rounds == 3, "result %016llx",
        (unsigned long long)b.results[0].word);
  CHECK(b.model.counters().incomplete == 1 && b.model.errors() == ERR_INCOMPLETE, "incomplete counted");
}

// ----------------------------------------------------------------------------
// Conditional play against the age of its result
// ----------------------------------------------------------------------------
// Z ancilla 3 is slot 3 of feedline 18, the nineteenth beat. The trigger goes
// out at a+24 and the play is scheduled for a+124, so a latency of 76 puts
// the beat at R - 6 and 77 at R - 5.
void run_cplay(int latency, bool polarity, bool expect_play, bool expect_unknown) {
  Bench b;
  b.latency = latency;
  b.value = [](int, int qid) { return qid == QID_Z + 3; };
  b.load({insn_start(0, false, false), insn_retime(20), insn_meas(0, 7, 1, 2, false),
          insn_cplay(100, 55, 1, 1, QID_Z + 3, 0, polarity), insn_wait(300), insn_meas(0, 8, 1, 2, true),
          insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  b.run(200);
  int plays = 0;
  for (const Accepted& c : b.commands)
    if (Command::decode(c.word).kind == 0) {
      ++plays;
      CHECK(c.cycle == a + 124 && Command::decode(c.word).target == 55, "play at %lld", (long long)c.cycle);
    }
  CHECK(plays == (expect_play ? 1 : 0), "latency %d polarity %d plays %d", latency, polarity, plays);
  const Counters& k = b.model.counters();
  CHECK(k.feedback == (expect_unknown ? 1u : 0u) && k.cond_false == (!expect_play && !expect_unknown ? 1u : 0u),
        "feedback %u false %u", k.feedback, k.cond_false);
  CHECK(((b.model.errors() & ERR_FEEDBACK) != 0) == expect_unknown, "FEEDBACK bit");
}

void test_cplay() {
  run_cplay(76, true, true, false);
  run_cplay(77, true, false, true);
  run_cplay(76, false, false, false);
}

// ----------------------------------------------------------------------------
// Branch on a result bit
// ----------------------------------------------------------------------------
void test_branch_bit() {
  Bench b;
  b.value = [](int, int qid) { return qid == QID_Z + 3; };
  b.load({insn_start(0, false, false), insn_retime(20), insn_meas(0, 7, 1, 2, false),
          insn_branch_bit(6, QID_Z + 3, 0, true), insn_play(0, 100, 0, 0), insn_branch(7), insn_play(0, 200, 0, 0),
          insn_meas(0, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  b.run(300);
  // Trigger at a+24, beat of Z ancilla 3 at t = a+24+30+18
  int64_t t = a + 24 + 30 + 18;
  bool found = false;
  for (const Accepted& c : b.commands) {
    Command cmd = Command::decode(c.word);
    CHECK(cmd.target != 100, "untaken path issued");
    if (cmd.target == 200) {
      found = true;
      CHECK(c.first_valid == t + 11, "taken path at %lld, want %lld", (long long)c.first_valid, (long long)(t + 11));
    }
  }
  CHECK(found, "taken path issued");
  CHECK(b.read(REG_PC) == 9, "halted");
}

// ----------------------------------------------------------------------------
// Branch on a logical
// ----------------------------------------------------------------------------
void test_branch_logical() {
  Bench b;
  b.load({insn_start(0, false, false), insn_retime(10), insn_meas(0, 8, 1, 2, true), insn(OP_END),
          insn_branch_logical(6, false, 0, true), insn(OP_HALT), insn_play(0, 300, 0, 0), insn(OP_HALT)});
  b.start_run();
  while (b.syn[0].empty() && b.now < 400) b.cycle();
  int64_t from = b.now + 5;
  b.send_segment(0, from, 0, false, true, false);
  b.send_segment(0, from, 1, true, true, true);
  b.send_segment(1, from, 0, false, true, true);
  // The last status word of the Z-check decoder is accepted at from + 21
  int64_t status = from + 21;
  b.run(60);
  CHECK(b.commands.size() == 2, "trigger and play, got %zu", b.commands.size());
  if (b.commands.size() == 2) {
    CHECK(Command::decode(b.commands[1].word).target == 300 && b.commands[1].first_valid == status + 9,
          "play at %lld, want %lld", (long long)b.commands[1].first_valid, (long long)(status + 9));
  }
  CHECK(b.results.size() == 1 && Result::decode(b.results[0].word).flip_z, "result with Z flip");
}

// ----------------------------------------------------------------------------
// Program errors
// ----------------------------------------------------------------------------
void test_program_errors() {
  {
    Bench b;
    b.load({insn(OP_NOP), insn_meas(0, 0, 0, 0, false), insn(OP_HALT)});
    b.start_run();
    b.run(10);
    CHECK(b.read(REG_PROG_ERROR) == (1u | 1u << 12), "MEAS outside an experiment");
    CHECK((b.read(REG_STATUS) & 0xf) == 0x8 && b.model.errors() == ERR_PROGRAM, "halted by the error");
    CHECK(b.read(REG_PC) == 0 && b.model.queue_occupancy() == 0, "no effect");
  }
  {
    Bench b;
    b.load({insn_loop(1), insn(OP_ENDLOOP), insn(OP_ENDLOOP), insn(OP_HALT)});
    b.start_run();
    b.run(20);
    CHECK(b.read(REG_PROG_ERROR) == (2u | 2u << 12), "ENDLOOP with no loop open: %x", b.read(REG_PROG_ERROR));
  }
  {
    // END without final MEAS: the trigger for a+1003 is discarded at B + 1,
    // its slot is taken at B + 3 and the closing entry at B + 4
    Bench b;
    b.load({insn_start(0, false, false), insn_meas(1000, 0, 0, 0, false), insn(OP_END), insn(OP_HALT)});
    int64_t a = b.start_run();
    int64_t e = a + 5;
    bool busy_seen = false;
    while (b.now < e + 30) {
      if (b.now == e + 2) busy_seen = (b.read(REG_STATUS) & 0x6) == 0x6;
      b.cycle();
    }
    CHECK(busy_seen, "busy and open after the error");
    CHECK(b.read(REG_PROG_ERROR) == (2u | 3u << 12), "END without final");
    CHECK(b.commands.empty(), "trigger discarded");
    CHECK(b.syn[0].size() == 1 && b.syn[1].size() == 1, "closing beats");
    if (b.syn[0].size() == 1) {
      CHECK(b.syn[0][0].first_valid == e + 7 && b.syn[0][0].user && b.syn[0][0].last &&
                popcount(b.syn[0][0].word) == 0,
            "closing beat at %lld, want %lld", (long long)b.syn[0][0].first_valid, (long long)(e + 7));
    }
    b.send_segment(0, b.now, 0, false, true, true);
    b.send_segment(1, b.now, 0, false, true, true);
    b.run(30);
    CHECK(b.results.size() == 1, "result");
    if (!b.results.empty()) {
      Result r = Result::decode(b.results[0].word);
      CHECK(r.aborted && !r.raw && r.rounds == 1 && r.experiment == 0, "aborted result");
    }
    CHECK((b.read(REG_STATUS) & 0x6) == 0, "busy cleared");
  }
}

// ----------------------------------------------------------------------------
// Abort
// ----------------------------------------------------------------------------
void test_abort() {
  Bench b;
  b.load({insn_start(0, false, false), insn_retime(20), insn_meas(0, 7, 1, 2, false), insn_play(40, 1, 0, 0),
          insn_play(500, 2, 0, 0), insn_wait(1000), insn_meas(0, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  while (b.now < a + 100) b.cycle();
  int64_t abort_write = b.write(REG_CTRL, 2);
  int64_t bcycle = abort_write + 1;
  b.run(300);
  // Trigger at a+24 and the first play at a+64 go out; the play for a+524 is discarded
  CHECK(b.commands.size() == 2, "two commands, got %zu", b.commands.size());
  CHECK(b.model.queue_occupancy() == 0, "queue flushed");
  // Syndrome round formed normally, then the closing beat
  CHECK(b.syn[0].size() == 2, "syndrome and closing beats, got %zu", b.syn[0].size());
  if (b.syn[0].size() == 2) {
    CHECK(!b.syn[0][0].last && b.syn[0][1].last && b.syn[0][1].user, "closing beat last");
    CHECK(b.syn[0][1].first_valid == bcycle + 6, "closing at %lld, want %lld", (long long)b.syn[0][1].first_valid,
          (long long)(bcycle + 6));
    CHECK(b.syn[0][1].word == b.syn[0][0].word && b.syn[1][1].word == b.syn[1][0].word, "closing repeats");
  }
  b.send_segment(0, b.now, 0, false, true, true);
  b.send_segment(1, b.now, 0, false, true, true);
  b.run(30);
  CHECK(b.results.size() == 1 && Result::decode(b.results[0].word).aborted &&
            Result::decode(b.results[0].word).rounds == 2,
        "aborted result");
  CHECK((b.read(REG_STATUS) & 0x7) == 0, "idle");
}

// After HALT the final slot still waits for its trigger. An abort with no run
// discards it, and it is formed at B + 3 as the closing entry.
void test_abort_final() {
  Bench b;
  b.load({insn_start(0, false, false), insn_retime(20), insn_meas(0, 7, 1, 2, false), insn_meas(500, 8, 1, 2, true),
          insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  while (b.now < a + 200) b.cycle();
  CHECK((b.read(REG_STATUS) & 0x7) == 0x4, "halted with the experiment open");
  int64_t bcycle = b.write(REG_CTRL, 2) + 1;
  b.run(700);
  CHECK(b.commands.size() == 1, "final trigger discarded");
  CHECK(b.syn[1].size() == 2, "syndrome and closing beats");
  if (b.syn[1].size() == 2) {
    CHECK(b.syn[1][1].first_valid == bcycle + 6 && b.syn[1][1].user && b.syn[1][1].last, "closing at %lld, want %lld",
          (long long)b.syn[1][1].first_valid, (long long)(bcycle + 6));
  }
  b.send_segment(0, b.now, 0, false, true, true);
  b.send_segment(1, b.now, 0, false, true, true);
  b.run(30);
  CHECK(b.results.size() == 1 && Result::decode(b.results[0].word).aborted &&
            Result::decode(b.results[0].word).rounds == 2,
        "aborted result");
}

// A trigger presented in B and accepted later still goes out, and its
// readout is unexpected. The discarded syndrome slot writes nothing and the
// final slot closes the experiment.
void test_abort_presented() {
  Bench b;
  b.cmd_ready = false;
  b.load({insn_start(0, false, false), insn_retime(20), insn_meas(0, 7, 1, 2, false), insn_wait(10000),
          insn_meas(0, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  while (b.now < a + 98) b.cycle();
  int64_t bcycle = b.write(REG_CTRL, 2) + 1;
  while (b.now < a + 150) b.cycle();
  b.cmd_ready = true;
  b.run(400);
  CHECK(b.commands.size() == 1 && b.commands[0].first_valid == a + 24 && b.commands[0].cycle == a + 150,
        "held trigger goes out");
  CHECK(b.model.counters().unexpected == 288 && b.model.counters().late == 1, "unexpected %u late %u",
        b.model.counters().unexpected, b.model.counters().late);
  CHECK(b.syn[0].size() == 1 && b.syn[0][0].first_valid == bcycle + 7 && b.syn[0][0].last, "closing beat only");
  b.send_segment(0, b.now, 0, false, true, true);
  b.send_segment(1, b.now, 0, false, true, true);
  b.run(30);
  CHECK(b.results.size() == 1 && Result::decode(b.results[0].word).aborted &&
            Result::decode(b.results[0].word).rounds == 1 && !Result::decode(b.results[0].word).timing,
        "aborted result %016llx", b.results.empty() ? 0ull : (unsigned long long)b.results[0].word);
}

// ----------------------------------------------------------------------------
// Refused accesses while running and with an experiment open
// ----------------------------------------------------------------------------
void test_refused() {
  Bench b;
  b.load({insn_start(0, false, false), insn_wait(100000), insn_meas(0, 0, 0, 0, false), insn_branch(3)});
  b.start_run();
  b.run(5);
  bool err = false;
  b.write(REG_PROG_ADDR, 1);
  b.write(REG_PROG_WDATA_HI, 0x12345678, &err);
  CHECK(err && b.model.program_word(1) == insn_wait(100000) && b.read(REG_PROG_ADDR) == 1,
        "program write refused while running");
  b.read(REG_PROG_RDATA_LO, &err);
  CHECK(err, "program read refused while running");
  b.write(REG_MAP_ADDR, 3);
  b.write(REG_MAP_WDATA2, 0, &err);
  CHECK(err && b.read(REG_MAP_ADDR) == 3, "map write refused with an experiment open");
  b.read(REG_MAP_RDATA0, &err);
  CHECK(err, "map read refused with an experiment open");
  b.write(REG_CTRL, 1, &err);
  CHECK(!err, "run while running is ignored without error");
}

// ----------------------------------------------------------------------------
// Frame order and invalid segments
// ----------------------------------------------------------------------------
void test_frames() {
  Bench b;
  b.load({insn_start(0, false, false), insn_meas(10, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  b.start_run();
  while (b.syn[0].empty() && b.now < 300) b.cycle();
  b.send_segment(0, b.now, 1, false, true, true);
  b.send_segment(1, b.now, 0, false, false, true);
  b.run(30);
  CHECK(b.results.size() == 1, "result");
  if (!b.results.empty()) {
    Result r = Result::decode(b.results[0].word);
    CHECK(!r.valid && r.order_z && !r.order_x && r.invalid_x && !r.invalid_z, "flags %016llx",
          (unsigned long long)b.results[0].word);
  }
  CHECK(b.model.counters().order == 1 && b.model.counters().invalid == 1, "counted");
  CHECK(b.model.errors() == (ERR_ORDER | ERR_INVALID), "sticky bits %x", b.model.errors());
}

// ----------------------------------------------------------------------------
// Result beats that cannot be placed
// ----------------------------------------------------------------------------
void test_unexpected() {
  Bench b;
  Inputs in;
  in.meas_tvalid = true;
  in.meas_tdata = 0x0f | 0x0f << 8 | 5 << 16 | 3 << 24;
  b.cycle(in);
  in.meas_tdata = 0x03 << 8 | 100 << 16;
  b.cycle(in);
  b.run(2);
  CHECK(b.model.counters().unexpected == 6 && b.model.errors() == ERR_UNEXPECTED, "unexpected %u",
        b.model.counters().unexpected);
  b.write(REG_CNT_CLEAR, 1);
  CHECK(b.read(REG_CNT_UNEXPECTED) == 0 && b.model.errors() == ERR_UNEXPECTED, "counter cleared, bit kept");
}

// ----------------------------------------------------------------------------
// Slot credit and slip cycles
// ----------------------------------------------------------------------------
// The fifth MEAS waits for slot 0, taken at a+162 after the readout of tag 0
// (trigger a+24, beats a+124 to a+159). Every stall cycle from a+24 on slips.
// The final MEAS then waits for slot 1, whose beats follow at a+160 to a+195.
void test_slip() {
  Bench b;
  b.latency = 100;
  std::vector<uint64_t> program = {insn_start(0, false, false), insn_retime(20)};
  for (int k = 0; k < 5; ++k) program.push_back(insn_meas(0, 7, 1, 2, false));
  program.push_back(insn_meas(0, 8, 1, 2, true));
  program.push_back(insn(OP_END));
  program.push_back(insn(OP_HALT));
  b.load(program);
  int64_t a = b.start_run();
  b.run(500);
  CHECK(b.commands.size() == 6, "six triggers, got %zu", b.commands.size());
  if (b.commands.size() == 6) {
    CHECK(b.commands[4].first_valid == a + 166, "fifth trigger at %lld, want %lld",
          (long long)b.commands[4].first_valid, (long long)(a + 166));
    CHECK(b.commands[5].first_valid == a + 202, "final trigger at %lld, want %lld",
          (long long)b.commands[5].first_valid, (long long)(a + 202));
  }
  CHECK(b.model.counters().slip == 139 + 35, "slip cycles %u", b.model.counters().slip);
  CHECK((b.model.errors() & ERR_SLIP) != 0, "SLIP bit");
  b.send_segment(0, b.now, 0, false, true, true);
  b.send_segment(1, b.now, 0, false, true, true);
  b.run(30);
  CHECK(b.results.size() == 1 && Result::decode(b.results[0].word).timing, "timing flag");
}

// ----------------------------------------------------------------------------
// FIFO credit under decoder backpressure
// ----------------------------------------------------------------------------
void test_fifo_credit() {
  Bench b;
  b.latency = 2;
  b.syn_ready = false;
  b.load({insn_start(0, false, false), insn_retime(20), insn_loop(69), insn_meas(0, 7, 1, 2, false), insn_wait(40),
          insn(OP_ENDLOOP), insn_meas(0, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  int64_t release = a + 3500;
  while (b.now < release - 10) b.cycle();
  CHECK(b.commands.size() == 63, "63 rounds reserved, got %zu triggers", b.commands.size());
  CHECK(((b.read(REG_STATUS) >> 16) & 0x7f) == 63 && ((b.read(REG_STATUS) >> 24) & 0x7f) == 63, "FIFOs hold 63");
  CHECK(b.read(REG_PEAK_FIFO) == (63u | 63u << 8), "peak %x", b.read(REG_PEAK_FIFO));
  while (b.now < release) b.cycle();
  b.syn_ready = true;
  b.run(20);
  CHECK(b.commands.size() >= 64 && b.commands[63].first_valid == release + 4, "64th trigger at %lld, want %lld",
        b.commands.size() >= 64 ? (long long)b.commands[63].first_valid : -1LL, (long long)(release + 4));
  b.run(3000);
  CHECK(b.syn[0].size() == 71 && b.syn[1].size() == 71 && b.model.counters().rounds == 71, "71 rounds");
  CHECK(b.model.counters().slip > 0, "the stalled decoder made the core slip");
}

// ----------------------------------------------------------------------------
// Experiments in flight and result backpressure
// ----------------------------------------------------------------------------
void test_in_flight() {
  Bench b;
  std::vector<uint64_t> program;
  for (int k = 0; k < 6; ++k) {
    program.push_back(insn_start(0, false, k % 2));
    program.push_back(insn_meas(10, 8, 1, 2, true));
    program.push_back(insn(OP_END));
  }
  program.push_back(insn(OP_HALT));
  b.load(program);
  b.result_ready = false;
  b.start_run();
  b.run(2000);
  CHECK(b.read(REG_EXPERIMENTS) == 4 && b.model.experiments_started() == 4, "four experiments in flight");
  for (int k = 0; k < 6; ++k) {
    b.send_segment(0, b.now, 0, false, true, true);
    b.send_segment(1, b.now, 0, k == 1, true, true);
  }
  b.run(2000);
  CHECK(b.model.results_joined() == 4 && b.results.empty(), "four results joined while held, got %u",
        b.model.results_joined());
  CHECK(b.read(REG_EXPERIMENTS) == 6, "joins free the START");
  b.result_ready = true;
  b.run(2000);
  CHECK(b.results.size() == 6 && b.read(REG_EXPERIMENTS) == 6, "all results, got %zu", b.results.size());
  for (size_t k = 0; k < b.results.size(); ++k) {
    Result r = Result::decode(b.results[k].word);
    CHECK(r.experiment == static_cast<int>(k) && r.basis_x == (k % 2 == 1) && r.rounds == 1, "result %zu", k);
    if (k == 1) CHECK(r.flip_x && r.corrected != r.raw, "X flip corrects basis X");
  }
}

// ----------------------------------------------------------------------------
// Summary queue full
// ----------------------------------------------------------------------------
void test_frame_ready() {
  Bench b;
  for (int k = 0; k < 5; ++k) b.send_segment(0, 0, 0, false, true, true);
  // Status words accepted at 10, 21, 32 and 43; the fourth summary is pushed
  // in 44 and counted from 45
  int64_t low = -1;
  while (b.now < 80) {
    b.cycle();
    if (!b.last.frame_z_tready && low < 0) low = b.now - 1;
  }
  CHECK(low == 45, "s_frame_z_tready low from %lld, want 45", (long long)low);
  CHECK(b.frames[0].size() == 10 && b.last.frame_x_tready, "fifth segment held after its first word");
}

// Five last status words back to back on both streams with no experiment
// started: accepted in 0 to 4, pushed in 1 to 5, and the push in 5 finds four
void test_overrun() {
  Bench b;
  uint32_t status = 1u << 17 | 1u << 18;
  for (int k = 0; k < 5; ++k)
    for (int type : {0, 1}) b.frames[type].push_back({status, true, 0});
  int64_t low = -1;
  while (b.now < 20) {
    b.cycle();
    if (!b.last.frame_z_tready && low < 0) low = b.now - 1;
  }
  CHECK(low == 5 && !b.last.frame_x_tready, "s_frame_z_tready low from %lld, want 5", (long long)low);
  CHECK(b.frames[0].empty() && b.frames[1].empty(), "all five status words accepted");
  CHECK(b.model.counters().overrun == 2 && b.model.errors() == ERR_OVERRUN, "overrun %u, errors %x",
        b.model.counters().overrun, b.model.errors());
  CHECK(b.read(REG_CNT_OVERRUN) == 2 && b.read(REG_SNAP_Z_EXP) == (1u << 16 | 4u), "counter and snapshot");
  CHECK(b.results.empty(), "no result");
}

// ----------------------------------------------------------------------------
// Duplicate results
// ----------------------------------------------------------------------------
void test_duplicate() {
  Bench b;
  b.load({insn_start(0, false, false), insn_meas(10, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  int64_t a = b.start_run();
  while (b.now < a + 14 + 30) b.cycle();
  // Feedline 36 again in the middle of the readout
  std::pair<int64_t, uint32_t> again{b.now + 10, 0xffu << 8 | 36u << 16};
  b.beats.insert(std::upper_bound(b.beats.begin(), b.beats.end(), again,
                                  [](const auto& x, const auto& y) { return x.first < y.first; }),
                 again);
  b.run(100);
  CHECK(b.model.counters().duplicate == 8 && b.model.counters().unexpected == 0, "duplicates %u",
        b.model.counters().duplicate);
  CHECK(b.syn[0].size() == 1, "round formed");
}

// ----------------------------------------------------------------------------
// Reset keeps the RAMs
// ----------------------------------------------------------------------------
void test_reset() {
  Bench b;
  b.load({insn_retime(10), insn_play(0, 1, 0, 0), insn(OP_HALT)});
  b.write(REG_START_PC, 0);
  b.write(REG_ROUND_TIMEOUT, 7);
  b.start_run();
  b.run(30);
  b.model.reset();
  b.now = 0;
  CHECK(b.model.now() == 0 && b.read(REG_ROUND_TIMEOUT) == 1000 && b.read(REG_CNT_COMMANDS) == 0, "registers reset");
  CHECK(b.model.program_word(1) == insn_play(0, 1, 0, 0) && b.model.map_entry(36).role(0) == ROLE_DATA, "RAMs kept");
}

// ----------------------------------------------------------------------------
// Queue field of STATUS, timeout floor and the RAM read windows
// ----------------------------------------------------------------------------
void test_windows() {
  Bench b;
  b.load({insn_retime(1000), insn_play(0, 1, 0, 0), insn(OP_HALT)});
  int64_t a = b.start_run();
  int64_t play = a + 4;
  while (b.now < play + 1) b.cycle();
  CHECK(((b.model.read_register(REG_STATUS) >> 8) & 0x7f) == 0, "command not counted in E + 1");
  b.cycle();
  CHECK(((b.model.read_register(REG_STATUS) >> 8) & 0x7f) == 1, "command counted from E + 2");
  b.run(1200);

  // Address writes load the window, data writes do not
  b.write(REG_PROG_ADDR, 40);
  b.write(REG_PROG_WDATA_LO, 0x01020304);
  b.write(REG_PROG_WDATA_HI, 0x05060708);
  CHECK(b.read(REG_PROG_RDATA_LO) == 0 && b.read(REG_PROG_ADDR) == 41, "data write leaves PROG_RDATA");
  b.write(REG_PROG_ADDR, 40);
  CHECK(b.read(REG_PROG_RDATA_HI) == 0x05060708, "address write loads PROG_RDATA");
  b.write(REG_MAP_ADDR, 36);
  uint32_t entry = b.read(REG_MAP_RDATA0);
  CHECK(entry == b.model.map_entry(36).words[0] && entry != 0, "address write loads MAP_RDATA");
  b.write(REG_MAP_ADDR, 80);
  CHECK(b.read(REG_MAP_RDATA0) == 0 && b.read(REG_MAP_RDATA2) == 0, "MAP_RDATA zero past the last feedline");
  b.write(REG_MAP_ADDR, 127);
  CHECK(b.read(REG_MAP_RDATA1) == 0, "MAP_RDATA zero at 127");

  // Timeouts 0 and 1 act as 2: a round with no result closes two cycles after its trigger
  for (uint32_t timeout : {0u, 1u, 2u}) {
    Bench t;
    t.sent = [](int, int) { return false; };
    t.write(REG_ROUND_TIMEOUT, timeout);
    CHECK(t.read(REG_ROUND_TIMEOUT) == timeout, "timeout %u reads back", timeout);
    t.load({insn_start(0, false, false), insn_retime(20), insn_meas(0, 7, 1, 2, false), insn_wait(100),
            insn_meas(0, 7, 1, 2, true), insn(OP_END), insn(OP_HALT)});
    int64_t run = t.start_run();
    while (t.now < run + 400 && t.syn[0].size() < 2) t.cycle();
    CHECK(t.syn[0].size() == 2 && t.commands.size() == 2, "timeout %u: two rounds", timeout);
    if (t.syn[0].empty() || t.commands.empty()) continue;
    CHECK(t.syn[0][0].first_valid == t.commands[0].cycle + 2 + 2 + 3, "timeout %u: round at %lld, want %lld",
          timeout, (long long)t.syn[0][0].first_valid, (long long)(t.commands[0].cycle + 7));
  }
}

// ----------------------------------------------------------------------------
// Small build
// ----------------------------------------------------------------------------
// At D = 3 a map index keeps four bits, a round has four stabilizers and a
// frame one word, and the rest of the snapshot window reads 0.
void test_small() {
  Params params;
  params.d = 3;
  Bench b(params);
  CHECK(b.read(REG_PARAMS) == (3u | 80u << 8 | 4u << 16 | 64u << 20), "PARAMS %x", b.read(REG_PARAMS));

  // Slot 0 X ancilla 0x1f3 stored as 3, slot 1 data 0x1ff stored as 15
  b.write(REG_MAP_ADDR, 0);
  b.write(REG_MAP_WDATA0, (1u << 9 | 0x1f3) | (3u << 9 | 0x1ff) << 11);
  b.write(REG_MAP_WDATA1, 0);
  b.write(REG_MAP_WDATA2, 0);
  b.write(REG_MAP_ADDR, 0);
  CHECK(b.read(REG_MAP_RDATA0) == ((1u << 9 | 3) | (3u << 9 | 15) << 11), "map index bits %x",
        b.read(REG_MAP_RDATA0));
  CHECK(b.model.map_entry(0).index(0) == 3 && b.model.map_entry(0).role(1) == ROLE_DATA, "stored entry");

  bool err = true;
  for (uint32_t word = 0; word < 10; ++word) {
    b.read(REG_SNAP_Z + 4 * word, &err);
    CHECK(!err, "SNAP_Z word %u mapped", word);
    CHECK(b.read(REG_SNAP_X + 4 * word) == 0, "SNAP_X word %u", word);
  }
  b.read(REG_SNAP_Z + 40, &err);
  CHECK(!err, "SNAP_Z_EXP mapped");

  // One round with X ancilla 1 and Z ancilla 2 set, basis X in reset mode:
  // X-check outcomes are sent as read, Z-check against round 0
  b.write(REG_ROUND_TIMEOUT, 40);
  std::array<int, 8> role{}, index{};
  for (int s = 0; s < 4; ++s) {
    role[s] = ROLE_X;
    index[s] = s;
    role[4 + s] = ROLE_Z;
    index[4 + s] = s;
  }
  b.model.write_map(1, MapEntry::from_slots(role, index));
  b.load({insn_start(0, false, true), insn_retime(20), insn_meas(0, 7, 1, 2, false), insn_wait(100),
          insn_meas(0, 7, 1, 2, false), insn_wait(100), insn_meas(0, 8, 1, 2, true), insn(OP_END), insn(OP_HALT)});
  b.start_run();
  for (int k = 0; k < 400; ++k) {
    Inputs in;
    if (!b.commands.empty() && b.now == b.commands.back().cycle + 10 && Command::decode(b.commands.back().word).kind == 1) {
      in.meas_tvalid = true;
      in.meas_tdata = 0x22u | 0xffu << 8 | 1u << 16 | static_cast<uint32_t>(Command::decode(b.commands.back().word).tag) << 24;
    }
    b.beats.clear();
    b.cycle(in);
  }
  CHECK(b.syn[1].size() == 3 && b.syn[0].size() == 3, "three rounds of each type, got %zu %zu", b.syn[1].size(),
        b.syn[0].size());
  if (b.syn[1].size() == 3 && b.syn[0].size() == 3) {
    CHECK(b.syn[1][0].word == std::vector<uint8_t>({0, 1, 0, 0}), "X word of round 0");
    CHECK(b.syn[0][0].word == std::vector<uint8_t>({0, 0, 0, 0}) && b.syn[0][1].word == b.syn[0][0].word,
          "Z words against round 0");
    CHECK(b.syn[1][2].user && b.syn[1][2].last && b.syn[0][2].word == b.syn[0][1].word, "closing round");
  }
  CHECK(b.model.counters().incomplete == 1 && b.model.counters().unexpected == 0, "final filled, counts %u %u",
        b.model.counters().incomplete, b.model.counters().unexpected);
}

// ----------------------------------------------------------------------------
// Time wrap
// ----------------------------------------------------------------------------
// Time starts 200 cycles before 2^48, so cycle 200 after reset is time 0.
// RETIME at a + 3 = 4 puts PT at time 2^48 - 176, and plays at offsets 150,
// 175, 176 and 177 go out at cycles 174, 199, 200 and 201, a second play at
// 177 one cycle late.
void test_time_wrap() {
  Params params;
  params.time_reset = (1ull << 48) - 200;
  Bench b(params);
  uint32_t low = b.read(REG_TIME_LO);
  CHECK(low == static_cast<uint32_t>(params.time_reset + 1) && b.read(REG_TIME_HI) == 0xffff, "time before the wrap");
  b.model.reset();
  b.now = 0;
  b.load({insn_retime(20), insn_play(150, 1, 0, 0), insn_play(175, 2, 0, 0), insn_play(176, 3, 0, 0),
          insn_play(177, 4, 0, 0), insn_play(177, 5, 0, 0), insn(OP_HALT)});
  int64_t a = b.start_run();
  CHECK(a == 1, "run at %lld", (long long)a);
  b.run(260);
  const int64_t want[] = {174, 199, 200, 201, 202};
  CHECK(b.commands.size() == 5, "five plays, got %zu", b.commands.size());
  for (size_t k = 0; k < b.commands.size() && k < 5; ++k) {
    uint64_t time = (params.time_reset + static_cast<uint64_t>(want[k] - (k == 4))) & ((1ull << 48) - 1);
    CHECK(b.commands[k].cycle == want[k] && b.commands[k].first_valid == want[k] &&
              Command::decode(b.commands[k].word).stamp == (time & 0xfffffff),
          "play %zu at %lld stamp %x", k, (long long)b.commands[k].cycle, Command::decode(b.commands[k].word).stamp);
  }
  CHECK(b.model.counters().late == 1, "late %u", b.model.counters().late);
  CHECK(b.read(REG_TIME_LO) < 100 && b.read(REG_TIME_HI) == 0, "time after the wrap");

  // START after a RETIME: now + lead is past the wrap, so it is the later time
  Bench s(params);
  s.load({insn_retime(0), insn_start(300, false, false), insn_play(0, 9, 0, 0), insn_meas(0, 8, 1, 2, true),
          insn(OP_END), insn(OP_HALT)});
  int64_t run = s.start_run();
  s.run(400);
  CHECK(!s.commands.empty() && s.commands[0].cycle == run + 4 + 300 && Command::decode(s.commands[0].word).target == 9,
        "play after START at %lld, want %lld", s.commands.empty() ? -1LL : (long long)s.commands[0].cycle,
        (long long)(run + 304));
}

}  // namespace

int main() {
  struct Case {
    const char* name;
    void (*run)();
  };
  const Case cases[] = {
      {"registers", test_registers},       {"play_timing", test_play_timing},
      {"loop", test_loop},                 {"experiment", test_experiment},
      {"fill", test_fill},                 {"cplay", test_cplay},
      {"branch_bit", test_branch_bit},     {"branch_logical", test_branch_logical},
      {"program_errors", test_program_errors}, {"abort", test_abort},
      {"refused", test_refused},           {"frames", test_frames},
      {"unexpected", test_unexpected},     {"slip", test_slip},
      {"fifo_credit", test_fifo_credit},   {"in_flight", test_in_flight},
      {"frame_ready", test_frame_ready},   {"overrun", test_overrun},
      {"duplicate", test_duplicate},
      {"reset", test_reset},               {"abort_final", test_abort_final},
      {"abort_presented", test_abort_presented}, {"windows", test_windows},
      {"small", test_small},               {"time_wrap", test_time_wrap},
  };
  int passed = 0, failed = 0;
  for (const Case& c : cases) {
    int before = failures;
    c.run();
    bool ok = failures == before;
    std::printf("%-16s %s\n", c.name, ok ? "pass" : "FAIL");
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

// ============================================================================
// cq_seq_model.cpp : cycle-level reference model of the sequencer
// ============================================================================
#include "cq_seq_model.h"

#include <algorithm>
#include <climits>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>

#include "cq_model.h"

namespace cqseq {

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr uint64_t TIME_MASK     = (1ull << 48) - 1;
constexpr int64_t  NEVER         = INT64_MIN / 4;
constexpr int      QUEUE_DEPTH   = 64;
constexpr int      FIFO_DEPTH    = 64;
constexpr int      ROUND_SLOTS   = 4;
constexpr int      RESERVE_LIMIT = 62;
constexpr int      START_LIMIT   = 63;  // room for the new experiment's closing beat
constexpr int      RESULT_DEPTH  = 4;
constexpr int      SUMMARY_DEPTH = 4;
constexpr int      IN_FLIGHT     = 4;
constexpr int      LOOP_LEVELS   = 2;
constexpr int      PROG_WORDS    = 1024;
constexpr int      MAP_WORDS     = 3;
constexpr int      PREFIX_SEGS   = 64;
constexpr uint32_t SNAP_WORDS    = 10;
constexpr uint32_t ID_VALUE      = 0x43530100;
constexpr uint32_t TIMEOUT_RESET = 1000;

constexpr int TYPE_Z = 0;  // Z-check decoder, Geometry check type 0
constexpr int TYPE_X = 1;

enum CounterId {
  C_COMMANDS, C_LATE, C_FEEDBACK, C_COND_FALSE, C_SLIP, C_UNEXPECTED,
  C_DUPLICATE, C_INCOMPLETE, C_ROUNDS, C_RESULTS, C_ORDER, C_INVALID, C_OVERRUN, C_NONE,
};

uint32_t Counters::*const COUNTER_FIELDS[] = {
    &Counters::commands,   &Counters::late,       &Counters::feedback, &Counters::cond_false,
    &Counters::slip,       &Counters::unexpected, &Counters::duplicate, &Counters::incomplete,
    &Counters::rounds,     &Counters::results,    &Counters::order,    &Counters::invalid,
    &Counters::overrun,
};

enum Cause { PERR_ILLEGAL = 1, PERR_LOOP = 2, PERR_NO_FINAL = 3 };

uint64_t field(uint64_t word, int lsb, int width) { return (word >> lsb) & ((1ull << width) - 1); }

uint64_t put(uint64_t value, int lsb, int width) { return (value & ((1ull << width) - 1)) << lsb; }

// Time a is before time b when (a - b) mod 2^48 has its top bit set
bool before(uint64_t a, uint64_t b) { return ((a - b) >> 47) & 1; }

// Signed distance from b to a on the 48-bit time circle
int64_t distance(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & TIME_MASK;
  return d >> 47 ? static_cast<int64_t>(d) - static_cast<int64_t>(1ull << 48) : static_cast<int64_t>(d);
}

int bits_for(int count) {
  int bits = 0;
  while ((1 << bits) < count) ++bits;
  return bits;
}

}  // namespace

// ----------------------------------------------------------------------------
// Word helpers
// ----------------------------------------------------------------------------
MapEntry MapEntry::from_slots(const std::array<int, 8>& role, const std::array<int, 8>& index) {
  MapEntry entry;
  for (int slot = 0; slot < 8; ++slot) {
    uint32_t value = (static_cast<uint32_t>(role[slot] & 3) << 9) | (index[slot] & 0x1ff);
    for (int b = 0; b < 11; ++b)
      if ((value >> b) & 1) {
        int bit = 11 * slot + b;
        entry.words[bit / 32] |= 1u << (bit % 32);
      }
  }
  return entry;
}

static uint32_t map_slot(const MapEntry& entry, int slot) {
  uint32_t value = 0;
  for (int b = 0; b < 11; ++b) {
    int bit = 11 * slot + b;
    value |= ((entry.words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

int MapEntry::role(int slot) const { return static_cast<int>(map_slot(*this, slot) >> 9); }
int MapEntry::index(int slot) const { return static_cast<int>(map_slot(*this, slot) & 0x1ff); }

uint64_t insn(int opcode) { return put(opcode, 60, 4); }

uint64_t insn_start(int lead, bool no_reset, bool basis_x) {
  return insn(OP_START) | put(lead, 44, 16) | put(no_reset, 1, 1) | put(basis_x, 0, 1);
}

static uint64_t insn_pulse(int opcode, int offset, int target, int wave, int param) {
  return insn(opcode) | put(offset, 44, 16) | put(target, 34, 10) | put(wave, 26, 8) | put(param, 18, 8);
}

uint64_t insn_play(int offset, int target, int wave, int param) {
  return insn_pulse(OP_PLAY, offset, target, wave, param);
}

uint64_t insn_cplay(int offset, int target, int wave, int param, int qid, int backref, bool polarity) {
  return insn_pulse(OP_CPLAY, offset, target, wave, param) | put(qid, 8, 10) | put(backref, 4, 4) |
         put(polarity, 3, 1);
}

uint64_t insn_meas(int offset, int target, int wave, int param, bool final) {
  return insn_pulse(OP_MEAS, offset, target, wave, param) | put(final, 0, 1);
}

uint64_t insn_wait(uint32_t cycles) { return insn(OP_WAIT) | cycles; }
uint64_t insn_retime(int offset) { return insn(OP_RETIME) | put(offset, 44, 16); }
uint64_t insn_loop(uint32_t count) { return insn(OP_LOOP) | put(count, 0, 20); }
uint64_t insn_branch(int address) { return insn(OP_BRANCH) | put(address, 34, 10); }

uint64_t insn_branch_bit(int address, int qid, int backref, bool polarity) {
  return insn_branch(address) | put(1, 58, 2) | put(qid, 8, 10) | put(backref, 4, 4) | put(polarity, 3, 1);
}

uint64_t insn_branch_logical(int address, bool x_check, int segments, bool polarity) {
  return insn_branch(address) | put(2, 58, 2) | put(x_check, 57, 1) | put(segments, 18, 6) |
         put(polarity, 3, 1);
}

Command Command::decode(uint64_t word) {
  Command c;
  c.kind = static_cast<int>(field(word, 62, 2));
  c.target = static_cast<int>(field(word, 52, 10));
  c.wave = static_cast<int>(field(word, 44, 8));
  c.param = static_cast<int>(field(word, 36, 8));
  c.tag = static_cast<int>(field(word, 28, 8));
  c.stamp = static_cast<uint32_t>(field(word, 0, 28));
  return c;
}

Result Result::decode(uint64_t word) {
  Result r;
  r.experiment = static_cast<int>(field(word, 0, 16));
  r.corrected = field(word, 16, 1);
  r.raw = field(word, 17, 1);
  r.valid = field(word, 18, 1);
  r.aborted = field(word, 19, 1);
  r.basis_x = field(word, 20, 1);
  r.timing = field(word, 21, 1);
  r.readout = field(word, 22, 1);
  r.order_z = field(word, 23, 1);
  r.order_x = field(word, 24, 1);
  r.invalid_z = field(word, 25, 1);
  r.invalid_x = field(word, 26, 1);
  r.flip_z = field(word, 27, 1);
  r.flip_x = field(word, 28, 1);
  r.rounds = static_cast<int>(field(word, 32, 16));
  return r;
}

uint64_t Result::encode() const {
  return put(experiment, 0, 16) | put(corrected, 16, 1) | put(raw, 17, 1) | put(valid, 18, 1) |
         put(aborted, 19, 1) | put(basis_x, 20, 1) | put(timing, 21, 1) | put(readout, 22, 1) |
         put(order_z, 23, 1) | put(order_x, 24, 1) | put(invalid_z, 25, 1) | put(invalid_x, 26, 1) |
         put(flip_z, 27, 1) | put(flip_x, 28, 1) | put(rounds, 32, 16);
}

// ----------------------------------------------------------------------------
// Model state
// ----------------------------------------------------------------------------
namespace {

// Versioned storage for state that is read a few cycles late. A version
// stamped s is the state at the end of cycle s.
template <typename T>
struct History {
  std::array<int64_t, 4> stamp;
  std::array<T, 4> value;
  int top = 0;

  void init(const T& v) {
    stamp.fill(NEVER);
    value.fill(v);
    top = 0;
  }
  const T& current() const { return value[top]; }
  void push(int64_t s, const T& v) {
    if (stamp[top] == s) {
      value[top] = v;
      return;
    }
    top = (top + 1) % 4;
    stamp[top] = s;
    value[top] = v;
  }
  const T& at_end_of(int64_t s) const {
    for (int k = 0; k < 4; ++k) {
      int idx = (top - k + 4) % 4;
      if (stamp[idx] <= s) return value[idx];
    }
    std::fprintf(stderr, "cq_seq_model: history too short\n");
    std::abort();
  }
};

struct Latest {
  bool valid = false, value = false;
  uint8_t residue = 0;
};

struct Logical {
  uint16_t finished = 0;
  int count = 0;
  uint64_t prefix = 0;
  bool flip = false;
  int count_last = 0;
  uint64_t prefix_last = 0;
  bool flip_last = false;
};

struct QueueEntry {
  int64_t stamp = 0;  // scheduled cycle, counted like now
  uint64_t time = 0;  // scheduled time, 48 bits
  int64_t exec = 0;
  uint64_t body = 0;  // bits 63:28 in place
  bool trigger = false;
  int tag = 0;
  bool conditional = false;
  int qid = 0, residue = 0;
  bool polarity = false;
  bool decided = false, drop = false, unknown = false;
  bool discarded = false;
};

struct Slot {
  bool busy = false;
  int tag = 0;
  bool final = false, first = false, slip = false, late = false;
  int experiment = 0;
  bool basis_x = false, no_reset = false;
  int64_t exec = 0;
  bool trigger_accepted = false;
  int64_t deadline = NEVER, complete = NEVER, discard = NEVER;
  bool discarded = false;
  std::vector<uint8_t> value, arrival;
  int count = 0;

  int64_t close() const {
    int64_t x = NEVER;
    for (int64_t c : {deadline, complete, discard})
      if (c != NEVER && (x == NEVER || c < x)) x = c;
    return x;
  }
};

struct FormItem {
  bool closing = false;  // closing entry of an aborted experiment without final MEAS
  int slot = 0;
  int experiment = 0;
  bool basis_x = false, no_reset = false, first = false;
  int64_t close = NEVER;
};

struct FifoBeat {
  std::vector<uint8_t> word;
  bool user = false, last = false;
  int64_t written = 0;  // end of this cycle
};

struct RawEntry {
  int experiment = 0, rounds = 0;
  bool raw = false, aborted = false, basis_x = false, timing = false, readout = false;
  int64_t pushed = 0;
};

struct Summary {
  bool flip = false, order = false, invalid = false;
  int64_t pushed = 0;
};

struct ResultBeat {
  uint64_t word = 0;
  int64_t avail = 0;
};

struct Snapshot {
  std::vector<uint32_t> words;
  uint16_t experiment = 0;
  bool taken = false;
};

struct Tracker {
  std::vector<uint32_t> frame;
  int words = 0;
  bool extra = false;
  uint16_t expected = 0;
  bool flip = false, order = false, invalid = false;
  Logical logical;
  History<Logical> versions;
  Snapshot snapshot;
  std::deque<Summary> summaries;
};

struct Loop {
  int address = 0;
  uint32_t count = 0;
};

}  // namespace

struct Model::State {
  Params params;
  int stabs = 0, data = 0, qubits = 0, frame_words = 0;
  uint32_t index_mask = 0x1ff;
  int qid_mask = 0x3ff;  // the core reads only the QID bits that the patch needs
  std::vector<std::vector<int>> support[2];
  std::vector<uint8_t> observable[2];
  bool trace = false;

  // RAMs
  std::vector<uint64_t> program;
  std::vector<MapEntry> map;

  int64_t now = 0;
  uint64_t time(int64_t c) const { return (params.time_reset + static_cast<uint64_t>(c)) & TIME_MASK; }
  MapEntry stored(const MapEntry& entry) const;
  std::multimap<int64_t, std::function<void(State&)>> deferred;

  // Registers
  uint32_t errors = 0, irq_enable = 0, start_pc = 0, timeout = TIMEOUT_RESET;
  uint32_t pc_reg = 0, prog_error = 0, time_hi = 0;
  uint32_t prog_addr = 0, prog_lo = 0, prog_hi = 0;
  uint64_t prog_rdata = 0;
  uint32_t map_addr = 0;
  std::array<uint32_t, MAP_WORDS> map_rdata{};
  bool core_idle_at_access = false, closed_at_access = false;
  std::array<uint32_t, MAP_WORDS> map_wdata{};
  Counters counters;
  uint32_t peak[2] = {0, 0};
  bool clear_now = false;
  uint32_t errors_clear_now = 0;
  std::vector<std::pair<int, uint32_t>> events_now;

  // Core
  bool running = false, error_halt = false;
  int pc = 0;
  int64_t earliest = 0;
  uint64_t pt = 0;
  bool pt_behind = false;  // PT was before now since it was last loaded
  std::array<Loop, LOOP_LEVELS> loops{};
  int depth = 0;
  uint8_t tag_counter = 0;
  uint16_t exp_counter = 0;
  bool any_started = false;
  bool in_exp = false, final_done = false, any_meas = false;
  int experiment = 0;
  bool basis_x = false, no_reset = false;
  int64_t last_meas = NEVER;
  bool stall_slip = false;
  uint32_t started = 0, joined = 0;
  int reserved[2] = {0, 0};
  int64_t abort_at = NEVER;
  bool abort_error = false;

  // Timed queue
  std::deque<QueueEntry> queue;
  int64_t last_done = NEVER;
  int64_t flush_remove = NEVER;

  // Collector
  std::array<Slot, ROUND_SLOTS> slots;
  std::vector<History<Latest>> table;

  // Former
  std::deque<FormItem> form;
  int64_t last_form = NEVER;
  int unclosed = 0;
  bool busy = false;
  std::vector<uint8_t> prev_result[2], prev_outcome[2], last_word[2], reference;
  bool has_reference = false;
  int exp_rounds = 0;
  bool exp_timing = false, exp_readout = false;

  // FIFOs, tracker, join
  std::deque<FifoBeat> fifo[2];
  std::deque<RawEntry> raw;
  Tracker tracker[2];
  std::deque<ResultBeat> results;

  explicit State(const Params& p);
  void reset();

  // Helpers
  void event(int64_t cycle, int counter, uint32_t error_bits);
  void defer(int64_t cycle, std::function<void(State&)> action) { deferred.emplace(cycle, std::move(action)); }
  int64_t release_cycle(const QueueEntry& head) const;
  void decide(const QueueEntry& head, int64_t release, bool& drop, bool& unknown) const;
  bool head_presented(int64_t c, uint64_t* word) const;
  int fifo_count(int type, int64_t c) const;
  int summary_count(int type, int64_t c) const;
  uint32_t status(int64_t c) const;
  bool start_executes(int64_t c) const;
  bool open_in(int64_t c) const { return unclosed > 0 || start_executes(c); }
  bool refused(bool write, uint32_t address, int64_t c) const;
  bool read(uint32_t address, int64_t c, uint32_t& value) const;
  bool logical_known(int type, int segments, int64_t at, bool& value) const;

  // Cycle
  bool apb_accepts(const Inputs& in, int64_t c, bool& run_allowed) const;
  void apb(const Inputs& in, int64_t c, bool run_allowed);
  void core(int64_t c);
  void execute_queue(const Inputs& in, int64_t c);
  void collect(const Inputs& in, int64_t c);
  void former(int64_t c);
  void take(const FormItem& item, int64_t c);
  void frames(int type, bool valid, uint32_t data, bool last, int64_t c);
  void join(int64_t c);
  void overrun(int type, int64_t c);
  void abort(int64_t b, bool error);
  void end_of_cycle(int64_t c);
  void program_error(int64_t c, int cause);
  void push_command(int64_t c, uint64_t body, bool trigger, int tag, uint64_t stamp);
};

Model::State::State(const Params& p) : params(p) {
  stabs = (p.d * p.d - 1) / 2;
  data = p.d * p.d;
  qubits = data + 2 * stabs;
  frame_words = (data + 31) / 32;
  index_mask = (1u << bits_for(data)) - 1;
  qid_mask = (1 << bits_for(qubits)) - 1;
  for (int type : {TYPE_Z, TYPE_X}) {
    cq::Geometry geo(p.d, type);
    support[type].resize(stabs);
    for (int s = 0; s < stabs; ++s) support[type][s] = geo.stab_qubits(s);
    observable[type].assign(data, 0);
    for (int q = 0; q < data; ++q) observable[type][q] = geo.observable(q);
  }
  program.assign(PROG_WORDS, 0);
  map.assign(p.feedlines, MapEntry{});
  reset();
}

// Index bits above those a data qubit needs are not stored and read as zero
MapEntry Model::State::stored(const MapEntry& entry) const {
  std::array<int, 8> role{}, index{};
  for (int slot = 0; slot < 8; ++slot) {
    role[slot] = entry.role(slot);
    index[slot] = entry.index(slot) & static_cast<int>(index_mask);
  }
  return MapEntry::from_slots(role, index);
}

void Model::State::reset() {
  now = 0;
  deferred.clear();
  errors = irq_enable = start_pc = pc_reg = prog_error = time_hi = 0;
  timeout = TIMEOUT_RESET;
  prog_addr = prog_lo = prog_hi = map_addr = 0;
  prog_rdata = 0;
  map_wdata.fill(0);
  map_rdata.fill(0);
  counters = Counters{};
  peak[0] = peak[1] = 0;
  clear_now = false;
  errors_clear_now = 0;
  events_now.clear();

  running = error_halt = false;
  pc = 0;
  earliest = 0;
  pt = params.time_reset & TIME_MASK;
  pt_behind = false;
  loops = {};
  depth = 0;
  tag_counter = 0;
  exp_counter = 0;
  any_started = false;
  in_exp = final_done = any_meas = false;
  experiment = 0;
  basis_x = no_reset = false;
  last_meas = NEVER;
  stall_slip = false;
  started = joined = 0;
  reserved[0] = reserved[1] = 0;
  abort_at = NEVER;
  abort_error = false;

  queue.clear();
  last_done = NEVER;
  flush_remove = NEVER;

  for (Slot& slot : slots) {
    slot = Slot{};
    slot.value.assign(data, 0);
    slot.arrival.assign(data, 0);
  }
  table.assign(qubits, History<Latest>{});
  for (auto& entry : table) entry.init(Latest{});

  form.clear();
  last_form = NEVER;
  unclosed = 0;
  busy = false;
  for (int type : {TYPE_Z, TYPE_X}) {
    prev_result[type].assign(stabs, 0);
    prev_outcome[type].assign(stabs, 0);
    last_word[type].assign(stabs, 0);
  }
  reference.assign(stabs, 0);
  has_reference = false;
  exp_rounds = 0;
  exp_timing = exp_readout = false;

  for (int type : {TYPE_Z, TYPE_X}) {
    fifo[type].clear();
    Tracker& t = tracker[type];
    t = Tracker{};
    t.frame.assign(frame_words, 0);
    t.versions.init(Logical{});
    t.snapshot.words.assign(frame_words, 0);
  }
  raw.clear();
  results.clear();
}

// ----------------------------------------------------------------------------
// Counted events
// ----------------------------------------------------------------------------
// Events are applied at the end of their cycle, after a CNT_CLEAR or ERRORS
// write of the same cycle, so such an event is lost by the counter and kept
// by the sticky bit.
void Model::State::event(int64_t cycle, int counter, uint32_t error_bits) {
  if (cycle == now) {
    events_now.emplace_back(counter, error_bits);
    return;
  }
  defer(cycle, [counter, error_bits](State& s) { s.events_now.emplace_back(counter, error_bits); });
}

// ----------------------------------------------------------------------------
// Timed queue
// ----------------------------------------------------------------------------
int64_t Model::State::release_cycle(const QueueEntry& head) const {
  return std::max({head.stamp, head.exec + 3, last_done + 1});
}

void Model::State::decide(const QueueEntry& head, int64_t release, bool& drop, bool& unknown) const {
  drop = unknown = false;
  if (!head.conditional) return;
  if (head.decided) {
    drop = head.drop;
    unknown = head.unknown;
    return;
  }
  // A QID past the table never has a valid entry, so its condition stays unknown.
  Latest entry;
  if (head.qid < qubits) entry = table[head.qid].at_end_of(release - 3);
  unknown = !entry.valid || entry.residue != head.residue;
  drop = unknown || entry.value != head.polarity;
}

bool Model::State::head_presented(int64_t c, uint64_t* word) const {
  if (queue.empty()) return false;
  const QueueEntry& head = queue.front();
  if (head.discarded) return false;
  int64_t release = release_cycle(head);
  if (c < release) return false;
  bool drop, unknown;
  decide(head, release, drop, unknown);
  if (drop) return false;
  if (word) *word = head.body | (head.time & 0xfffffff);
  return true;
}

void Model::State::push_command(int64_t c, uint64_t body, bool trigger, int tag, uint64_t stamp) {
  QueueEntry entry;
  entry.time = stamp & TIME_MASK;
  entry.stamp = c + distance(entry.time, time(c));
  entry.exec = c;
  entry.body = body;
  entry.trigger = trigger;
  entry.tag = tag;
  queue.push_back(entry);
}

void Model::State::execute_queue(const Inputs& in, int64_t c) {
  if (queue.empty()) return;
  QueueEntry& head = queue.front();
  if (head.discarded) return;
  int64_t release = release_cycle(head);
  if (c < release) return;
  if (head.conditional && !head.decided) {
    decide(head, release, head.drop, head.unknown);
    head.decided = true;
  }

  // Conditional drop
  if (head.drop) {
    event(c, head.unknown ? C_FEEDBACK : C_COND_FALSE, head.unknown ? static_cast<uint32_t>(ERR_FEEDBACK) : 0u);
    if (trace) std::fprintf(stderr, "%lld cmd drop %s\n", (long long)c, head.unknown ? "unknown" : "false");
    last_done = c;
    queue.pop_front();
    return;
  }

  if (!in.cmd_tready) return;

  // Accepted
  bool late = c != head.stamp;
  event(c, C_COMMANDS, 0);
  if (late) event(c, C_LATE, ERR_LATE);
  if (trace)
    std::fprintf(stderr, "%lld cmd accept kind %d tag %d stamp %lld%s\n", (long long)c,
                 (int)field(head.body, 62, 2), head.tag, (long long)head.stamp, late ? " late" : "");
  if (head.trigger) {
    // Trigger report. The trigger of a discarded slot still goes out after
    // the abort and counts late, but it marks no experiment and arms no
    // deadline.
    Slot& slot = slots[head.tag % ROUND_SLOTS];
    if (slot.busy && slot.tag == head.tag && !slot.discarded) {
      if (late) slot.late = true;
      slot.trigger_accepted = true;
      slot.deadline = c + static_cast<int64_t>(std::max<uint32_t>(timeout, 2));
    }
  }
  last_done = c;
  queue.pop_front();
}

// ----------------------------------------------------------------------------
// Program core
// ----------------------------------------------------------------------------
bool Model::State::logical_known(int type, int segments, int64_t at, bool& value) const {
  if (!any_started) return false;
  const Logical& l = tracker[type].versions.at_end_of(at);
  uint16_t e = static_cast<uint16_t>(experiment);
  if (segments > 0 && l.finished == e && l.count >= segments) {
    value = (l.prefix >> (segments - 1)) & 1;
    return true;
  }
  if (l.finished == static_cast<uint16_t>(e + 1)) {
    if (segments == 0 || segments > l.count_last)
      value = l.flip_last;
    else
      value = (l.prefix_last >> (segments - 1)) & 1;
    return true;
  }
  return false;
}

// The faulting instruction takes no effect, so PC keeps the last instruction
// that did. PROG_ERROR keeps its value until the next error.
void Model::State::program_error(int64_t c, int cause) {
  prog_error = static_cast<uint32_t>(pc) | (static_cast<uint32_t>(cause) << 12);
  error_halt = true;
  event(c, C_NONE, ERR_PROGRAM);
  if (trace) std::fprintf(stderr, "%lld program error %d at %d\n", (long long)c, cause, pc);
  abort_at = c;
  abort_error = true;
}

void Model::State::core(int64_t c) {
  if (!running || c < earliest) return;
  if (abort_at != NEVER && c >= abort_at) return;

  uint64_t w = program[pc];
  int op = static_cast<int>(field(w, 60, 4));
  int offset = static_cast<int>(field(w, 44, 16));
  // A program that runs past the last word goes on at address 0.
  int next = (pc + 1) % PROG_WORDS;
  int64_t next_cycle = c + 1;
  uint64_t body = put(field(w, 34, 10), 52, 10) | put(field(w, 26, 8), 44, 8) | put(field(w, 18, 8), 36, 8);

  switch (op) {
    case OP_NOP:
      break;

    case OP_START: {
      if (in_exp) return program_error(c, PERR_ILLEGAL);
      if (started - joined >= IN_FLIGHT) return;
      if (reserved[TYPE_X] > START_LIMIT || reserved[TYPE_Z] > START_LIMIT) return;
      experiment = exp_counter;
      exp_counter = static_cast<uint16_t>(exp_counter + 1);
      any_started = true;
      in_exp = true;
      final_done = any_meas = false;
      basis_x = field(w, 0, 1);
      no_reset = field(w, 1, 1);
      uint64_t lead = (time(c) + offset) & TIME_MASK;
      if (pt_behind || before(pt, lead)) pt = lead;
      pt_behind = false;
      ++unclosed;
      ++started;
      break;
    }

    case OP_PLAY:
    case OP_CPLAY: {
      if (static_cast<int>(queue.size()) >= QUEUE_DEPTH) return;
      push_command(c, body, false, 0, pt + offset);
      if (op == OP_CPLAY) {
        QueueEntry& entry = queue.back();
        entry.conditional = true;
        entry.qid = static_cast<int>(field(w, 8, 10)) & qid_mask;
        int backref = static_cast<int>(field(w, 4, 4));
        entry.residue = ((tag_counter - 1 - backref) & 0xff) % 16;
        entry.polarity = field(w, 3, 1);
      }
      break;
    }

    case OP_MEAS: {
      if (!in_exp || final_done) return program_error(c, PERR_ILLEGAL);
      uint64_t stamp = (pt + offset) & TIME_MASK;
      int tag = tag_counter;
      const Slot& slot = slots[tag % ROUND_SLOTS];
      bool credit = !slot.busy && reserved[TYPE_X] <= RESERVE_LIMIT && reserved[TYPE_Z] <= RESERVE_LIMIT;
      // A cycle short of credit counts as a slip also when the queue is full.
      if (!credit && !before(time(c), stamp)) {
        event(c, C_SLIP, ERR_SLIP);
        stall_slip = true;
      }
      if (!credit || static_cast<int>(queue.size()) >= QUEUE_DEPTH) return;
      bool final = field(w, 0, 1);
      push_command(c, body | put(final ? 2 : 1, 62, 2) | put(tag, 28, 8), true, tag, stamp);
      Slot& s = slots[tag % ROUND_SLOTS];
      s.busy = true;
      s.tag = tag;
      s.final = final;
      s.first = !any_meas;
      s.slip = stall_slip;
      s.late = false;
      s.experiment = experiment;
      s.basis_x = basis_x;
      s.no_reset = no_reset;
      s.exec = c;
      s.trigger_accepted = false;
      s.deadline = s.complete = s.discard = NEVER;
      s.discarded = false;
      std::fill(s.value.begin(), s.value.end(), 0);
      std::fill(s.arrival.begin(), s.arrival.end(), 0);
      s.count = 0;
      FormItem item;
      item.slot = tag % ROUND_SLOTS;
      form.push_back(item);
      stall_slip = false;
      any_meas = true;
      if (final) final_done = true;
      tag_counter = static_cast<uint8_t>(tag_counter + 1);
      ++reserved[TYPE_X];
      ++reserved[TYPE_Z];
      last_meas = c;
      int residue = tag % 16;
      defer(c + 1, [residue](State& st) {
        for (auto& entry : st.table) {
          Latest l = entry.current();
          if (l.valid && l.residue == residue) {
            l.valid = false;
            entry.push(st.now, l);
          }
        }
      });
      if (trace) std::fprintf(stderr, "%lld meas tag %d%s stamp %llu\n", (long long)c, tag, final ? " final" : "",
                              (unsigned long long)stamp);
      break;
    }

    case OP_WAIT:
      pt = (pt + field(w, 0, 32)) & TIME_MASK;
      pt_behind = false;
      break;

    case OP_RETIME:
      pt = (time(c) + offset) & TIME_MASK;
      pt_behind = false;
      break;

    case OP_LOOP:
      if (depth >= LOOP_LEVELS) return program_error(c, PERR_LOOP);
      loops[depth].address = next;
      loops[depth].count = static_cast<uint32_t>(field(w, 0, 20));
      ++depth;
      break;

    case OP_ENDLOOP:
      if (depth == 0) return program_error(c, PERR_LOOP);
      if (loops[depth - 1].count > 0) {
        --loops[depth - 1].count;
        next = loops[depth - 1].address;
        next_cycle = c + 3;
      } else {
        --depth;
      }
      break;

    case OP_BRANCH: {
      int condition = static_cast<int>(field(w, 58, 2));
      if (condition == 3) return program_error(c, PERR_ILLEGAL);
      bool polarity = field(w, 3, 1);
      bool taken = true;
      if (condition == 1) {
        if (c < last_meas + 3) return;
        int qid = static_cast<int>(field(w, 8, 10)) & qid_mask;
        int backref = static_cast<int>(field(w, 4, 4));
        int residue = ((tag_counter - 1 - backref) & 0xff) % 16;
        // A QID past the table is never known, so the branch waits like one
        // whose result never arrives.
        if (qid >= qubits) return;
        Latest entry = table[qid].at_end_of(c - 2);
        if (!entry.valid || entry.residue != residue) return;
        taken = entry.value == polarity;
      } else if (condition == 2) {
        bool value = false;
        int type = field(w, 57, 1) ? TYPE_X : TYPE_Z;
        if (!logical_known(type, static_cast<int>(field(w, 18, 6)), c - 2, value)) return;
        taken = value == polarity;
      }
      if (taken) {
        next = static_cast<int>(field(w, 34, 10));
        next_cycle = c + 3;
      }
      break;
    }

    case OP_END:
      if (!in_exp) return program_error(c, PERR_ILLEGAL);
      if (!final_done) return program_error(c, PERR_NO_FINAL);
      in_exp = false;
      break;

    case OP_IRQ:
      event(c, C_NONE, ERR_PROGRAM_IRQ);
      break;

    case OP_HALT:
      if (in_exp) return program_error(c, PERR_ILLEGAL);
      running = false;
      break;

    default:
      return program_error(c, PERR_ILLEGAL);
  }

  if (trace) std::fprintf(stderr, "%lld exec %d op %d\n", (long long)c, pc, op);
  pc_reg = static_cast<uint32_t>(pc);
  pc = next;
  earliest = next_cycle;
}

// ----------------------------------------------------------------------------
// Abort and program error
// ----------------------------------------------------------------------------
// Applied at the end of cycle b.
void Model::State::abort(int64_t b, bool error) {
  running = false;
  abort_at = NEVER;
  stall_slip = false;

  // Queue flush, taking effect from b + 1
  bool keep = head_presented(b, nullptr);
  for (size_t k = 0; k < queue.size(); ++k)
    if (k > 0 || !keep) queue[k].discarded = true;
  flush_remove = b + 1;

  // Slots without an accepted trigger. A slot completed by a beat in b itself
  // is still open in b and is discarded.
  for (Slot& slot : slots) {
    if (!slot.busy || slot.trigger_accepted || slot.discarded) continue;
    int64_t x = slot.close();
    if (x != NEVER && x <= b) continue;
    slot.discarded = true;
    slot.discard = b + 1;
  }

  // Closing entry for an experiment without final MEAS
  if (in_exp && !final_done) {
    FormItem item;
    item.closing = true;
    item.experiment = experiment;
    item.basis_x = basis_x;
    item.no_reset = no_reset;
    item.first = !any_meas;
    item.close = b + 1;
    form.push_back(item);
    ++reserved[TYPE_X];
    ++reserved[TYPE_Z];
  }
  in_exp = false;

  // An abort with no experiment open leaves busy clear.
  if (unclosed > 0) busy = true;
  if (trace) std::fprintf(stderr, "%lld abort%s\n", (long long)b, error ? " by program error" : "");
}

// ----------------------------------------------------------------------------
// Collector
// ----------------------------------------------------------------------------
void Model::State::collect(const Inputs& in, int64_t c) {
  if (!in.meas_tvalid) return;
  uint32_t beat = in.meas_tdata;
  int bits = beat & 0xff, mask = (beat >> 8) & 0xff, feed = (beat >> 16) & 0x7f, tag = (beat >> 24) & 0xff;

  if (feed >= params.feedlines) {
    for (int i = 0; i < 8; ++i)
      if ((mask >> i) & 1) event(c, C_UNEXPECTED, ERR_UNEXPECTED);
    return;
  }

  const MapEntry& entry = map[feed];
  Slot& slot = slots[tag % ROUND_SLOTS];
  int64_t x = slot.close();
  bool holds = slot.busy && slot.tag == tag && c >= slot.exec + 2 && !(x != NEVER && c >= x);
  int expected = slot.final ? data : 2 * stabs;

  for (int i = 0; i < 8; ++i) {
    if (!((mask >> i) & 1)) continue;
    int role = entry.role(i), index = entry.index(i);
    bool match = holds && ((slot.final && role == ROLE_DATA) || (!slot.final && (role == ROLE_X || role == ROLE_Z)));
    // An index past its role's range cannot be placed and is unexpected.
    int limit = role == ROLE_DATA ? data : stabs;
    if (!match || index >= limit) {
      event(c, C_UNEXPECTED, ERR_UNEXPECTED);
      continue;
    }
    int bit = role == ROLE_X ? index : role == ROLE_Z ? stabs + index : index;
    if (slot.arrival[bit]) {
      event(c, C_DUPLICATE, ERR_DUPLICATE);
      continue;
    }
    bool value = (bits >> i) & 1;
    slot.arrival[bit] = 1;
    slot.value[bit] = value;
    ++slot.count;
    int qid = role == ROLE_DATA ? index : role == ROLE_X ? data + index : data + stabs + index;
    Latest l{true, value, static_cast<uint8_t>(tag % 16)};
    defer(c + 3, [qid, l](State& st) { st.table[qid].push(st.now, l); });
  }

  if (holds && slot.count == expected && slot.complete == NEVER) {
    slot.complete = c + 1;
    if (trace) std::fprintf(stderr, "%lld slot tag %d complete\n", (long long)c, tag);
  }
}

// ----------------------------------------------------------------------------
// Syndrome former
// ----------------------------------------------------------------------------
void Model::State::former(int64_t c) {
  if (form.empty()) return;
  const FormItem& head = form.front();
  int64_t x = head.closing ? head.close : slots[head.slot].close();
  if (x == NEVER || c < x + 2 || c <= last_form) return;
  FormItem item = head;
  form.pop_front();
  last_form = c;
  take(item, c);
}

void Model::State::take(const FormItem& item, int64_t c) {
  bool first = item.first, closing = item.closing, discarded = false, final = false;
  bool item_basis_x = item.basis_x, item_no_reset = item.no_reset;
  int item_experiment = item.experiment;
  Slot* slot = nullptr;
  if (!closing) {
    slot = &slots[item.slot];
    first = slot->first;
    discarded = slot->discarded;
    final = slot->final;
    item_basis_x = slot->basis_x;
    item_no_reset = slot->no_reset;
    item_experiment = slot->experiment;
  }

  if (first) {
    for (int type : {TYPE_Z, TYPE_X}) {
      std::fill(prev_result[type].begin(), prev_result[type].end(), 0);
      std::fill(prev_outcome[type].begin(), prev_outcome[type].end(), 0);
      std::fill(last_word[type].begin(), last_word[type].end(), 0);
    }
    std::fill(reference.begin(), reference.end(), 0);
    has_reference = false;
    exp_rounds = 0;
    exp_timing = exp_readout = false;
  }
  if (slot) exp_timing = exp_timing || slot->slip || slot->late;

  std::vector<uint8_t> words[2] = {last_word[TYPE_Z], last_word[TYPE_X]};
  bool write = false, ends = false, raw_value = false, aborted = false;

  if (closing || (discarded && final)) {
    write = ends = aborted = true;
  } else if (discarded) {
    // Discarded syndrome slot: nothing written, credit given back
    --reserved[TYPE_X];
    --reserved[TYPE_Z];
  } else {
    write = true;
    int expected = final ? data : 2 * stabs;
    if (slot->count < expected) {
      event(c, C_INCOMPLETE, ERR_INCOMPLETE);
      exp_readout = true;
    }
    if (!final) {
      int ref_type = item_basis_x ? TYPE_Z : TYPE_X;
      for (int type : {TYPE_Z, TYPE_X}) {
        int base = type == TYPE_X ? 0 : stabs;
        for (int s = 0; s < stabs; ++s) {
          bool present = slot->arrival[base + s], result = slot->value[base + s];
          uint8_t outcome;
          if (!item_no_reset) {
            outcome = present ? result : prev_outcome[type][s];
          } else if (present) {
            outcome = result ^ prev_result[type][s];
            prev_result[type][s] = result;
          } else {
            outcome = prev_outcome[type][s];
            prev_result[type][s] ^= outcome;
          }
          prev_outcome[type][s] = outcome;
          words[type][s] = outcome;
        }
        if (type == ref_type) {
          if (!has_reference) reference = words[type];
          for (int s = 0; s < stabs; ++s) words[type][s] ^= reference[s];
        }
      }
      has_reference = true;
      last_word[TYPE_Z] = words[TYPE_Z];
      last_word[TYPE_X] = words[TYPE_X];
    } else {
      ends = true;
      int type = item_basis_x ? TYPE_X : TYPE_Z;
      for (int s = 0; s < stabs; ++s) {
        uint8_t parity = 0;
        for (int q : support[type][s]) parity ^= slot->arrival[q] & slot->value[q];
        words[type][s] = parity;
      }
      for (int q = 0; q < data; ++q)
        if (observable[type][q] && slot->arrival[q] && slot->value[q]) raw_value = !raw_value;
    }
  }

  if (write) {
    for (int type : {TYPE_Z, TYPE_X}) {
      FifoBeat beat;
      beat.word = words[type];
      beat.user = beat.last = ends;
      beat.written = c + 1;
      fifo[type].push_back(beat);
    }
    ++exp_rounds;
    event(c + 1, C_ROUNDS, 0);
  }

  if (ends) {
    RawEntry entry;
    entry.experiment = item_experiment;
    entry.rounds = exp_rounds;
    entry.raw = raw_value;
    entry.aborted = aborted;
    entry.basis_x = item_basis_x;
    entry.timing = exp_timing;
    entry.readout = exp_readout;
    entry.pushed = c + 1;
    raw.push_back(entry);
    --unclosed;
    if (unclosed == 0) busy = false;
  }

  if (slot) slot->busy = false;
  if (trace)
    std::fprintf(stderr, "%lld form %s%s%s exp %d\n", (long long)c,
                 closing ? "closing" : final ? "final" : "syndrome", discarded ? " discarded" : "",
                 write ? " written" : "", item_experiment);
}

// ----------------------------------------------------------------------------
// Frame tracker
// ----------------------------------------------------------------------------
void Model::State::frames(int type, bool valid, uint32_t word, bool last, int64_t c) {
  if (!valid || summary_count(type, c) >= SUMMARY_DEPTH) return;
  Tracker& t = tracker[type];

  if (!last) {
    // Bits past the last data qubit are ignored
    int past = 32 * (t.words + 1) - data;
    if (past > 0 && past < 32) word &= (1u << (32 - past)) - 1;
    if (t.words < frame_words)
      t.frame[t.words] ^= word;
    else
      t.extra = true;
    ++t.words;
    return;
  }

  // Status word. A segment with fewer than ten data words is not an order
  // error, because only words past the tenth are named as one.
  uint16_t index = static_cast<uint16_t>(word & 0xffff);
  bool flip = (word >> 16) & 1, seg_valid = (word >> 17) & 1, seg_last = (word >> 18) & 1;
  bool order = t.extra || index != t.expected;
  t.expected = static_cast<uint16_t>(index + 1);
  t.words = 0;
  t.extra = false;
  if (order) {
    t.order = true;
    event(c + 1, C_ORDER, ERR_ORDER);
  }
  if (!seg_valid) {
    t.invalid = true;
    event(c + 1, C_INVALID, ERR_INVALID);
  }
  t.flip ^= flip;

  Logical& l = t.logical;
  l.flip ^= flip;
  if (l.count < PREFIX_SEGS && l.flip) l.prefix |= 1ull << l.count;
  ++l.count;

  if (seg_last) {
    Summary summary{t.flip, t.order, t.invalid, c + 1};
    t.summaries.push_back(summary);
    Snapshot snap{t.frame, l.finished, true};
    defer(c + 1, [type, snap](State& st) { st.tracker[type].snapshot = snap; });
    if (trace)
      std::fprintf(stderr, "%lld frame %c exp %d flip %d order %d invalid %d\n", (long long)c,
                   type == TYPE_X ? 'x' : 'z', l.finished, t.flip, t.order, t.invalid);
    l.count_last = l.count;
    l.prefix_last = l.prefix;
    l.flip_last = l.flip;
    l.finished = static_cast<uint16_t>(l.finished + 1);
    l.count = 0;
    l.prefix = 0;
    l.flip = false;
    std::fill(t.frame.begin(), t.frame.end(), 0);
    t.expected = 0;
    t.flip = t.order = t.invalid = false;
  }
  Logical version = l;
  defer(c + 1, [type, version](State& st) { st.tracker[type].versions.push(st.now, version); });
}

int Model::State::summary_count(int type, int64_t c) const {
  int count = 0;
  for (const Summary& s : tracker[type].summaries)
    if (s.pushed < c) ++count;
  return count;
}

// ----------------------------------------------------------------------------
// Join
// ----------------------------------------------------------------------------
void Model::State::join(int64_t c) {
  if (raw.empty() || raw.front().pushed + 2 > c) return;
  for (int type : {TYPE_Z, TYPE_X})
    if (tracker[type].summaries.empty() || tracker[type].summaries.front().pushed + 2 > c) return;
  int held = 0;
  for (const ResultBeat& r : results)
    if (r.avail <= c) ++held;
  if (held >= RESULT_DEPTH) return;

  const RawEntry& e = raw.front();
  const Summary& z = tracker[TYPE_Z].summaries.front();
  const Summary& x = tracker[TYPE_X].summaries.front();
  Result r{};
  r.experiment = e.experiment;
  r.rounds = e.rounds;
  r.raw = e.raw;
  r.corrected = e.raw ^ (e.basis_x ? x.flip : z.flip);
  r.valid = !(z.order || x.order || z.invalid || x.invalid);
  r.aborted = e.aborted;
  r.basis_x = e.basis_x;
  r.timing = e.timing;
  r.readout = e.readout;
  r.order_z = z.order;
  r.order_x = x.order;
  r.invalid_z = z.invalid;
  r.invalid_x = x.invalid;
  r.flip_z = z.flip;
  r.flip_x = x.flip;
  results.push_back({r.encode(), c + 1});
  if (trace) std::fprintf(stderr, "%lld join exp %d\n", (long long)c, e.experiment);
  raw.pop_front();
  tracker[TYPE_Z].summaries.pop_front();
  tracker[TYPE_X].summaries.pop_front();
  ++joined;
}

// A summary pushed in c into a queue that still holds four after the join of
// c has no room and is dropped. The snapshot and the logical state keep the
// status beat.
void Model::State::overrun(int type, int64_t c) {
  std::deque<Summary>& queue = tracker[type].summaries;
  auto pushed = std::find_if(queue.begin(), queue.end(), [c](const Summary& s) { return s.pushed == c; });
  if (pushed == queue.end() || summary_count(type, c) < SUMMARY_DEPTH) return;
  queue.erase(pushed);
  event(c, C_OVERRUN, ERR_OVERRUN);
  if (trace) std::fprintf(stderr, "%lld summary %c dropped\n", (long long)c, type == TYPE_X ? 'x' : 'z');
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
int Model::State::fifo_count(int type, int64_t c) const {
  int count = 0;
  for (const FifoBeat& b : fifo[type])
    if (b.written < c) ++count;
  return count;
}

// Every STATUS bit and every refusal sees the state at the start of the
// cycle, but for an experiment's START, which opens it in its own cycle. The
// queue field counts a command from the second cycle after its instruction.
uint32_t Model::State::status(int64_t c) const {
  int queue_count = 0;
  for (const QueueEntry& entry : queue)
    if (entry.exec + 2 <= c) ++queue_count;
  return static_cast<uint32_t>(running) | (static_cast<uint32_t>(busy) << 1) |
         (static_cast<uint32_t>(open_in(c)) << 2) | (static_cast<uint32_t>(error_halt) << 3) |
         (static_cast<uint32_t>(queue_count & 0x7f) << 8) |
         (static_cast<uint32_t>(fifo_count(TYPE_X, c) & 0x7f) << 16) |
         (static_cast<uint32_t>(fifo_count(TYPE_Z, c) & 0x7f) << 24);
}

// An experiment is open from the cycle its START executes
bool Model::State::start_executes(int64_t c) const {
  if (!running || c < earliest || (abort_at != NEVER && c >= abort_at)) return false;
  return field(program[pc], 60, 4) == OP_START && !in_exp && started - joined < IN_FLIGHT &&
         reserved[TYPE_X] <= START_LIMIT && reserved[TYPE_Z] <= START_LIMIT;
}

bool Model::State::refused(bool write, uint32_t address, int64_t c) const {
  bool open = open_in(c);
  if (write && address == REG_PROG_WDATA_HI) return running;
  if (!write && (address == REG_PROG_RDATA_LO || address == REG_PROG_RDATA_HI)) return running;
  if (write && address == REG_MAP_WDATA2) return open || map_addr >= static_cast<uint32_t>(params.feedlines);
  if (!write && (address == REG_MAP_RDATA0 || address == REG_MAP_RDATA1 || address == REG_MAP_RDATA2))
    return open;
  return false;
}

// Returns false for an unmapped address. Unaligned addresses are not in the
// map and are refused.
bool Model::State::read(uint32_t address, int64_t c, uint32_t& value) const {
  value = 0;
  if (address & 3) return false;
  const Counters& k = counters;
  // The map window past the last feedline has no RAM behind it and reads 0.
  bool map_window = map_addr < static_cast<uint32_t>(params.feedlines);
  switch (address) {
    case REG_ID: value = ID_VALUE; return true;
    case REG_PARAMS:
      value = static_cast<uint32_t>(params.d & 0xff) | (static_cast<uint32_t>(params.feedlines & 0x7f) << 8) |
              (static_cast<uint32_t>(ROUND_SLOTS) << 16) | (static_cast<uint32_t>(FIFO_DEPTH) << 20);
      return true;
    case REG_CTRL: value = running; return true;
    case REG_STATUS: value = status(c); return true;
    case REG_ERRORS: value = errors; return true;
    case REG_IRQ_ENABLE: value = irq_enable; return true;
    case REG_START_PC: value = start_pc; return true;
    case REG_ROUND_TIMEOUT: value = timeout; return true;
    case REG_PC: value = pc_reg; return true;
    case REG_EXPERIMENTS: value = exp_counter; return true;
    case REG_PROG_ERROR: value = prog_error; return true;
    case REG_TIME_LO: value = static_cast<uint32_t>(time(c)); return true;  // time of the access cycle
    case REG_TIME_HI: value = time_hi; return true;
    case REG_CNT_CLEAR: return true;
    case REG_CNT_COMMANDS: value = k.commands; return true;
    case REG_CNT_LATE: value = k.late; return true;
    case REG_CNT_FEEDBACK: value = k.feedback; return true;
    case REG_CNT_COND_FALSE: value = k.cond_false; return true;
    case REG_CNT_SLIP: value = k.slip; return true;
    case REG_CNT_UNEXPECTED: value = k.unexpected; return true;
    case REG_CNT_DUPLICATE: value = k.duplicate; return true;
    case REG_CNT_INCOMPLETE: value = k.incomplete; return true;
    case REG_CNT_ROUNDS: value = k.rounds; return true;
    case REG_CNT_RESULTS: value = k.results; return true;
    case REG_CNT_ORDER: value = k.order; return true;
    case REG_CNT_INVALID: value = k.invalid; return true;
    case REG_PEAK_FIFO: value = (peak[TYPE_X] & 0x7f) | ((peak[TYPE_Z] & 0x7f) << 8); return true;
    case REG_CNT_OVERRUN: value = k.overrun; return true;
    case REG_PROG_ADDR: value = prog_addr; return true;
    case REG_PROG_WDATA_LO: value = prog_lo; return true;
    case REG_PROG_WDATA_HI: value = prog_hi; return true;
    case REG_PROG_RDATA_LO: value = static_cast<uint32_t>(prog_rdata); return true;
    case REG_PROG_RDATA_HI: value = static_cast<uint32_t>(prog_rdata >> 32); return true;
    case REG_MAP_ADDR: value = map_addr; return true;
    case REG_MAP_WDATA0: value = map_wdata[0]; return true;
    case REG_MAP_WDATA1: value = map_wdata[1]; return true;
    case REG_MAP_WDATA2: value = map_wdata[2]; return true;
    case REG_MAP_RDATA0: value = map_window ? map_rdata[0] : 0; return true;
    case REG_MAP_RDATA1: value = map_window ? map_rdata[1] : 0; return true;
    case REG_MAP_RDATA2: value = map_window ? map_rdata[2] & 0xffffff : 0; return true;
    case REG_SNAP_Z_EXP:
    case REG_SNAP_X_EXP: {
      const Snapshot& s = tracker[address == REG_SNAP_X_EXP ? TYPE_X : TYPE_Z].snapshot;
      value = s.experiment | (static_cast<uint32_t>(s.taken) << 16);
      return true;
    }
    default: break;
  }
  // The snapshot window keeps its ten words, and words past the frame read 0
  for (int type : {TYPE_Z, TYPE_X}) {
    uint32_t base = type == TYPE_X ? REG_SNAP_X : REG_SNAP_Z;
    if (address >= base && address < base + 4u * SNAP_WORDS) {
      uint32_t word = (address - base) / 4;
      if (word < static_cast<uint32_t>(frame_words)) value = tracker[type].snapshot.words[word];
      return true;
    }
  }
  return false;
}

// Decided on the state at the start of the cycle and applied at its end
bool Model::State::apb_accepts(const Inputs& in, int64_t c, bool& run_allowed) const {
  run_allowed = !running && !busy;
  if (!(in.psel && in.penable)) return false;
  uint32_t address = in.paddr & 0xfff;
  uint32_t value;
  return read(address, c, value) && !refused(in.pwrite, address, c);
}

void Model::State::apb(const Inputs& in, int64_t c, bool run_allowed) {
  uint32_t address = in.paddr & 0xfff;
  if (!in.pwrite) {
    if (address == REG_TIME_LO) time_hi = static_cast<uint32_t>((time(c) >> 32) & 0xffff);
    return;
  }

  uint32_t d = in.pwdata;
  switch (address) {
    case REG_CTRL: {
      bool run = d & 1, stop = (d >> 1) & 1;
      // Abort wins over run in one write.
      if (stop) {
        if (abort_at == NEVER) {
          abort_at = c + 1;
          abort_error = false;
        }
      } else if (run && run_allowed) {
        running = true;
        error_halt = false;
        pc = static_cast<int>(start_pc);
        depth = 0;
        earliest = c + 3;
        stall_slip = false;
        if (trace) std::fprintf(stderr, "%lld run from %d\n", (long long)c, pc);
      }
      break;
    }
    case REG_ERRORS: errors_clear_now |= d & ERR_MASK; break;
    case REG_IRQ_ENABLE: irq_enable = d & ERR_MASK; break;
    case REG_START_PC: start_pc = d & 0x3ff; break;
    case REG_ROUND_TIMEOUT: timeout = d & 0xffff; break;
    case REG_CNT_CLEAR: clear_now = d & 1; break;
    // The window registers load only on an address write, and only while
    // the RAM's owner is idle
    case REG_PROG_ADDR:
      prog_addr = d & 0x3ff;
      if (core_idle_at_access) prog_rdata = program[prog_addr];
      break;
    case REG_PROG_WDATA_LO: prog_lo = d; break;
    case REG_PROG_WDATA_HI:
      prog_hi = d;
      program[prog_addr] = (static_cast<uint64_t>(d) << 32) | prog_lo;
      prog_addr = (prog_addr + 1) & 0x3ff;
      break;
    case REG_MAP_ADDR:
      map_addr = d & 0x7f;
      if (closed_at_access && map_addr < static_cast<uint32_t>(params.feedlines)) map_rdata = map[map_addr].words;
      break;
    case REG_MAP_WDATA0: map_wdata[0] = d; break;
    case REG_MAP_WDATA1: map_wdata[1] = d; break;
    case REG_MAP_WDATA2:
      map_wdata[2] = d & 0xffffff;
      {
        MapEntry entry;
        entry.words = map_wdata;
        map[map_addr] = stored(entry);
      }
      map_addr = (map_addr + 1) & 0x7f;
      break;
    default: break;
  }
}

// ----------------------------------------------------------------------------
// End of cycle
// ----------------------------------------------------------------------------
void Model::State::end_of_cycle(int64_t c) {
  if (abort_at == c) {
    abort(c, abort_error);
    abort_error = false;
  }

  while (!deferred.empty() && deferred.begin()->first <= c) {
    auto action = std::move(deferred.begin()->second);
    deferred.erase(deferred.begin());
    action(*this);
  }

  if (flush_remove == c) {
    queue.erase(std::remove_if(queue.begin(), queue.end(), [](const QueueEntry& e) { return e.discarded; }),
                queue.end());
    flush_remove = NEVER;
  }

  // Counters, sticky bits and peaks
  errors &= ~errors_clear_now;
  for (const auto& [counter, bits] : events_now) {
    errors |= bits;
    if (counter != C_NONE && !clear_now) ++(counters.*COUNTER_FIELDS[counter]);
  }
  // A cleared peak reads 0 for one cycle and then the occupancy.
  for (int type : {TYPE_Z, TYPE_X}) {
    uint32_t occupancy = static_cast<uint32_t>(fifo_count(type, c + 1));
    peak[type] = clear_now ? 0 : std::max(peak[type], occupancy);
  }
  if (clear_now) counters = Counters{};
  events_now.clear();
  clear_now = false;
  errors_clear_now = 0;
}

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
Model::Model(const Params& p) : state_(std::make_unique<State>(p)) {}
Model::~Model() = default;
Model::Model(const Model& other) : state_(std::make_unique<State>(*other.state_)) {}
Model& Model::operator=(const Model& other) {
  if (this != &other) state_ = std::make_unique<State>(*other.state_);
  return *this;
}

Outputs Model::outputs(const Inputs& in) const {
  const State& s = *state_;
  int64_t c = s.now;
  Outputs out;

  out.cmd_tvalid = s.head_presented(c, &out.cmd_tdata);
  out.meas_tready = true;

  for (int type : {TYPE_Z, TYPE_X}) {
    bool valid = !s.fifo[type].empty() && s.fifo[type].front().written + 2 <= c;
    const FifoBeat* beat = valid ? &s.fifo[type].front() : nullptr;
    bool& tvalid = type == TYPE_X ? out.syn_x_tvalid : out.syn_z_tvalid;
    std::vector<uint8_t>& tdata = type == TYPE_X ? out.syn_x_tdata : out.syn_z_tdata;
    bool& tuser = type == TYPE_X ? out.syn_x_tuser : out.syn_z_tuser;
    bool& tlast = type == TYPE_X ? out.syn_x_tlast : out.syn_z_tlast;
    tvalid = valid;
    if (beat) {
      tdata = beat->word;
      tuser = beat->user;
      tlast = beat->last;
    } else {
      tdata.assign(s.stabs, 0);
    }
  }

  out.frame_x_tready = s.summary_count(TYPE_X, c) < SUMMARY_DEPTH;
  out.frame_z_tready = s.summary_count(TYPE_Z, c) < SUMMARY_DEPTH;

  if (!s.results.empty() && s.results.front().avail <= c) {
    out.result_tvalid = true;
    out.result_tdata = s.results.front().word;
  }

  out.pready = true;
  if (in.psel && in.penable) {
    uint32_t address = in.paddr & 0xfff;
    uint32_t value = 0;
    bool mapped = s.read(address, c, value);
    out.pslverr = !mapped || s.refused(in.pwrite, address, c);
    if (!in.pwrite && !out.pslverr) out.prdata = value;
  }

  out.irq = (s.errors & s.irq_enable) != 0;
  return out;
}

void Model::step(const Inputs& in) {
  State& s = *state_;
  int64_t c = s.now;

  // Results and rounds leaving, seen before this cycle's joins and pops
  bool result_accept = in.result_tready && !s.results.empty() && s.results.front().avail <= c;
  bool syn_accept[2];
  syn_accept[TYPE_X] = in.syn_x_tready && !s.fifo[TYPE_X].empty() && s.fifo[TYPE_X].front().written + 2 <= c;
  syn_accept[TYPE_Z] = in.syn_z_tready && !s.fifo[TYPE_Z].empty() && s.fifo[TYPE_Z].front().written + 2 <= c;
  bool frame_ready[2] = {s.summary_count(TYPE_Z, c) < SUMMARY_DEPTH, s.summary_count(TYPE_X, c) < SUMMARY_DEPTH};

  bool run_allowed = false;
  bool access = s.apb_accepts(in, c, run_allowed);
  s.core_idle_at_access = !s.running;
  s.closed_at_access = !s.open_in(c);

  // A PT kept by an idle core can fall more than 2^47 cycles behind, where
  // the order alone would take it for a later time
  if (before(s.pt, s.time(c))) s.pt_behind = true;
  s.core(c);
  s.execute_queue(in, c);
  s.collect(in, c);
  s.former(c);

  for (int type : {TYPE_Z, TYPE_X}) {
    if (!syn_accept[type]) continue;
    if (s.trace)
      std::fprintf(stderr, "%lld syn %c accept%s\n", (long long)c, type == TYPE_X ? 'x' : 'z',
                   s.fifo[type].front().last ? " last" : "");
    s.fifo[type].pop_front();
    --s.reserved[type];
  }

  if (frame_ready[TYPE_X]) s.frames(TYPE_X, in.frame_x_tvalid, in.frame_x_tdata, in.frame_x_tlast, c);
  if (frame_ready[TYPE_Z]) s.frames(TYPE_Z, in.frame_z_tvalid, in.frame_z_tdata, in.frame_z_tlast, c);

  s.join(c);
  for (int type : {TYPE_Z, TYPE_X}) s.overrun(type, c);

  if (result_accept) {
    if (s.trace) std::fprintf(stderr, "%lld result accept\n", (long long)c);
    s.results.pop_front();
    s.event(c, C_RESULTS, 0);
  }

  if (access) s.apb(in, c, run_allowed);
  s.end_of_cycle(c);
  ++s.now;
}

uint64_t Model::now() const { return static_cast<uint64_t>(state_->now); }
uint64_t Model::time() const { return state_->time(state_->now); }
void Model::reset() { state_->reset(); }
const Counters& Model::counters() const { return state_->counters; }
uint32_t Model::errors() const { return state_->errors; }

uint32_t Model::read_register(uint32_t offset) const {
  uint32_t value = 0;
  state_->read(offset, state_->now, value);
  return value;
}

bool Model::running() const { return state_->running; }
bool Model::busy() const { return state_->busy; }
bool Model::experiment_open() const { return state_->unclosed > 0; }
int Model::queue_occupancy() const { return static_cast<int>(state_->queue.size()); }
int Model::fifo_occupancy(bool x_check) const { return state_->fifo_count(x_check ? TYPE_X : TYPE_Z, state_->now); }
uint32_t Model::experiments_started() const { return state_->started; }
uint32_t Model::results_joined() const { return state_->joined; }

void Model::write_program(int address, uint64_t word) { state_->program[address & (PROG_WORDS - 1)] = word; }
uint64_t Model::program_word(int address) const { return state_->program[address & (PROG_WORDS - 1)]; }

void Model::write_map(int feedline, const MapEntry& entry) {
  if (feedline < 0 || feedline >= state_->params.feedlines) return;
  state_->map[feedline] = state_->stored(entry);
}

MapEntry Model::map_entry(int feedline) const {
  if (feedline < 0 || feedline >= state_->params.feedlines) return MapEntry{};
  return state_->map[feedline];
}

void Model::set_trace(bool on) { state_->trace = on; }

}  // namespace cqseq

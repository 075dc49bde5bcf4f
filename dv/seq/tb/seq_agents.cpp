// ============================================================================
// seq_agents.cpp : fabric, decoder, APB and flow-control agents
// ============================================================================
#include "seq_agents.h"

#include <algorithm>
#include <cstdio>

// ============================================================================
// Ready generator
// ============================================================================
bool ReadyGen::next(cq::Rng& rng, uint64_t now) {
  for (const Window& window : windows_)
    if (now >= window.from && now < window.until) return false;
  switch (mode_) {
    case Always:
      return true;
    case Random:
      return rng.chance(probability_);
    case Bursty:
      if (burst_left_ <= 0) {
        burst_ready_ = rng.chance(probability_);
        burst_left_ = 1 + rng.below(max_burst_);
      }
      --burst_left_;
      return burst_ready_;
  }
  return true;
}

// ============================================================================
// Feedline map
// ============================================================================
namespace {

uint16_t map_field(int role, int index) { return static_cast<uint16_t>((role << 9) | index); }

uint16_t field_of_qid(int qid) {
  if (qid < kQidX) return map_field(ROLE_DATA, qid);
  if (qid < kQidZ) return map_field(ROLE_X, qid - kQidX);
  return map_field(ROLE_Z, qid - kQidZ);
}

}  // namespace

// X ancillas on feedlines 0 to 17, Z ancillas on 18 to 35, data from 36 on
FeedMap FeedMap::standard() {
  FeedMap map;
  for (int s = 0; s < kStabs; ++s) {
    map.slot[s / kFeedSlots][s % kFeedSlots] = map_field(ROLE_X, s);
    map.slot[18 + s / kFeedSlots][s % kFeedSlots] = map_field(ROLE_Z, s);
  }
  for (int q = 0; q < kData; ++q) map.slot[36 + q / kFeedSlots][q % kFeedSlots] = map_field(ROLE_DATA, q);
  return map;
}

FeedMap FeedMap::shuffled(cq::Rng& rng) {
  std::vector<int> positions(kFeedlines * kFeedSlots);
  for (size_t i = 0; i < positions.size(); ++i) positions[i] = static_cast<int>(i);
  for (size_t i = positions.size() - 1; i > 0; --i) std::swap(positions[i], positions[rng.below(static_cast<int>(i) + 1)]);
  FeedMap map;
  for (int qid = 0; qid < kQubits; ++qid) {
    int position = positions[qid];
    map.slot[position / kFeedSlots][position % kFeedSlots] = field_of_qid(qid);
  }
  return map;
}

std::array<uint32_t, 3> FeedMap::entry(int feedline) const {
  std::array<uint32_t, 3> words{};
  for (int i = 0; i < kFeedSlots; ++i) {
    uint32_t value = slot[feedline][i];
    for (int b = 0; b < 11; ++b) {
      if ((value >> b) & 1u) {
        int bit = 11 * i + b;
        words[bit / 32] |= 1u << (bit % 32);
      }
    }
  }
  return words;
}

int FeedMap::qid_of(uint16_t field) {
  int role = field >> 9, index = field & 0x1ff;
  switch (role) {
    case ROLE_X: return kQidX + index;
    case ROLE_Z: return kQidZ + index;
    case ROLE_DATA: return index;
    default: return -1;
  }
}

// ============================================================================
// Readout fabric
// ============================================================================
Fabric::Fabric() : map_(FeedMap::standard()), geo_z_(kD, 0), geo_x_(kD, 1) {}

int Fabric::add_experiment(int basis, int mode, int rounds, double p, double q, uint64_t seed) {
  PlannedExperiment planned;
  planned.basis = basis;
  planned.mode = mode;
  planned.rounds = rounds;
  planned.noise_z = cq::make_noisy_experiment(geo_z_, rounds + 1, p, q, seed);
  planned.noise_x = cq::make_noisy_experiment(geo_x_, rounds + 1, p, q, seed ^ 0x6a09e667f3bcc909ull);
  cq::Rng rng(seed * 3 + 11);
  planned.reference.assign(kStabs, 0);
  for (auto& bit : planned.reference) bit = rng.chance(0.5);
  planned_.push_back(planned);
  return static_cast<int>(planned_.size()) - 1;
}

PlannedExperiment& Fabric::experiment_for_trigger() {
  // Triggers past the plan answer as a noiseless basis Z experiment
  if (current_ >= static_cast<int>(planned_.size())) add_experiment(0, 0, 1, 0.0, 0.0, planned_.size() + 1);
  return planned_[current_];
}

void Fabric::abandon_experiment() {
  if (current_ < static_cast<int>(planned_.size())) {
    planned_[current_].disturbed = true;
    ++current_;
  }
}

int Fabric::beats_per_readout(int kind) const {
  int beats = 0;
  for (int f = 0; f < kFeedlines; ++f) {
    bool any = false;
    for (int i = 0; i < kFeedSlots; ++i) {
      int role = map_.slot[f][i] >> 9;
      any |= kind == 2 ? role == ROLE_DATA : (role == ROLE_X || role == ROLE_Z);
    }
    beats += any;
  }
  return beats;
}

void Fabric::start_readout(int kind, int tag, cq::Rng& rng, uint64_t now) {
  PlannedExperiment& exp = experiment_for_trigger();
  if (exp.syndrome_seen == 0 && !exp.final_seen) {
    cum_z_.assign(kData, 0);
    cum_x_.assign(kData, 0);
    last_z_.assign(kStabs, 0);
    last_x_.assign(kStabs, 0);
  }

  // Errors up to this round
  int round = exp.syndrome_seen;
  auto apply = [round](std::vector<uint8_t>& cum, const cq::NoisyExperiment& noise) {
    if (round < static_cast<int>(noise.data_flips.size()))
      for (int q = 0; q < kData; ++q) cum[q] ^= noise.data_flips[round][q];
  };
  apply(cum_z_, exp.noise_z);
  apply(cum_x_, exp.noise_x);

  std::vector<uint8_t> value(kQubits, 0);
  if (kind == 1) {
    std::vector<uint8_t> syn_z = geo_z_.syndrome(cum_z_);
    std::vector<uint8_t> syn_x = geo_x_.syndrome(cum_x_);
    bool flips_z = round < static_cast<int>(exp.noise_z.meas_flips.size());
    bool flips_x = round < static_cast<int>(exp.noise_x.meas_flips.size());
    for (int s = 0; s < kStabs; ++s) {
      uint8_t outcome_z = syn_z[s] ^ (flips_z ? exp.noise_z.meas_flips[round][s] : 0);
      uint8_t outcome_x = syn_x[s] ^ (flips_x ? exp.noise_x.meas_flips[round][s] : 0);
      if (exp.basis == 0) outcome_x ^= exp.reference[s];
      if (exp.basis == 1) outcome_z ^= exp.reference[s];
      if (exp.mode == 1) {
        outcome_z ^= last_z_[s];
        outcome_x ^= last_x_[s];
        last_z_[s] = outcome_z;
        last_x_[s] = outcome_x;
      }
      value[kQidX + s] = outcome_x;
      value[kQidZ + s] = outcome_z;
    }
    ++exp.syndrome_seen;
  } else {
    const std::vector<uint8_t>& data = exp.basis == 0 ? cum_z_ : cum_x_;
    for (int q = 0; q < kData; ++q) value[q] = data[q];
    exp.final_seen = true;
    ++current_;
  }

  // One beat per feedline with a slot of this readout
  Readout readout;
  readout.tag = tag;
  readout.kind = kind;
  readout.ready = now + latency_low_ + rng.below(latency_high_ - latency_low_ + 1);
  std::vector<uint32_t> beats;
  for (int f = 0; f < kFeedlines; ++f) {
    uint32_t bits = 0, mask = 0;
    for (int i = 0; i < kFeedSlots; ++i) {
      uint16_t field = map_.slot[f][i];
      int role = field >> 9;
      bool wanted = kind == 2 ? role == ROLE_DATA : (role == ROLE_X || role == ROLE_Z);
      if (!wanted) continue;
      mask |= 1u << i;
      if (value[FeedMap::qid_of(field)]) bits |= 1u << i;
    }
    if (mask) beats.push_back(bits | mask << 8 | static_cast<uint32_t>(f) << 16 | static_cast<uint32_t>(tag) << 24);
  }
  for (size_t i = beats.size() - 1; i > 0; --i) std::swap(beats[i], beats[rng.below(static_cast<int>(i) + 1)]);
  for (size_t i = 0; i < beats.size(); ++i)
    if (static_cast<int>((beats[i] >> 16) & 0x7f) == first_feedline) std::swap(beats[0], beats[i]);

  // Faults
  if (faults.drop > 0.0 && rng.chance(faults.drop)) {
    size_t b = rng.below(static_cast<int>(beats.size()));
    uint32_t mask = (beats[b] >> 8) & 0xff;
    std::vector<int> set;
    for (int i = 0; i < 8; ++i)
      if ((mask >> i) & 1u) set.push_back(i);
    int i = set[rng.below(static_cast<int>(set.size()))];
    beats[b] &= ~((1u << i) | (1u << (8 + i)));
    if (((beats[b] >> 8) & 0xff) == 0) beats.erase(beats.begin() + b);
    exp.disturbed = true;
  }
  // The copy goes before the readout's last beat, because a copy after it
  // meets a closed slot and counts as unexpected. Small builds have only two
  // beats per readout.
  if (faults.duplicate > 0.0 && rng.chance(faults.duplicate) && beats.size() > 1) {
    size_t b = rng.below(static_cast<int>(beats.size()) - 1);
    size_t at = b + 1 + rng.below(static_cast<int>(beats.size() - 1 - b));
    beats.insert(beats.begin() + at, beats[b]);
  }
  if (faults.stale > 0.0 && rng.chance(faults.stale)) {
    size_t b = rng.below(static_cast<int>(beats.size()));
    uint32_t stale = (beats[b] & 0x00ffff00u) | (rng.next() & 0xff & (beats[b] >> 8)) |
                     static_cast<uint32_t>((tag - 4) & 0xff) << 24;
    beats.insert(beats.begin() + rng.below(static_cast<int>(beats.size()) + 1), stale);
  }
  for (uint32_t beat : beats) readout.beats.push_back(beat);
  readouts_.push_back(readout);
}

void Fabric::drive(SeqInputs& in, cq::Rng& rng, uint64_t now) {
  if (!presenting_ && !(gap_ > 0.0 && rng.chance(gap_))) {
    auto best = readouts_.end();
    for (auto it = readouts_.begin(); it != readouts_.end(); ++it)
      if (it->ready <= now && (best == readouts_.end() || it->ready < best->ready)) best = it;
    if (best != readouts_.end()) {
      beat_ = best->beats.front();
      best->beats.pop_front();
      beat_readout_tag_ = best->tag;
      beat_readout_kind_ = best->kind;
      beat_last_ = best->beats.empty();
      if (beat_last_) readouts_.erase(best);
      presenting_ = true;
    }
  }
  in.s_meas_tvalid = presenting_;
  in.s_meas_tdata = presenting_ ? beat_ : static_cast<uint32_t>(rng.next());
}

void Fabric::observe(const SeqInputs& in, const SeqOutputs& out, cq::Rng& rng, uint64_t now) {
  if (presenting_ && in.s_meas_tvalid && out.s_meas_tready) {
    ++beats_sent_;
    if (on_beat) on_beat(beat_, now);
    if (beat_last_ && on_readout_done) on_readout_done(beat_readout_tag_, beat_readout_kind_, now);
    presenting_ = false;
  }
  if (out.m_cmd_tvalid && in.m_cmd_tready) {
    int kind = static_cast<int>(out.m_cmd_tdata >> 62);
    int tag = static_cast<int>((out.m_cmd_tdata >> 28) & 0xff);
    if (kind == 1 || kind == 2) {
      ++triggers_;
      last_trigger_cycle_ = now;
      if (on_trigger) on_trigger(tag, kind, now);
      start_readout(kind, tag, rng, now);
    }
  }
}

void Fabric::clear_in_flight() {
  readouts_.clear();
  presenting_ = false;
}

// ============================================================================
// Decoder stand-in
// ============================================================================
DecoderStandIn::DecoderStandIn(int check_type) : type_(check_type), geo_(kD, check_type) {
  rounds_.emplace_back();
  segments_.emplace_back();
}

void DecoderStandIn::decode(bool complete, uint64_t now) {
  const std::vector<ReceivedRound>& received = rounds_.back();
  std::vector<cq::SynBeat> beats;
  for (const ReceivedRound& round : received) {
    cq::SynBeat beat;
    beat.outcome.assign(kStabs, 0);
    for (int s = 0; s < kStabs; ++s) beat.outcome[s] = round_bit(round.word, s);
    beat.tuser = round.tuser;
    beat.tlast = round.tlast;
    beats.push_back(beat);
  }
  std::vector<cq::SegmentOut> out = cq::decode_stream(geo_, beats, {{2, 2}});
  int experiment = static_cast<int>(rounds_.size()) - 1;
  for (size_t n = emitted_; n < out.size(); ++n) {
    cq::SegmentOut segment = out[n];
    std::vector<uint32_t> words = segment.beats(geo_);
    for (const auto& mark : invalid_) {
      if (mark.first == experiment && mark.second == static_cast<int>(n)) {
        segment.reason = cq::R_INTERNAL;
        segment.flip = false;
        std::fill(segment.frame.begin(), segment.frame.end(), 0);
        for (size_t w = 0; w + 1 < words.size(); ++w) words[w] = 0;
        words.back() = (words.back() & ~((1u << 16) | (1u << 17))) | (1u << 23);
      }
    }
    for (const auto& mark : corrupt_) {
      if (mark.first == experiment && mark.second == static_cast<int>(n)) {
        segment.index = static_cast<uint16_t>(segment.index + 5);
        words.back() = (words.back() & ~0xffffu) | segment.index;
      }
    }
    auto resized = resized_.find({experiment, static_cast<int>(n)});
    if (resized != resized_.end()) {
      uint32_t status = words.back();
      words.resize(resized->second, 0u);
      words.push_back(status);
    }
    for (size_t w = 0; w < words.size(); ++w) {
      Word word;
      word.data = words[w];
      word.last = w + 1 == words.size();
      word.segment_last = word.last && segment.last;
      word.experiment = experiment;
      word.release = now + delay;
      pending_.push_back(word);
    }
    segments_.back().push_back(segment);
  }
  emitted_ = static_cast<int>(out.size());
  if (complete) {
    ++closed_;
    emitted_ = 0;
    rounds_.emplace_back();
    segments_.emplace_back();
  }
}

void DecoderStandIn::drive(SeqInputs& in, cq::Rng& rng, uint64_t now) {
  bool ready_now = ready.next(rng, now);
  if (type_ == 1)
    in.m_syn_x_tready = ready_now;
  else
    in.m_syn_z_tready = ready_now;

  if (!presenting_ && !pending_.empty() && !(gaps > 0.0 && rng.chance(gaps))) {
    const Word& head = pending_.front();
    bool held = delay_experiments > 0 && !flush_ && closed_ <= head.experiment + delay_experiments;
    if (head.release <= now && !held) {
      word_ = head;
      pending_.pop_front();
      presenting_ = true;
    }
  }
  uint32_t data = presenting_ ? word_.data : static_cast<uint32_t>(rng.next());
  bool last = presenting_ ? word_.last : rng.chance(0.5);
  if (type_ == 1) {
    in.s_frame_x_tvalid = presenting_;
    in.s_frame_x_tdata = data;
    in.s_frame_x_tlast = last;
  } else {
    in.s_frame_z_tvalid = presenting_;
    in.s_frame_z_tdata = data;
    in.s_frame_z_tlast = last;
  }
}

void DecoderStandIn::observe(const SeqInputs& in, const SeqOutputs& out, uint64_t now) {
  bool syn_valid = type_ == 1 ? out.m_syn_x_tvalid : out.m_syn_z_tvalid;
  bool syn_ready = type_ == 1 ? in.m_syn_x_tready : in.m_syn_z_tready;
  if (syn_valid && syn_ready) {
    ReceivedRound round;
    round.word = type_ == 1 ? out.m_syn_x_tdata : out.m_syn_z_tdata;
    round.tuser = type_ == 1 ? out.m_syn_x_tuser : out.m_syn_z_tuser;
    round.tlast = type_ == 1 ? out.m_syn_x_tlast : out.m_syn_z_tlast;
    round.cycle = now;
    rounds_.back().push_back(round);
    if (on_round) on_round(round);
    bool end = round.tuser || round.tlast;
    if (end || rounds_.back().size() % kD == 0) decode(end, now);
  }

  bool frame_valid = type_ == 1 ? in.s_frame_x_tvalid : in.s_frame_z_tvalid;
  bool frame_ready = type_ == 1 ? out.s_frame_x_tready : out.s_frame_z_tready;
  if (presenting_ && frame_valid && frame_ready) {
    if (word_.last) {
      last_status_cycle_ = now;
      if (on_status) on_status(word_.experiment, word_.segment_last, now);
    }
    presenting_ = false;
  }
}

void DecoderStandIn::clear_in_flight() {
  pending_.clear();
  presenting_ = false;
  rounds_.assign(1, {});
  segments_.assign(1, {});
  emitted_ = 0;
  closed_ = 0;
  flush_ = false;
}

// ============================================================================
// APB master
// ============================================================================
void ApbMaster::drive(SeqInputs& in, cq::Rng& rng) {
  if (state_ == 0 && !queue_.empty()) state_ = 1;
  if (state_ != 0) {
    const ApbOp& op = queue_.front();
    in.psel = true;
    in.penable = state_ == 2;
    in.pwrite = op.write;
    in.paddr = op.addr;
    in.pwdata = op.data;
    in.pstrb = op.write ? 0xf : 0;
  } else {
    in.psel = false;
    in.penable = false;
    in.pwrite = rng.chance(0.5);
    in.paddr = static_cast<uint32_t>(rng.next()) & 0xffc;
    in.pwdata = static_cast<uint32_t>(rng.next());
    in.pstrb = static_cast<uint32_t>(rng.next()) & 0xf;
  }
}

std::string ApbMaster::observe(const SeqInputs& in, const SeqOutputs& out, uint64_t now) {
  std::string problem;
  if (state_ == 2 && in.psel && in.penable) {
    if (!out.pready) return "pready low in an access phase";
    ApbOp op = queue_.front();
    queue_.pop_front();
    state_ = 0;
    if (op.expect_error >= 0 && out.pslverr != (op.expect_error == 1)) {
      char text[128];
      std::snprintf(text, sizeof(text), "%s of 0x%03x: pslverr %d, expected %d", op.write ? "write" : "read",
                    op.addr, out.pslverr ? 1 : 0, op.expect_error);
      problem = text;
    }
    if (op.done) op.done(out.prdata, out.pslverr, now);
  } else if (state_ == 1) {
    state_ = 2;
  }
  return problem;
}

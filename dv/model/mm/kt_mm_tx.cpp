#include <algorithm>
#include <cstdint>
#include <limits>

#include "kt_mm_model.h"

namespace kt {

// CODES

SmdKind smd_decode(uint8_t smd, unsigned* frame_count) {
  unsigned count = 0;
  SmdKind kind = SmdKind::Error;
  if (smd == SMD_E) kind = SmdKind::E;
  if (smd == SMD_V) kind = SmdKind::V;
  if (smd == SMD_R) kind = SmdKind::R;
  for (unsigned index = 0; index < 4; ++index) {
    if (smd == SMD_S[index]) {
      kind = SmdKind::S;
      count = index;
    }
    if (smd == SMD_C[index]) {
      kind = SmdKind::C;
      count = index;
    }
  }
  if (frame_count) *frame_count = count;
  return kind;
}

int frag_count_decode(uint8_t code) {
  for (int index = 0; index < 4; ++index) {
    if (code == FRAG_COUNT[index]) return index;
  }
  return -1;
}

const char* to_string(SmdKind kind) {
  switch (kind) {
    case SmdKind::E: return "SMD-E";
    case SmdKind::S: return "SMD-S";
    case SmdKind::C: return "SMD-C";
    case SmdKind::V: return "SMD-V";
    case SmdKind::R: return "SMD-R";
    default: return "SMD?";
  }
}

// CUT RULE

bool cut_legal(unsigned first, unsigned length, unsigned add_frag_size, unsigned cut) {
  return cut >= first + min_fragment_data(add_frag_size) && cut + MIN_FRAGMENT_OCTETS - 4 <= length;
}

std::vector<unsigned> word_cut_points(unsigned first, unsigned length, unsigned add_frag_size) {
  std::vector<unsigned> points;
  unsigned minimum = first + min_fragment_data(add_frag_size);
  for (unsigned edge = first; edge <= length; edge = (edge / 8 + 1) * 8) {
    unsigned cut = std::max(edge, minimum);
    if (!cut_legal(first, length, add_frag_size, cut)) continue;
    if (points.empty() || points.back() != cut) points.push_back(cut);
  }
  return points;
}

// TRANSMITTER

namespace {

std::vector<uint8_t> with_fcs(const Frame& frame) {
  std::vector<uint8_t> wire = frame.octets;
  if (!frame.fcs_included) append_check(wire, crc32_of(frame.octets));
  return wire;
}

std::vector<uint8_t> start_header(uint8_t smd) {
  std::vector<uint8_t> header(8, PREAMBLE_OCTET);
  header[0] = XGMII_START;
  header[OCTET_SMD] = smd;
  return header;
}

}  // namespace

MmTransmitter::MmTransmitter() { reset(); }

void MmTransmitter::reset() {
  express_.clear();
  preemptable_.clear();
  verify_requests_ = 0;
  response_requests_ = 0;
  active_ = false;
  abort_pending_ = false;
  pmac_open_ = false;
  pmac_on_wire_ = false;
  pmac_frame_count_ = 0;
  pmac_frag_count_ = 0;
  next_start_ = octet_time_;
  any_sent_ = false;
  deficit_ = 0;
}

void MmTransmitter::abort_preemptable() {
  preemptable_.clear();
  if (pmac_on_wire_ && active_) abort_pending_ = true;
  pmac_open_ = false;
  pmac_on_wire_ = false;
}

void MmTransmitter::abort_express() {
  express_.clear();
  if (active_ && kind_ == MpacketKind::Express) abort_pending_ = true;
}

void MmTransmitter::set_preempt_active(bool active) { preempt_active_ = active; }
void MmTransmitter::set_add_frag_size(unsigned value) { add_frag_size_ = value & 3u; }
void MmTransmitter::set_hold(bool hold) { hold_ = hold; }
void MmTransmitter::set_link_fault(LinkFault fault) { link_fault_ = fault; }
void MmTransmitter::set_dic(bool enabled) { dic_ = enabled; }

void MmTransmitter::push_express(const Frame& frame) { express_.push_back({frame, with_fcs(frame)}); }

void MmTransmitter::push_preemptable(const Frame& frame) {
  preemptable_.push_back({frame, with_fcs(frame)});
}

// A request sets a pending flag, so requests before the mPacket goes out give one mPacket.
void MmTransmitter::request_verify() { verify_requests_ = 1; }
void MmTransmitter::request_response() { response_requests_ = 1; }

bool MmTransmitter::busy() const {
  return active_ || pmac_open_ || !express_.empty() || !preemptable_.empty() || verify_requests_ ||
         response_requests_;
}

size_t MmTransmitter::express_pending() const { return express_.size(); }

size_t MmTransmitter::preemptable_pending() const {
  return preemptable_.size() + ((pmac_open_ && !pmac_on_wire_) ? 1 : 0);
}

bool MmTransmitter::pmac_cut_open() const { return pmac_open_ && !pmac_on_wire_; }

uint64_t MmTransmitter::first_cut_octet() const {
  if (!active_ || !pmac_on_wire_ || !pmac_mpacket_format_ || mpackets_.empty()) {
    return std::numeric_limits<uint64_t>::max();
  }
  const MpacketInfo& info = mpackets_.back();
  unsigned minimum = min_fragment_data(fragment_add_frag_size_);
  if (info.first_octet + minimum + MIN_FRAGMENT_OCTETS > pmac_.wire.size()) {
    return std::numeric_limits<uint64_t>::max();
  }
  return info.start_octet + OCTET_DATA + minimum - 1;
}

bool MmTransmitter::express_ready(uint64_t time) const {
  return !express_.empty() && express_.front().frame.ready_octet <= time;
}

bool MmTransmitter::start_ready(uint64_t time) const {
  if (express_ready(time) || verify_requests_ || response_requests_) return true;
  if (hold_) return false;
  if (pmac_open_) return true;
  return !preemptable_.empty() && preemptable_.front().frame.ready_octet <= time;
}

void MmTransmitter::begin(uint64_t time) {
  MpacketInfo info;
  info.index = mpacket_count_++;
  info.start_octet = time;
  check_.clear();
  check_index_ = 0;
  header_index_ = 0;
  express_index_ = 0;
  final_ = true;

  if (express_ready(time)) {
    kind_ = MpacketKind::Express;
    express_frame_ = express_.front();
    express_.pop_front();
    header_ = start_header(SMD_E);
    info.frame_id = express_frame_.frame.id;
    info.data_octets = static_cast<unsigned>(express_frame_.wire.size() - 4);
  } else if (verify_requests_ || response_requests_) {
    bool verify = response_requests_ == 0;
    if (verify) {
      --verify_requests_;
    } else {
      --response_requests_;
    }
    kind_ = verify ? MpacketKind::Verify : MpacketKind::Response;
    express_frame_ = Queued{};
    express_frame_.frame.octets.assign(VERIFY_DATA_OCTETS, 0);
    express_frame_.wire = express_frame_.frame.octets;
    append_check(express_frame_.wire, crc32_of(express_frame_.frame.octets) ^ MCRC_XOR);
    header_ = start_header(verify ? SMD_V : SMD_R);
    info.data_octets = VERIFY_DATA_OCTETS;
  } else if (pmac_open_) {
    kind_ = MpacketKind::Continuation;
    header_ = start_header(PREAMBLE_OCTET);
    header_[OCTET_SMD_C] = SMD_C[(pmac_frame_count_ + 3) & 3];
    header_[OCTET_FRAG_COUNT] = FRAG_COUNT[pmac_frag_count_];
    info.frame_count = (pmac_frame_count_ + 3) & 3;
    info.frag_count = pmac_frag_count_;
    pmac_frag_count_ = (pmac_frag_count_ + 1) & 3;
    pmac_on_wire_ = true;
    fragment_sent_ = 0;
    ++pmac_fragments_;
    info.frame_id = pmac_.frame.id;
    info.pmac_frame = pmac_frames_started_ - 1;
    info.first_octet = pmac_offset_;
  } else {
    kind_ = MpacketKind::Start;
    pmac_ = preemptable_.front();
    preemptable_.pop_front();
    pmac_open_ = true;
    pmac_on_wire_ = true;
    pmac_mpacket_format_ = preempt_active_;
    pmac_offset_ = 0;
    pmac_crc_ = 0;
    pmac_fragments_ = 1;
    pmac_frag_count_ = 0;
    fragment_sent_ = 0;
    if (pmac_mpacket_format_) {
      header_ = start_header(SMD_S[pmac_frame_count_]);
      info.frame_count = pmac_frame_count_;
      pmac_frame_count_ = (pmac_frame_count_ + 1) & 3;
      info.pmac_frame = pmac_frames_started_++;
    } else {
      header_ = start_header(SMD_E);
    }
    info.frame_id = pmac_.frame.id;
  }
  info.kind = kind_;
  fragment_add_frag_size_ = add_frag_size_;

  if (any_sent_) gaps_.push_back(static_cast<unsigned>(time - last_check_octet_ - 1));
  active_ = true;
  phase_ = Phase::Header;
  mpackets_.push_back(info);
}

void MmTransmitter::finish_check(uint64_t time) {
  MpacketInfo& info = mpackets_.back();
  info.final = final_;
  last_check_octet_ = time;
  any_sent_ = true;

  // Deficit idle count keeps /S/ in lane 0 or 4 with an average gap of 12.
  uint64_t earliest = time + 1 + NOMINAL_IPG;
  unsigned remainder = static_cast<unsigned>(earliest & 3u);
  if (remainder == 0) {
    next_start_ = earliest;
  } else if (dic_ && deficit_ + remainder <= 3) {
    next_start_ = earliest - remainder;
    deficit_ += remainder;
  } else {
    next_start_ = earliest + (4 - remainder);
    deficit_ = deficit_ > 4 - remainder ? deficit_ - (4 - remainder) : 0;
  }
}

void MmTransmitter::octet(uint64_t time, XgmiiWord& word, unsigned lane) {
  if (!active_) {
    if (time >= next_start_ && (lane & 3u) == 0 && start_ready(time)) {
      begin(time);
    } else {
      word.set(lane, XGMII_IDLE, true);
      return;
    }
  }

  if (abort_pending_ && phase_ != Phase::Terminate) {
    abort_pending_ = false;
    word.set(lane, XGMII_ERROR, true);
    mpackets_.back().aborted = true;
    final_ = true;
    last_check_octet_ = time;
    any_sent_ = true;
    next_start_ = time + 1 + NOMINAL_IPG;
    phase_ = Phase::Terminate;
    return;
  }

  switch (phase_) {
    case Phase::Header:
      word.set(lane, header_[header_index_], header_index_ == 0);
      if (++header_index_ == header_.size()) {
        phase_ = Phase::Data;
        const Queued& source = kind_ == MpacketKind::Start || kind_ == MpacketKind::Continuation
                                   ? pmac_
                                   : express_frame_;
        size_t offset = kind_ == MpacketKind::Start || kind_ == MpacketKind::Continuation ? pmac_offset_ : 0;
        if (source.wire.size() <= offset + 4) {
          check_.assign(source.wire.begin() + static_cast<long>(offset), source.wire.end());
          while (check_.size() < 4) check_.push_back(0);
          phase_ = Phase::Check;
        }
      }
      return;

    case Phase::Data:
      if (kind_ == MpacketKind::Start || kind_ == MpacketKind::Continuation) {
        uint8_t value = pmac_.wire[pmac_offset_++];
        word.set(lane, value, false);
        pmac_crc_ = crc32_of(&value, 1, pmac_crc_);
        ++fragment_sent_;
        ++mpackets_.back().data_octets;
        size_t remaining = pmac_.wire.size() - pmac_offset_;
        if (remaining == 4) {
          check_.assign(pmac_.wire.end() - 4, pmac_.wire.end());
          final_ = true;
          phase_ = Phase::Check;
        } else if (pmac_mpacket_format_ && (hold_ || express_ready(time)) &&
                   fragment_sent_ >= min_fragment_data(fragment_add_frag_size_) &&
                   remaining >= MIN_FRAGMENT_OCTETS) {
          check_.clear();
          append_check(check_, pmac_crc_ ^ MCRC_XOR);
          final_ = false;
          phase_ = Phase::Check;
        }
      } else {
        word.set(lane, express_frame_.wire[express_index_++], false);
        if (express_frame_.wire.size() - express_index_ == 4) {
          check_.assign(express_frame_.wire.end() - 4, express_frame_.wire.end());
          phase_ = Phase::Check;
        }
      }
      return;

    case Phase::Check:
      word.set(lane, check_[check_index_], false);
      if (++check_index_ == 4) {
        finish_check(time);
        phase_ = Phase::Terminate;
      }
      return;

    case Phase::Terminate: {
      word.set(lane, XGMII_TERM, true);
      active_ = false;
      MpacketInfo& info = mpackets_.back();
      info.end_octet = time;
      info.ended = true;
      bool pmac = kind_ == MpacketKind::Start || kind_ == MpacketKind::Continuation;
      if (pmac) pmac_on_wire_ = false;
      if (info.aborted) {
        if (pmac) pmac_open_ = false;
        return;
      }
      if (pmac && final_) {
        pmac_open_ = false;
        frames_sent_.push_back({false, pmac_.frame.id, static_cast<unsigned>(pmac_.wire.size() - 4),
                                pmac_fragments_, pmac_mpacket_format_});
      } else if (kind_ == MpacketKind::Express) {
        frames_sent_.push_back({true, express_frame_.frame.id,
                                static_cast<unsigned>(express_frame_.wire.size() - 4), 1, false});
      }
      return;
    }
  }
}

XgmiiWord MmTransmitter::step() {
  XgmiiWord word;
  if (link_fault_ != LinkFault::None && !active_) {
    uint8_t code = link_fault_ == LinkFault::Local ? SEQ_LOCAL_FAULT : SEQ_REMOTE_FAULT;
    word.data = 0;
    word.ctrl = 0x11;
    word.set(0, XGMII_SEQ, true);
    word.set(3, code, false);
    word.set(4, XGMII_SEQ, true);
    word.set(7, code, false);
    octet_time_ += 8;
    return word;
  }
  for (unsigned lane = 0; lane < 8; ++lane) octet(octet_time_ + lane, word, lane);
  octet_time_ += 8;
  return word;
}

}  // namespace kt

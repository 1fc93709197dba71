#include <cstdint>
#include <string>

#include "kt_mm_model.h"

namespace kt {

namespace {

constexpr size_t MAX_RAW_OCTETS = 4096;  // jabber guard, far above any legal mPacket

}  // namespace

MmReceiver::MmReceiver() = default;

void MmReceiver::reset() {
  // An mPacket cut by the reset aborts the frame it carries. A reassembly that is open
  // between fragments is discarded.
  if (in_mpacket_ && raw_.size() >= OCTET_DATA) {
    // The start word has been decoded, so its SMD error or fragment is counted.
    unsigned frame_count = 0;
    bool continuation = smd_decode(raw_[OCTET_SMD_C], &frame_count) == SmdKind::C;
    SmdKind kind = continuation ? SmdKind::C : smd_decode(raw_[OCTET_SMD], &frame_count);
    if (!continuation && (raw_[OCTET_SMD_C] != PREAMBLE_OCTET || kind == SmdKind::C)) kind = SmdKind::Error;
    if (kind == SmdKind::C) {
      ++counters_.fragments;
      events_.push_back({RxEventKind::Fragment, word_count_, false, RxStatus::Good, 0});
    }
    if (kind == SmdKind::Error || (kind == SmdKind::C && !pmac_.open)) {
      ++counters_.smd_errors;
      events_.push_back({RxEventKind::SmdError, word_count_, false, RxStatus::Good, 0});
    }
    if (kind == SmdKind::E) {
      express_ = Context{};
      express_.open = true;
      express_.octets.assign(raw_.begin() + OCTET_DATA, raw_.end());
      express_.start_word = start_word_;
      end_frame(express_, true, RxStatus::Abort);
    } else if (kind == SmdKind::S) {
      if (pmac_.open) end_frame(pmac_, false, RxStatus::Assembly);
      pmac_ = Context{};
      pmac_.open = true;
      pmac_.start_word = start_word_;
      end_frame(pmac_, false, RxStatus::Abort);
    } else if (kind == SmdKind::C && pmac_.open) {
      int frag_count = frag_count_decode(raw_[OCTET_FRAG_COUNT]);
      bool continues = frame_count == pmac_.frame_count && frag_count == static_cast<int>(pmac_.next_frag_count);
      end_frame(pmac_, false, continues ? RxStatus::Abort : RxStatus::Assembly);
    }
  }
  if (pmac_.open) end_frame(pmac_, false, RxStatus::Assembly);
  in_mpacket_ = false;
  raw_.clear();
  shifted_ = false;
  pending_ = false;
  rule_pmac_open_ = false;
  rule_frame_count_known_ = false;
  seen_end_ = false;
  rule_deficit_ = 0;
}

void MmReceiver::check_transmit_rules(bool enabled, unsigned add_frag_size) {
  rules_ = enabled;
  rule_add_frag_size_ = add_frag_size;
}

void MmReceiver::violation(const std::string& text) {
  violations_.push_back("word " + std::to_string(word_count_) + ": " + text);
}

void MmReceiver::step(const XgmiiWord& word) {
  if (!lane_shift_) {
    word_in(word, 8);
    return;
  }
  bool start0 = word.is_ctrl(0) && word.octet(0) == XGMII_START;
  bool start4 = word.is_ctrl(4) && word.octet(4) == XGMII_START;
  unsigned lanes = 8;
  if (start0 && shifted_) {
    lanes = 4;
    shifted_ = false;
  }
  if (start4) shifted_ = true;
  if (pending_) word_in(pending_word_, lanes);
  pending_ = true;
  pending_word_ = word;
}

void MmReceiver::word_in(const XgmiiWord& word, unsigned lanes) {
  bool sequence = false;
  for (unsigned lane = 0; lane < 8; lane += 4) {
    if (word.is_ctrl(lane) && word.octet(lane) == XGMII_SEQ && !in_mpacket_) {
      uint8_t code = word.octet(lane + 3);
      link_fault_ = code == SEQ_LOCAL_FAULT    ? LinkFault::Local
                    : code == SEQ_REMOTE_FAULT ? LinkFault::Remote
                                               : link_fault_;
      sequence = true;
    }
  }
  if (!sequence && word.is_idle()) link_fault_ = LinkFault::None;
  if (!sequence) {
    for (unsigned lane = 0; lane < lanes; ++lane) octet_in(word.octet(lane), word.is_ctrl(lane), lane);
  }
  ++word_count_;
}

void MmReceiver::octet_in(uint8_t value, bool control, unsigned lane) {
  position_ = word_count_ * 8 + lane;
  bool start = control && value == XGMII_START && (lane == 0 || lane == 4);
  if (!in_mpacket_) {
    if (control && value == XGMII_START && !start && rules_) violation("/S/ in lane " + std::to_string(lane));
    if (start) mpacket_start(lane);
    return;
  }

  // The first control character ends the mPacket, with a code error unless it is /T/.
  // Octets after an /E/ are skipped up to the next start.
  if (control) {
    raw_error_char_ = value == XGMII_ERROR;
    mpacket_end(value == XGMII_TERM);
    if (start) mpacket_start(lane);
    return;
  }
  if (raw_.size() < MAX_RAW_OCTETS) raw_.push_back(value);
}

void MmReceiver::mpacket_start(unsigned lane) {
  uint64_t position = word_count_ * 8 + lane;
  if (seen_end_) {
    unsigned gap = static_cast<unsigned>(position - last_end_octet_);
    gaps_.push_back(gap);
    if (rules_) {
      if (gap < NOMINAL_IPG) {
        rule_deficit_ += static_cast<int>(NOMINAL_IPG - gap);
        if (rule_deficit_ > 3) {
          violation("gap of " + std::to_string(gap) + " octets takes the idle deficit to " +
                    std::to_string(rule_deficit_));
        }
      } else {
        rule_deficit_ -= static_cast<int>(gap - NOMINAL_IPG);
        if (rule_deficit_ < 0) rule_deficit_ = 0;
      }
    }
  }
  in_mpacket_ = true;
  raw_.assign(1, XGMII_START);
  raw_error_char_ = false;
  start_lane_ = lane;
  start_word_ = word_count_;
}

void MmReceiver::end_frame(Context& context, bool express, RxStatus status) {
  RxFrame frame;
  frame.express = express;
  frame.status = status;
  frame.fragments = context.fragments;
  frame.start_word = context.start_word;
  frame.end_word = word_count_;
  size_t stored = context.octets.size() >= 4 ? context.octets.size() - 4 : 0;
  frame.octets.assign(context.octets.begin(), context.octets.begin() + static_cast<long>(stored));
  frames_.push_back(frame);

  RxEvent event;
  event.kind = RxEventKind::FrameEnd;
  event.word = word_count_;
  event.express = express;
  event.status = status;
  event.octets = static_cast<unsigned>(stored);
  events_.push_back(event);

  if (express) {
    ++counters_.express_frames;
    if (status == RxStatus::Good) ++counters_.express_good;
  } else {
    ++counters_.pmac_frames;
    if (status == RxStatus::Good) ++counters_.pmac_good;
    if (status == RxStatus::Assembly) {
      ++counters_.assembly_errors;
      events_.push_back({RxEventKind::AssemblyError, word_count_, false, status, 0});
    }
    if (status == RxStatus::Good && context.fragments > 1) {
      ++counters_.assembly_ok;
      events_.push_back({RxEventKind::AssemblyOk, word_count_, false, status, 0});
    }
  }
  context = Context{};
  if (!express) pmac_open_ = false;
}

void MmReceiver::mpacket_end(bool terminated) {
  in_mpacket_ = false;

  MpacketRecord record;
  record.index = records_.size();
  record.start_word = start_word_;
  record.end_word = word_count_;
  record.start_lane = start_lane_;
  record.start_position = start_word_ * 8 + start_lane_;
  record.end_position = position_;
  record.terminated = terminated;
  record.has_error_char = raw_error_char_;

  // /T/ position for the gap that follows
  last_end_octet_ = position_;
  seen_end_ = true;

  // Start word. A control character in octets 1 to 7 ends the mPacket inside it, which
  // is an SMD error.
  unsigned frame_count = 0;
  SmdKind kind = SmdKind::Error;
  if (raw_.size() < OCTET_DATA) {
    kind = SmdKind::Error;
  } else if (smd_decode(raw_[OCTET_SMD_C], &frame_count) == SmdKind::C) {
    kind = SmdKind::C;
    record.frag_count = frag_count_decode(raw_[OCTET_FRAG_COUNT]);
  } else if (raw_[OCTET_SMD_C] == PREAMBLE_OCTET) {
    kind = smd_decode(raw_[OCTET_SMD], &frame_count);
    if (kind == SmdKind::C) kind = SmdKind::Error;
  } else {
    // Neither a continuation nor a preamble before octet 7. Decoding octet 7 anyway would
    // take a corrupted SMD-C's fragment count for SMD-S, since the codes are the same.
    kind = SmdKind::Error;
  }
  record.smd = kind;
  record.frame_count = frame_count;

  std::vector<uint8_t> data;
  if (raw_.size() > OCTET_DATA) data.assign(raw_.begin() + OCTET_DATA, raw_.end());
  bool bad_char = !terminated;
  record.data_octets = data.size() >= 4 ? static_cast<unsigned>(data.size() - 4) : 0;

  // check sequence over this mPacket, and over the frame for a continuation
  bool ends_fcs = false;
  bool ends_mcrc = false;
  uint32_t frame_crc = 0;
  if (data.size() >= 4) {
    size_t body = data.size() - 4;
    uint32_t check = read_check(&data[body]);
    uint32_t start = 0;
    if (kind == SmdKind::C && pmac_.open) start = pmac_.crc;
    frame_crc = crc32_of(data.data(), body, start);
    ends_fcs = check == frame_crc;
    ends_mcrc = check == (frame_crc ^ MCRC_XOR);
  }
  record.ends_fcs = ends_fcs;
  record.ends_mcrc = ends_mcrc;
  records_.push_back(record);

  // transmit rules on the received stream
  if (rules_) {
    unsigned preamble_end = kind == SmdKind::C ? OCTET_SMD_C : OCTET_SMD;
    for (unsigned index = 1; index < preamble_end; ++index) {
      if (raw_[index] != PREAMBLE_OCTET) violation("preamble octet " + std::to_string(index));
    }
    if (!terminated || raw_error_char_) violation("mPacket ended without /T/ or holds /E/");
    unsigned size = static_cast<unsigned>(data.size());
    switch (kind) {
      case SmdKind::Error: violation("unknown SMD"); break;
      case SmdKind::E:
        if (!ends_fcs) violation(ends_mcrc ? "express mPacket cut (ends with an MCRC)" : "bad FCS");
        if (size < MIN_FRAME_OCTETS || size > MAX_FRAME_OCTETS) {
          violation("express frame of " + std::to_string(size) + " octets");
        }
        break;
      case SmdKind::V:
      case SmdKind::R: {
        bool zeros = size == VERIFY_DATA_OCTETS + 4;
        for (unsigned index = 0; zeros && index < VERIFY_DATA_OCTETS; ++index) zeros = data[index] == 0;
        if (!zeros || !ends_mcrc) violation("malformed verify or response mPacket");
        break;
      }
      case SmdKind::S:
        if (rule_pmac_open_) violation("SMD-S while a frame is cut");
        if (rule_frame_count_known_ && frame_count != ((rule_frame_count_ + 1) & 3u)) {
          violation("frame count " + std::to_string(frame_count) + " after " +
                    std::to_string(rule_frame_count_));
        }
        rule_frame_count_ = frame_count;
        rule_frame_count_known_ = true;
        rule_frag_count_ = 0;
        break;
      case SmdKind::C:
        if (!rule_pmac_open_) violation("SMD-C with no cut frame");
        if (frame_count != rule_frame_count_) violation("SMD-C frame count");
        if (record.frag_count != static_cast<int>(rule_frag_count_)) {
          violation("fragment count " + std::to_string(record.frag_count) + ", expected " +
                    std::to_string(rule_frag_count_));
        }
        rule_frag_count_ = (rule_frag_count_ + 1) & 3u;
        break;
    }
    if (kind == SmdKind::S || kind == SmdKind::C) {
      if (!ends_fcs && !ends_mcrc) violation("bad FCS or MCRC on a preemptable mPacket");
      if (ends_mcrc && record.data_octets < min_fragment_data(rule_add_frag_size_)) {
        violation("non-final fragment of " + std::to_string(record.data_octets) + " data octets");
      }
      if (ends_fcs && kind == SmdKind::C && size < MIN_FRAGMENT_OCTETS) {
        violation("final fragment of " + std::to_string(size) + " octets");
      }
      rule_pmac_open_ = ends_mcrc;
    }
  }

  // RECEIVE PROCESSING
  switch (kind) {
    case SmdKind::Error:
      ++counters_.smd_errors;
      events_.push_back({RxEventKind::SmdError, word_count_, false, RxStatus::Good, 0});
      return;

    case SmdKind::V:
    case SmdKind::R: {
      bool good = terminated && !bad_char && data.size() == VERIFY_DATA_OCTETS + 4 && ends_mcrc;
      for (unsigned index = 0; good && index < VERIFY_DATA_OCTETS; ++index) good = data[index] == 0;
      if (good) {
        if (kind == SmdKind::V) {
          ++counters_.verify;
          events_.push_back({RxEventKind::Verify, word_count_, false, RxStatus::Good, 0});
        } else {
          ++counters_.response;
          events_.push_back({RxEventKind::Response, word_count_, false, RxStatus::Good, 0});
        }
      }
      return;
    }

    case SmdKind::E: {
      express_ = Context{};
      express_.open = true;
      express_.octets = data;
      express_.fragments = 1;
      express_.start_word = start_word_;
      RxStatus status = RxStatus::Good;
      if (data.size() > MAX_FRAME_OCTETS) {
        status = RxStatus::Oversize;
      } else if (bad_char) {
        status = RxStatus::Code;
      } else if (data.size() < MIN_FRAME_OCTETS) {
        status = RxStatus::Runt;
      } else if (!ends_fcs) {
        status = RxStatus::Fcs;
      }
      end_frame(express_, true, status);
      return;
    }

    case SmdKind::S: {
      if (pmac_.open) end_frame(pmac_, false, RxStatus::Assembly);
      pmac_ = Context{};
      pmac_.open = true;
      pmac_open_ = true;
      pmac_.frame_count = frame_count;
      pmac_.next_frag_count = 0;
      pmac_.fragments = 1;
      pmac_.start_word = start_word_;
      break;
    }

    case SmdKind::C: {
      // Every SMD-C mPacket counts as a fragment received, whether or not a frame is open.
      ++counters_.fragments;
      events_.push_back({RxEventKind::Fragment, word_count_, false, RxStatus::Good, 0});
      if (!pmac_.open) {
        ++counters_.smd_errors;
        events_.push_back({RxEventKind::SmdError, word_count_, false, RxStatus::Good, 0});
        return;
      }
      if (record.frag_count < 0 || frame_count != pmac_.frame_count ||
          static_cast<unsigned>(record.frag_count) != pmac_.next_frag_count) {
        end_frame(pmac_, false, RxStatus::Assembly);
        return;
      }
      ++pmac_.fragments;
      pmac_.next_frag_count = (pmac_.next_frag_count + 1) & 3u;
      break;
    }
  }

  // pMAC data of an SMD-S or an accepted SMD-C. The first error seen decides: oversize
  // as the frame passes 1,518 stored octets, then a code error, then the fragment rules.
  size_t body = data.size() >= 4 ? data.size() - 4 : 0;
  size_t stored = pmac_.octets.size() + body;
  if (stored > MAX_FRAME_OCTETS - 4) {
    pmac_.octets.insert(pmac_.octets.end(), data.begin(), data.end());
    end_frame(pmac_, false, RxStatus::Oversize);
    return;
  }
  if (bad_char) {
    pmac_.octets.insert(pmac_.octets.end(), data.begin(), data.end());
    end_frame(pmac_, false, RxStatus::Code);
    return;
  }
  if (ends_mcrc) {
    pmac_.octets.insert(pmac_.octets.end(), data.begin(), data.begin() + static_cast<long>(body));
    pmac_.crc = frame_crc;
    if (data.size() < MIN_FRAGMENT_OCTETS) end_frame(pmac_, false, RxStatus::Assembly);
    return;
  }
  pmac_.octets.insert(pmac_.octets.end(), data.begin(), data.end());
  RxStatus status = RxStatus::Good;
  if (!ends_fcs) {
    status = RxStatus::Assembly;
  } else if (stored < MIN_FRAME_OCTETS - 4) {
    status = RxStatus::Runt;
  }
  end_frame(pmac_, false, status);
}

}  // namespace kt

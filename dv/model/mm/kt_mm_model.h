#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "kt_crc.h"
#include "kt_frame.h"
#include "kt_xgmii.h"

namespace kt {

// IEEE 802.3br CODES
constexpr uint8_t SMD_E = 0xD5;
constexpr uint8_t SMD_V = 0x07;
constexpr uint8_t SMD_R = 0x19;
constexpr uint8_t SMD_S[4] = {0xE6, 0x4C, 0x7F, 0xB3};
constexpr uint8_t SMD_C[4] = {0x61, 0x52, 0x9E, 0x2A};
constexpr uint8_t FRAG_COUNT[4] = {0xE6, 0x4C, 0x7F, 0xB3};

constexpr unsigned VERIFY_DATA_OCTETS = 60;
constexpr unsigned MIN_FRAGMENT_OCTETS = 64;  // data plus MCRC or FCS
constexpr unsigned NOMINAL_IPG = 12;          // octets from the last check octet to /S/, /T/ included

// Octet offsets inside an mPacket, /S/ at 0. A continuation has one preamble octet less.
constexpr unsigned OCTET_SMD = 7;
constexpr unsigned OCTET_SMD_C = 6;
constexpr unsigned OCTET_FRAG_COUNT = 7;
constexpr unsigned OCTET_DATA = 8;

enum class SmdKind : uint8_t { E, S, C, V, R, Error };

SmdKind smd_decode(uint8_t smd, unsigned* frame_count);
int frag_count_decode(uint8_t code);  // -1 when the code is none of the four
const char* to_string(SmdKind kind);

// Data octets a non-final fragment must carry before it can be cut.
inline unsigned min_fragment_data(unsigned add_frag_size) { return 60 + 64 * add_frag_size; }

// A boundary cut (the fragment carries frame octets first to cut - 1) is legal when the
// fragment has its minimum and at least 64 octets of the frame remain with the FCS.
// length is the frame after padding, FCS excluded.
bool cut_legal(unsigned first, unsigned length, unsigned add_frag_size, unsigned cut);

// Boundaries a transmitter can take when it issues the frame in 8-octet words aligned to
// the frame start and cuts at the first legal boundary at or after the fragment minimum
// and the first octet not yet issued. In order, one for each word it may be issuing.
std::vector<unsigned> word_cut_points(unsigned first, unsigned length, unsigned add_frag_size);

// TRANSMIT

enum class MpacketKind : uint8_t { Express, Start, Continuation, Verify, Response };

// One mPacket as the transmitter sent it.
struct MpacketInfo {
  uint64_t index = 0;  // mPackets since construction, from 0
  MpacketKind kind = MpacketKind::Express;
  unsigned frame_count = 0;   // Start and Continuation
  unsigned frag_count = 0;    // Continuation
  uint64_t frame_id = 0;      // Frame::id
  uint64_t pmac_frame = 0;    // Start and Continuation: pMAC frames started with SMD-S, from 0
  unsigned first_octet = 0;   // offset in the frame of its first data octet
  unsigned data_octets = 0;   // frame octets carried, check octets excluded
  bool final = true;          // ends with the FCS
  uint64_t start_octet = 0;   // octet time of /S/
  uint64_t end_octet = 0;     // octet time of /T/, valid once the mPacket has ended
  bool ended = false;
  bool aborted = false;       // ended with /E/ by an abort
};

// Frame-level transmit event, one per frame that finished on the wire.
struct TxFrameRecord {
  bool express = false;
  uint64_t frame_id = 0;
  unsigned stored_octets = 0;  // FCS excluded
  unsigned fragments = 1;      // mPackets that carried it
  bool mpacket_format = false; // started with SMD-S
};

// eMAC and pMAC framing onto XGMII, one 64-bit word per step. Frames are sent in the
// order given per MAC. Express frames go first between mPackets, then response, then
// verify, then the pMAC (a cut frame resumes before a new one starts).
class MmTransmitter {
 public:
  MmTransmitter();

  // Drops everything queued or in progress. An open mPacket is not terminated; the next
  // word is idle, as after a transmit domain reset.
  void reset();
  // Ends an open mPacket with /E/ and forgets the frame in progress and a cut frame.
  void abort_preemptable();
  void abort_express();

  void set_preempt_active(bool active);      // sampled at each pMAC frame start
  void set_add_frag_size(unsigned value);    // 0 to 3, sampled at each mPacket start
  void set_hold(bool hold);                  // MM_CTL HOLD while true, RELEASE while false
  void set_link_fault(LinkFault fault);      // sequence ordered sets instead of idle
  void set_dic(bool enabled);                // off: every gap is rounded up to lane 0 or 4

  void push_express(const Frame& frame);
  void push_preemptable(const Frame& frame);
  void request_verify();
  void request_response();

  XgmiiWord step();

  uint64_t octet_time() const { return octet_time_; }  // 8 per step
  bool busy() const;                                   // something queued or on the wire
  size_t express_pending() const;
  size_t preemptable_pending() const;                  // a cut frame counts
  bool pmac_cut_open() const;                          // a frame waits for its continuation

  // Octet time of the first octet after which the open pMAC fragment may be cut, or
  // UINT64_MAX when there is none. An express frame whose ready_octet equals it cuts the
  // fragment at exactly its minimum.
  uint64_t first_cut_octet() const;

  const std::vector<MpacketInfo>& mpackets() const { return mpackets_; }
  const std::vector<TxFrameRecord>& frames_sent() const { return frames_sent_; }
  const std::vector<unsigned>& gaps() const { return gaps_; }  // IPG of each gap, /T/ included

 private:
  struct Queued {
    Frame frame;
    std::vector<uint8_t> wire;  // octets with FCS
  };
  enum class Phase : uint8_t { Header, Data, Check, Terminate };

  void octet(uint64_t time, XgmiiWord& word, unsigned lane);
  bool express_ready(uint64_t time) const;
  bool start_ready(uint64_t time) const;
  void begin(uint64_t time);
  void finish_check(uint64_t time);

  // configuration
  bool preempt_active_ = false;
  unsigned add_frag_size_ = 0;
  unsigned fragment_add_frag_size_ = 0;  // as the mPacket on the wire started
  bool hold_ = false;
  LinkFault link_fault_ = LinkFault::None;
  bool dic_ = true;

  // queues
  std::deque<Queued> express_;
  std::deque<Queued> preemptable_;
  unsigned verify_requests_ = 0;
  unsigned response_requests_ = 0;

  // mPacket on the wire
  bool active_ = false;
  Phase phase_ = Phase::Header;
  MpacketKind kind_ = MpacketKind::Express;
  std::vector<uint8_t> header_;  // /S/ first
  unsigned header_index_ = 0;
  Queued express_frame_;         // express frame or verify data on the wire
  unsigned express_index_ = 0;
  std::vector<uint8_t> check_;
  unsigned check_index_ = 0;
  bool final_ = true;
  bool abort_pending_ = false;

  // pMAC frame, on the wire or cut
  bool pmac_open_ = false;
  bool pmac_on_wire_ = false;
  Queued pmac_;
  bool pmac_mpacket_format_ = false;
  unsigned pmac_offset_ = 0;      // frame octets sent so far
  unsigned pmac_frame_count_ = 0; // of the next SMD-S
  unsigned pmac_frag_count_ = 0;  // of the next SMD-C
  unsigned pmac_fragments_ = 0;
  unsigned fragment_sent_ = 0;    // data octets of the open fragment
  uint32_t pmac_crc_ = 0;
  uint64_t pmac_frames_started_ = 0;

  // gaps
  uint64_t next_start_ = 0;       // earliest octet time of the next /S/
  uint64_t last_check_octet_ = 0;
  bool any_sent_ = false;
  unsigned deficit_ = 0;

  uint64_t mpacket_count_ = 0;
  uint64_t octet_time_ = 0;

  std::vector<MpacketInfo> mpackets_;
  std::vector<TxFrameRecord> frames_sent_;
  std::vector<unsigned> gaps_;
};

// RECEIVE

// A frame leaving one of the two receive contexts. Octets exclude the FCS. For a frame
// that is not good they are the octets delivered before the error.
struct RxFrame {
  bool express = false;
  std::vector<uint8_t> octets;
  RxStatus status = RxStatus::Good;
  unsigned fragments = 1;  // mPackets that carried it
  uint64_t start_word = 0;
  uint64_t end_word = 0;
};

enum class RxEventKind : uint8_t {
  FrameEnd,
  SmdError,
  AssemblyOk,
  AssemblyError,
  Fragment,
  Verify,
  Response,
};

// Mirrors the pulses of kt_pkg::rx_events_t.
struct RxEvent {
  RxEventKind kind = RxEventKind::FrameEnd;
  uint64_t word = 0;
  bool express = false;               // FrameEnd
  RxStatus status = RxStatus::Good;   // FrameEnd
  unsigned octets = 0;                // FrameEnd: stored octets, FCS excluded
};

// The MAC Merge counters of IEEE 802.3br clause 30 and the frame counts behind them.
struct MmCounters {
  uint64_t assembly_errors = 0;
  uint64_t smd_errors = 0;
  uint64_t assembly_ok = 0;
  uint64_t fragments = 0;  // SMD-C mPackets received
  uint64_t verify = 0;
  uint64_t response = 0;
  uint64_t express_frames = 0;
  uint64_t pmac_frames = 0;
  uint64_t express_good = 0;
  uint64_t pmac_good = 0;
};

// What a received mPacket looked like, before any decision on it.
struct MpacketRecord {
  uint64_t index = 0;
  SmdKind smd = SmdKind::Error;
  unsigned frame_count = 0;
  int frag_count = -1;
  unsigned data_octets = 0;   // between the SMD (or fragment count) and the check octets
  bool ends_fcs = false;      // last four octets are the FCS of the frame
  bool ends_mcrc = false;
  bool has_error_char = false;
  bool terminated = false;    // ended with /T/
  uint64_t start_word = 0;
  uint64_t end_word = 0;
  unsigned start_lane = 0;
  uint64_t start_position = 0;  // octet position of /S/ (8 per word)
  uint64_t end_position = 0;    // octet position of the character that ended it
};

// Express filter and pMAC reassembly, one XGMII word per step. The two contexts are
// independent, so an express frame between two fragments does not disturb the pMAC frame.
class MmReceiver {
 public:
  MmReceiver();

  // Receive reset: a frame whose mPacket is in progress ends with RxStatus::Abort, and a
  // pMAC frame open between fragments with RxStatus::Assembly.
  void reset();

  void step(const XgmiiWord& word);

  // Output
  std::deque<RxFrame>& frames() { return frames_; }
  std::vector<RxEvent>& events() { return events_; }
  const MmCounters& counters() const { return counters_; }
  const std::vector<MpacketRecord>& mpackets() const { return records_; }
  LinkFault link_fault() const { return link_fault_; }
  uint64_t word_count() const { return word_count_; }
  bool pmac_open() const { return pmac_open_; }
  bool in_mpacket() const { return in_mpacket_; }

  // Optional checks of the transmit rules on the received stream: express frames never
  // cut, every non-final fragment at least the minimum for add_frag_size, a final
  // fragment of at least 64 octets, counts in sequence, preamble, /S/ lane, IPG at least
  // 9 and the deficit idle count. A violation is logged and does not change the frames.
  void check_transmit_rules(bool enabled, unsigned add_frag_size);
  void set_add_frag_size(unsigned add_frag_size) { rule_add_frag_size_ = add_frag_size; }
  const std::vector<std::string>& violations() const { return violations_; }

  // Receive front end that aligns a lane-4 start to lane 0 (receive MAC Merge, "Receive
  // front end"): a lane-0 start after a lane-4 start drops lanes 4 to 7 of the word before
  // it, which hold only idle when the gap is 5 octets or more. Words are taken one word
  // late while this is on. Off by default.
  void set_lane_shift(bool enabled) { lane_shift_ = enabled; }
  const std::vector<unsigned>& gaps() const { return gaps_; }

 private:
  struct Context {
    bool open = false;
    std::vector<uint8_t> octets;  // with FCS
    uint32_t crc = 0;
    RxStatus error = RxStatus::Good;
    unsigned fragments = 0;
    unsigned frame_count = 0;
    unsigned next_frag_count = 0;
    uint64_t start_word = 0;
  };

  void word_in(const XgmiiWord& word, unsigned lanes);
  void octet_in(uint8_t value, bool control, unsigned lane);
  void mpacket_start(unsigned lane);
  void mpacket_end(bool terminated);
  void end_frame(Context& context, bool express, RxStatus status);
  void violation(const std::string& text);

  Context express_;
  Context pmac_;
  bool pmac_open_ = false;

  // mPacket being received
  bool in_mpacket_ = false;
  std::vector<uint8_t> raw_;  // /S/ at 0, then the octets up to /T/
  bool raw_error_char_ = false;
  uint64_t position_ = 0;     // octet position of the character being taken
  unsigned start_lane_ = 0;
  uint64_t start_word_ = 0;

  std::deque<RxFrame> frames_;
  std::vector<RxEvent> events_;
  MmCounters counters_;
  std::vector<MpacketRecord> records_;
  LinkFault link_fault_ = LinkFault::None;
  uint64_t word_count_ = 0;

  bool lane_shift_ = false;
  bool shifted_ = false;
  bool pending_ = false;
  XgmiiWord pending_word_;

  bool rules_ = false;
  unsigned rule_add_frag_size_ = 0;
  bool rule_pmac_open_ = false;
  unsigned rule_frame_count_ = 0;
  bool rule_frame_count_known_ = false;
  unsigned rule_frag_count_ = 0;
  unsigned rule_last_fragment_data_ = 0;
  uint64_t last_end_octet_ = 0;
  bool seen_end_ = false;
  int rule_deficit_ = 0;
  std::vector<std::string> violations_;
  std::vector<unsigned> gaps_;
};

// FAULTS AND THE REPEATER

struct MmFault {
  enum class Kind : uint8_t {
    FlipBits,               // XOR mask into a data octet of one mPacket
    DropMpackets,           // drop count mPackets in a row (1 to 3), starting at mpacket
    DropFinalAndNextStart,  // drop the final fragment of pMAC frame pmac_frame and the next SMD-S mPacket
    Truncate,               // /T/ replaces the octet, the rest of the mPacket becomes idle
    InsertError,            // /E/ replaces the octet
    DropFragments,          // drop count preemptable mPackets in a row, starting at the mpacket-th SMD-S or SMD-C
  };
  Kind kind = Kind::FlipBits;
  uint64_t mpacket = 0;    // mPacket index on the link, from 0 (DropFragments: preemptable ones only)
  unsigned count = 1;
  int octet = 0;           // from /S/ (0); negative counts back from /T/ (-1 is the last check octet)
  uint8_t mask = 0x01;
  uint64_t pmac_frame = 0; // SMD-S mPackets seen on the link, from 0
};

// A store-and-forward stage between a transmitter and a receiver. Every word comes out
// delay_words later, with the faults applied. In repeater mode it forwards express frames
// and everything else but drops SMD-S and SMD-C mPackets, and, like a repeater that
// checks frames, verify and response mPackets (they look like runts with a bad FCS).
class MmLink {
 public:
  explicit MmLink(unsigned delay_words = 208);

  void reset();
  void add_fault(const MmFault& fault);
  void set_repeater(bool enabled) { repeater_ = enabled; }

  XgmiiWord step(const XgmiiWord& in);

  uint64_t faults_applied() const { return faults_applied_; }
  uint64_t mpackets_seen() const { return mpackets_seen_; }
  uint64_t mpackets_dropped() const { return mpackets_dropped_; }

 private:
  void close_mpacket(uint64_t end_position);
  void blank(uint64_t from_position, uint64_t to_position);
  void set_octet(uint64_t position, uint8_t value, bool control);
  XgmiiWord* word_at(uint64_t position);

  unsigned delay_;
  std::deque<XgmiiWord> line_;
  uint64_t base_word_ = 0;  // input word number of line_.front()
  uint64_t in_word_ = 0;
  std::vector<MmFault> faults_;
  bool repeater_ = false;
  bool in_mpacket_ = false;
  uint64_t start_position_ = 0;
  std::vector<uint8_t> raw_;
  uint32_t pmac_crc_ = 0;
  uint64_t mpackets_seen_ = 0;
  uint64_t fragments_seen_ = 0;  // SMD-S and SMD-C mPackets
  uint64_t pmac_frames_seen_ = 0;
  bool drop_next_start_ = false;
  uint64_t faults_applied_ = 0;
  uint64_t mpackets_dropped_ = 0;
};

// LINK PARTNER

enum class VerifyState : uint8_t { Disabled, Verifying, Succeeded, Failed };

// A link partner's MAC Merge: a transmitter, a receiver, the answer to verify, and an
// optional verification of its own (verify every verify_time words, attempt limit).
// With no verification the partner's preemption follows set_preempt_active alone.
class MmPartner {
 public:
  MmTransmitter tx;
  MmReceiver rx;

  void reset();
  void set_answer_verify(bool enabled) { answer_verify_ = enabled; }
  void start_verification(uint64_t verify_time_words, unsigned attempt_limit = 3);
  void stop_verification();
  VerifyState verify_state() const { return verify_state_; }

  XgmiiWord tx_step();                     // transmit clock of the partner
  void rx_step(const XgmiiWord& word);     // receive clock of the partner

 private:
  bool answer_verify_ = true;
  VerifyState verify_state_ = VerifyState::Disabled;
  uint64_t verify_time_ = 0;
  uint64_t verify_timer_ = 0;
  unsigned attempts_ = 0;
  unsigned attempt_limit_ = 3;
  size_t events_seen_ = 0;
};

}  // namespace kt

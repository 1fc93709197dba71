#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkt_switch.h"
#include "kt_axi.h"
#include "kt_mm_model.h"
#include "kt_pcap.h"
#include "kt_ptp.h"
#include "kt_sim.h"
#include "kt_switch_model.h"

namespace kt {

constexpr uint64_t CORE_PERIOD_PS = 2778;
constexpr uint64_t XGMII_PERIOD_PS = 6400;
constexpr uint64_t OCTET_PS = 800;
constexpr uint32_t ID_TAG = 0xA5000000u;  // high octet of every frame number
constexpr unsigned LINK_DELAY_WORDS = 208;  // store-and-forward delay of a fault link
constexpr uint64_t LOCK_TIME_NS = 40000;     // local time locked again after a reset or step
constexpr double STAMP_LIMIT_NS = 0.8;

struct Options {
  unsigned num_ports = 6;
  unsigned num_cells = 16384;
  unsigned num_streams = MAX_STREAMS;
  uint32_t seed = 1;
  std::string cases_dir = "dv/tests/cases";
  std::string out_dir = ".";
  bool verbose = false;
  std::string sizes_file;  // line-rate sizes instead of the stride in the cases
  unsigned schedule_cycles = 0;  // schedule cycles of the gate target, 0 for its own count
};

// Expected MAC counters of one port. The receive side follows the shadow receiver, and
// the transmit side the frames the scoreboard matched, by the queue marking of their class.
struct MacTally {
  uint64_t rx_frames[2] = {};   // pMAC, express
  uint64_t rx_octets[2] = {};
  uint64_t rx_status[7] = {};   // frames by RxStatus
  uint64_t tx_frames[2] = {};   // pMAC, eMAC
  uint64_t tx_octets[2] = {};
  uint64_t rx_uncertain = 0;    // good frames received while input_uncertain was set
};

// A reset held or released for a number of cycles of its own clock
struct ResetStep {
  bool asserted = true;
  unsigned cycles = 8;
};

// One Ethernet port of the switch and the link partner on its far side.
struct PortSide {
  MmPartner partner;
  std::unique_ptr<MmLink> in_link;   // partner to switch, when faults or a repeater are on
  std::unique_ptr<MmLink> out_link;  // switch to partner
  MmReceiver shadow;                 // the switch's receive MAC Merge, per the model
  MmReceiver pins;                   // what the switch transmits, before any link

  size_t tx_clock = 0;
  size_t rx_clock = 0;

  // pin words and their times
  std::vector<uint64_t> in_word_ps;   // word index at the receive pins -> sampling edge
  std::vector<uint64_t> out_word_ps;  // word index at the transmit pins -> launch edge
  uint64_t partner_tx_steps = 0;      // partner transmitter steps since its reset
  uint64_t partner_rx_steps = 0;

  // resets, driven at the next edge of their own clock
  bool rx_reset = true;
  bool tx_reset = true;
  unsigned tx_reset_cycles = 0;
  bool tx_was_reset = false;
  std::deque<ResetStep> rx_plan;  // cycle-exact resets, ahead of rx_reset and tx_reset
  std::deque<ResetStep> tx_plan;
  std::function<void()> on_rx_release;  // run as the receive reset ends, before its first word
  std::function<void()> on_tx_release;
  unsigned rx_resets = 0;
  unsigned tx_resets = 0;

  // words driven instead of the partner's while the partner is idle
  std::deque<XgmiiWord> raw_in;
  std::vector<std::pair<uint8_t, bool>> raw_partial;
  bool raw_ended = false;
  bool raw_first = false;  // raw words go out even in the middle of a partner frame

  bool input_uncertain = false;  // frames received now may be dropped by the switch
  bool output_abort_allowed = false;  // transmit reset: the frame on the wire may be cut
  uint64_t aborted_out = 0;

  size_t tx_records_seen = 0;
  // stamps of this domain may be flagged UNCERTAIN up to these times, fs
  uint64_t rx_unlocked_until_fs = 0;
  uint64_t tx_unlocked_until_fs = 0;
  std::vector<uint64_t> out_word_fs;  // word index at the transmit pins -> launch edge, fs
  PcapWriter pcap;
  uint64_t frames_out = 0;
  uint64_t express_out = 0;
  uint64_t fragments_out = 0;
  MacTally tally;
};

// Where the SMD of a frame's first mPacket crossed the pins
struct SmdRecord {
  unsigned port = 0;
  uint64_t edge_fs = 0;  // XGMII edge of the word that carries the SMD
  unsigned lane = 0;     // of the SMD
  unsigned start_lane = 0;  // of /S/
  bool express = true;
};

// One stamp checked against the model
struct StampCheck {
  uint64_t id = 0;
  unsigned port = 0;
  bool transmit = false;
  bool express = true;
  unsigned start_lane = 0;
  uint64_t smd_fs = 0;
  uint64_t expected = 0;
  uint64_t stamp = 0;
  double error_ns = 0;
  bool flagged = false;
};

struct StampStats {
  uint64_t checked = 0;      // stamps compared with the model
  uint64_t flagged = 0;      // UNCERTAIN, inside a window that allows it
  double worst_ns = 0;       // largest error of an unflagged stamp
  uint64_t lanes[2][2] = {};  // [express][/S/ in lane 4]
  void add(const StampStats& other);
};

struct LatencyRecord {
  uint64_t id = 0;
  unsigned in_port = 0;
  unsigned out_port = 0;
  uint64_t in_ps = 0;
  uint64_t out_ps = 0;
};

// A frame matched at an egress port, placed on the transmit pins
struct EgressRecord {
  uint64_t id = 0;
  unsigned port = 0;
  unsigned src_port = 0;
  uint8_t tclass = 0;
  bool express = true;    // SMD-E at the pins
  unsigned octets = 0;    // stored, FCS excluded
  unsigned fragments = 1;
  uint64_t start_fs = 0;  // /S/ of its first mPacket
  uint64_t end_fs = 0;    // /T/ of its last mPacket
};

// Gate states and scheduled HOLD of one port as a core edge left them, kept at each change
struct SchedSample {
  uint64_t edge = 0;
  uint8_t gates = 0xFF;
  bool hold = false;
};

// An mPacket on the transmit pins with the launch times of its /S/ and of the character
// that ended it
struct PinMpacketTimes {
  SmdKind smd = SmdKind::E;
  uint64_t first_fs = 0;
  uint64_t last_fs = 0;
};

// A frame that the pin monitor decoded, with every mPacket that carried it
struct PinFrameLog {
  uint64_t id = 0;
  unsigned port = 0;
  bool express = true;
  unsigned octets = 0;  // stored, FCS excluded
  unsigned fragments = 1;
  RxStatus status = RxStatus::Good;
  std::vector<PinMpacketTimes> mpackets;
};

// The testbench: DUT, clocks, partners, AXI, the switch model and the scoreboard.
class Harness {
 public:
  explicit Harness(const Options& options);
  ~Harness();

  const Options& options() const { return options_; }
  unsigned ports() const { return options_.num_ports; }
  Vkt_switch* top() { return top_.get(); }
  SwitchModel& model() { return model_; }
  PortSide& side(unsigned port) { return *sides_.at(port); }
  AxilMaster& axil() { return axil_; }
  AxisSource& cpu_in() { return cpu_in_; }
  AxisSink& cpu_out() { return cpu_out_; }
  std::mt19937& random() { return random_; }

  // TIME
  uint64_t now_ps() const { return scheduler_.now(); }
  bool stopped() const { return stopped_; }  // the design stopped the simulation
  // A failed assertion of the design counts as an error and the run goes on, so that the
  // test still makes its own checks after it. $finish and $fatal still stop the run.
  void run_past_assertions(bool enabled);
  unsigned assertions() const { return assertions_; }
  uint64_t core_cycles() { return scheduler_.clock(core_clock_).cycles; }
  void run_ns(uint64_t ns);
  bool run_until(const std::function<bool()>& done, uint64_t timeout_ns);
  void stop_rx_clock(unsigned port);
  void start_rx_clock(unsigned port);
  uint64_t now_fs() const { return scheduler_.now_fs(); }
  // XGMII clock of one port and direction off its nominal 6,400 ps by ppm
  void set_xgmii_ppm(unsigned port, bool receive, double ppm);

  // PTP CLOCK, model and pins
  TimeWindowModel& time_model() { return time_model_; }
  bool pps_present() const { return pps_present_; }
  bool pps_level() const { return pps_level_; }
  const std::vector<uint64_t>& pps_rises() const { return pps_rises_; }  // core edges
  const std::vector<uint64_t>& pps_falls() const { return pps_falls_; }
  uint64_t core_edge_fs(uint64_t edge) const { return time_model_.clock().edge_fs(edge); }

  // STAMPS
  // Stamps of frames to the CPU and two-step entries are checked once this is on. A
  // stamp may be flagged UNCERTAIN only inside the lock window after a reset of its
  // domain or of the core (kept by the harness) or after a step (allow_unlocked).
  void check_stamps(bool enabled) { check_stamps_ = enabled; }
  void allow_unlocked(uint64_t until_fs);
  bool stamp_beat_present() const;
  const StampStats& rx_stamps() const { return rx_stamps_; }
  const StampStats& tx_stamps() const { return tx_stamps_; }
  const std::vector<StampCheck>& rx_stamp_log() const { return rx_stamp_log_; }
  const std::vector<StampCheck>& tx_stamp_log() const { return tx_stamp_log_; }
  // Two-step frames seen leaving the pins, waiting for their FIFO entries: key (port, tag)
  std::multimap<std::pair<unsigned, uint16_t>, StampCheck>& two_step_expected() {
    return two_step_expected_;
  }
  // Checks one FIFO entry against the frame that left the pins; false when none matches
  bool check_two_step(unsigned port, uint16_t tag, uint64_t stamp);
  uint64_t expected_stamp(uint64_t smd_fs, unsigned lane) const;

  // RESETS
  void reset_all();
  void set_core_reset(bool asserted) { core_reset_ = asserted; }
  std::deque<ResetStep>& core_plan() { return core_plan_; }  // cycle-exact core resets
  void on_core_release(std::function<void()> hook) { on_core_release_ = std::move(hook); }
  // Every transmit pin must carry idle while this is set
  void expect_tx_idle(bool expected) { expect_tx_idle_ = expected; }
  void set_rx_reset(unsigned port, bool asserted);
  void set_tx_reset(unsigned port, bool asserted);

  // REGISTERS, blocking; a response other than OKAY is an error unless allowed
  uint32_t read(uint32_t address, unsigned* response = nullptr);
  void write(uint32_t address, uint32_t data, uint8_t strobe = 0xF, unsigned* response = nullptr);
  uint64_t read64(uint32_t address_low);

  // TRAFFIC
  // Stamps a frame number into the last four octets and queues the frame at the partner.
  // An express frame with a ready time is not sent before that octet time of the partner.
  uint64_t send(unsigned port, std::vector<uint8_t> octets, bool express,
                uint64_t ready_octet = 0);
  uint64_t inject(const CpuControl& control, std::vector<uint8_t> octets);
  std::vector<uint8_t> stamp(std::vector<uint8_t> octets, uint64_t id, size_t offset) const;
  uint64_t next_id() { return ID_TAG | (++last_id_ & 0xFFFFFF); }
  // Raw receive input: an express mPacket whose /S/ is at least gap octets after the last
  // /T/ and in lane 0 or 4 (or the lane given). raw_flush pads the last word with idle.
  // A nonzero fcs_xor spoils the FCS, and error_at >= 0 puts /E/ on that frame octet.
  uint64_t raw_frame(unsigned port, std::vector<uint8_t> octets, unsigned gap, int lane = -1,
                     uint32_t fcs_xor = 0, int error_at = -1);
  void raw_flush(unsigned port);
  std::vector<std::vector<uint8_t>> load_cases(const std::string& name) const;
  static Mac station(unsigned port, unsigned index = 0) {
    return 0x024B54000000ull | (static_cast<Mac>(port) << 8) | index;
  }
  static void put_mac(std::vector<uint8_t>& octets, size_t offset, Mac mac);
  bool traffic_idle() const;

  // CHECKS
  void error(const std::string& text);
  unsigned errors() const { return errors_; }
  void note(const std::string& text);
  // Waits until the model expects nothing more, then checks that nothing else came.
  bool drain(uint64_t timeout_ns);
  uint64_t skipped() const { return skipped_; }
  uint64_t matched() const { return matched_; }
  uint64_t cpu_received() const { return cpu_received_; }
  uint64_t cpu_aborts() const { return cpu_aborts_; }
  uint64_t matched_from(unsigned src) const { return matched_from_.at(src); }
  uint64_t matched_to(unsigned egress) const { return matched_to_.at(egress); }
  uint64_t skipped_to(unsigned egress) const { return skipped_to_.at(egress); }
  uint64_t decisions(Reason reason) const { return decisions_[static_cast<unsigned>(reason) & 15]; }
  // Whether the last frame of a class left the port as an express frame
  bool last_express(unsigned port, unsigned tclass) const { return last_express_[port][tclass]; }
  const std::vector<LatencyRecord>& latencies() const { return latencies_; }
  void clear_latencies() { latencies_.clear(); }
  // Every matched egress frame in order, kept while recording is on
  void record_egress(bool enabled) { record_egress_ = enabled; }
  std::vector<EgressRecord>& egress_log() { return egress_log_; }
  void add_links(unsigned port);  // fault and repeater links on both directions

  // SCHEDULE TRACE
  bool sched_trace_present() const { return sched_trace_present_; }
  const std::vector<SchedSample>& sched_samples(unsigned port) const { return sched_samples_.at(port); }
  // Frames on the transmit pins with their mPacket times, kept while recording is on
  void record_pins(bool enabled) { record_pins_ = enabled; }
  std::vector<PinFrameLog>& pin_log() { return pin_log_; }

 private:
  void check_stop();
  void core_before();
  void core_after();
  void rx_after(unsigned port);
  void shadow_step(unsigned port, const XgmiiWord& word);
  void raw_octet(PortSide& side, uint8_t value, bool control);
  void tx_before(unsigned port);
  void tx_after(unsigned port);
  void frame_in(unsigned port, const RxFrame& frame);
  void frame_out(unsigned port, const RxFrame& frame);
  void frame_on_pins(unsigned port, const RxFrame& frame);
  void cpu_frame(const AxisSink::Received& frame);
  void check_rx_stamp(uint64_t id, uint64_t stamp);
  bool unlocked_allowed(uint64_t until_fs, uint64_t smd_fs) const;
  void record_smd(unsigned port, size_t mpackets_before, uint64_t sample_fs, uint64_t period_fs);
  bool match(unsigned egress, const std::vector<uint8_t>& octets, Expected* found);
  uint64_t id_of(const std::vector<uint8_t>& octets) const;

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkt_switch> top_;
  Scheduler scheduler_;
  SwitchModel model_;
  std::vector<std::unique_ptr<PortSide>> sides_;
  AxilMaster axil_;
  AxisSource cpu_in_;
  AxisSink cpu_out_;
  std::mt19937 random_;
  PcapWriter cpu_pcap_;

  TimeWindowModel time_model_;
  bool core_sampled_high_ = false;
  bool pps_present_ = false;
  bool pps_level_ = false;
  std::vector<uint64_t> pps_rises_;
  std::vector<uint64_t> pps_falls_;
  bool check_stamps_ = false;
  std::map<uint64_t, SmdRecord> rx_smd_;     // frame number -> receive SMD
  std::map<uint64_t, uint16_t> two_step_tags_;  // frame number -> tag of a two-step CPU frame
  std::multimap<std::pair<unsigned, uint16_t>, StampCheck> two_step_expected_;
  StampStats rx_stamps_;
  StampStats tx_stamps_;
  std::vector<StampCheck> rx_stamp_log_;
  std::vector<StampCheck> tx_stamp_log_;

  size_t core_clock_ = 0;
  bool core_reset_ = true;
  std::deque<ResetStep> core_plan_;
  std::function<void()> on_core_release_;
  bool stopped_ = false;
  bool run_past_assertions_ = false;
  unsigned assertions_ = 0;  // failed assertions counted while running past them
  unsigned core_reset_cycles_ = 0;
  bool expect_tx_idle_ = false;
  uint64_t cpu_aborts_ = 0;
  uint64_t cpu_received_ = 0;
  uint64_t last_output_ps_ = 0;
  bool last_express_[MAX_PORTS][NUM_CLASSES] = {};
  uint64_t last_id_ = 0;
  unsigned errors_ = 0;
  uint64_t skipped_ = 0;
  uint64_t matched_ = 0;
  std::map<uint64_t, uint64_t> express_in_ps_;  // frame number -> /S/ at the receive pins
  std::map<uint64_t, unsigned> express_in_port_;
  std::vector<LatencyRecord> latencies_;
  bool record_egress_ = false;
  std::vector<EgressRecord> egress_log_;
  std::vector<CpuControl> injected_;
  std::vector<uint64_t> matched_from_ = std::vector<uint64_t>(MAX_PORTS + 1, 0);
  std::vector<uint64_t> matched_to_ = std::vector<uint64_t>(MAX_PORTS + 1, 0);
  std::vector<uint64_t> skipped_to_ = std::vector<uint64_t>(MAX_PORTS + 1, 0);
  uint64_t decisions_[16] = {};

  bool sched_trace_present_ = false;
  std::vector<std::vector<SchedSample>> sched_samples_;
  bool record_pins_ = false;
  std::vector<PinFrameLog> pin_log_;
};

}  // namespace kt

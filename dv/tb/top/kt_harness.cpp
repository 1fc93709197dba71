#include "kt_harness.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <limits>
#include <sstream>

namespace kt {

namespace {

// Every flop starts at a random value, so nothing relies on an initial value
VerilatedContext* make_context(uint32_t seed) {
  VerilatedContext* context = new VerilatedContext;
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  context->fatalOnError(false);
  return context;
}

// The pps port and the second metadata beat are found at compile time, so the harness
// builds against a design that has neither yet
template <typename T>
auto pps_pin(T& top, int) -> decltype(static_cast<bool>(top.pps), std::pair<bool, bool>()) {
  return {true, static_cast<bool>(top.pps)};
}
template <typename T>
std::pair<bool, bool> pps_pin(T&, long) {
  return {false, false};
}

template <typename T>
auto second_beat(const T& frame, int)
    -> decltype(static_cast<uint64_t>(frame.stamp), std::pair<bool, uint64_t>()) {
  return {true, static_cast<uint64_t>(frame.stamp)};
}
template <typename T>
std::pair<bool, uint64_t> second_beat(const T&, long) {
  return {false, 0};
}

// The schedule trace outputs, found at compile time like pps
template <typename T>
auto sched_trace(T& top, unsigned port, int)
    -> decltype(get_bits(top.sched_gates, 0, 8) + get_bits(top.sched_hold, 0, 1),
                std::pair<bool, SchedSample>()) {
  SchedSample sample;
  sample.gates = static_cast<uint8_t>(get_bits(top.sched_gates, 8 * port, 8));
  sample.hold = get_bits(top.sched_hold, port, 1) != 0;
  return {true, sample};
}
template <typename T>
std::pair<bool, SchedSample> sched_trace(T&, unsigned, long) {
  return {false, SchedSample()};
}

uint32_t time_offset(uint32_t address) { return address & 0xFFFCu; }
bool in_time_window(uint32_t address) { return (address & 0xF0000u) == time_reg::WINDOW; }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

Harness::Harness(const Options& options)
    : options_(options),
      context_(make_context(options.seed)),
      top_(new Vkt_switch(context_.get())),
      scheduler_([this] {
        context_->time(scheduler_.now());
        top_->eval();
      }),
      model_(options.num_ports, options.num_cells, options.num_streams),
      axil_(top_.get(), options.seed * 7 + 1),
      cpu_in_(top_.get(), options.seed * 7 + 2),
      cpu_out_(top_.get(), options.seed * 7 + 3),
      random_(options.seed) {
  // Inputs start at reset and idle
  top_->core_rst_n = 0;
  for (unsigned port = 0; port < ports(); ++port) {
    set_bits(top_->xgmii_rx_rst_n, port, 1, 0);
    set_bits(top_->xgmii_tx_rst_n, port, 1, 0);
    set_bits(top_->xgmii_rxd, 64 * port, 64, XgmiiWord::idle().data);
    set_bits(top_->xgmii_rxc, 8 * port, 8, 0xFF);
  }

  // Clocks with their own phases
  core_clock_ = scheduler_.add("core", CORE_PERIOD_PS, 1000, [this](bool level) {
    top_->core_clk = level;
  });
  scheduler_.clock(core_clock_).before = [this] { core_before(); };
  scheduler_.clock(core_clock_).after = [this] { core_after(); };
  std::uniform_int_distribution<uint64_t> phase(0, XGMII_PERIOD_PS - 1);
  for (unsigned port = 0; port < ports(); ++port) {
    sides_.emplace_back(new PortSide);
    PortSide& side = *sides_.back();
    side.rx_clock = scheduler_.add("rx" + std::to_string(port), XGMII_PERIOD_PS, phase(random_),
                                   [this, port](bool level) {
                                     set_bits(top_->xgmii_rx_clk, port, 1, level);
                                   });
    scheduler_.clock(side.rx_clock).after = [this, port] { rx_after(port); };
    side.tx_clock = scheduler_.add("tx" + std::to_string(port), XGMII_PERIOD_PS, phase(random_),
                                   [this, port](bool level) {
                                     set_bits(top_->xgmii_tx_clk, port, 1, level);
                                   });
    scheduler_.clock(side.tx_clock).before = [this, port] { tx_before(port); };
    scheduler_.clock(side.tx_clock).after = [this, port] { tx_after(port); };
    side.pins.check_transmit_rules(true, 0);
    side.pcap.open(options_.out_dir + "/port" + std::to_string(port) + ".pcap");
  }
  cpu_pcap_.open(options_.out_dir + "/cpu.pcap");
  sched_samples_.resize(ports());
  sched_trace_present_ = sched_trace(*top_, 0, 0).first;
  model_.streams().set_clocks(
      [this](uint64_t ps) { return time_model_.clock().at(ps * FS_PER_PS); }, nullptr);

  // Time window accesses reach the model at their handshake edge, and reads take the
  // model's value as their response comes
  axil_.on_handshake([this](AxilMaster::Access& access) {
    if (!access.write || !in_time_window(access.address)) return;
    time_model_.write(access.handshake_cycle, time_offset(access.address), access.data,
                      access.strobe);
  });
  axil_.on_done([this](AxilMaster::Access& access) {
    if (access.write || !in_time_window(access.address) || !access.address_taken) return;
    uint32_t value = 0;
    access.expected_known =
        time_model_.read(access.handshake_cycle, time_offset(access.address), &value);
    access.expected = value;
  });
  top_->eval();
}

Harness::~Harness() { top_->final(); }

// TIME

void Harness::run_ns(uint64_t ns) {
  uint64_t end = scheduler_.now() + ns * 1000;
  while (scheduler_.now() < end && !stopped_) {
    scheduler_.run_until(std::min(end, scheduler_.now() + 100 * 1000));
    check_stop();
  }
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t timeout_ns) {
  uint64_t end = scheduler_.now() + timeout_ns * 1000;
  while (scheduler_.now() < end && !stopped_) {
    if (done()) return true;
    scheduler_.run_until(scheduler_.now() + 100 * 1000);
    check_stop();
  }
  return !stopped_ && done();
}

// A failed assertion or $fatal in the design ends the test
void Harness::check_stop() {
  if (run_past_assertions_ && !stopped_) {
    unsigned count = static_cast<unsigned>(context_->errorCount());
    if (count > assertions_) {
      error(std::to_string(count - assertions_) + " assertions of the design failed");
      assertions_ = count;
    }
  }
  if (stopped_ || !(context_->gotError() || context_->gotFinish())) return;
  stopped_ = true;
  error("the design stopped the simulation (assertion or $finish)");
}

// The simulator ignores an assertion's stop while its error count is below the limit
void Harness::run_past_assertions(bool enabled) {
  check_stop();
  run_past_assertions_ = enabled;
  context_->errorLimit(enabled ? std::numeric_limits<int>::max() : 1);
}

// RESETS

void Harness::reset_all() {
  core_reset_ = true;
  for (unsigned port = 0; port < ports(); ++port) {
    sides_[port]->rx_reset = true;
    sides_[port]->tx_reset = true;
  }
  run_ns(200);
  for (unsigned port = 0; port < ports(); ++port) {
    sides_[port]->rx_reset = false;
    sides_[port]->tx_reset = false;
  }
  run_ns(20);
  core_reset_ = false;
  run_ns(20);
}

void Harness::stop_rx_clock(unsigned port) {
  scheduler_.clock(sides_.at(port)->rx_clock).stopped = true;
}

void Harness::start_rx_clock(unsigned port) {
  Scheduler::Clock& clock = scheduler_.clock(sides_.at(port)->rx_clock);
  if (!clock.stopped) return;
  clock.next_rise_fs = scheduler_.now_fs() + clock.period_fs;
  clock.stopped = false;
}

void Harness::set_xgmii_ppm(unsigned port, bool receive, double ppm) {
  PortSide& side = *sides_.at(port);
  double period = static_cast<double>(XGMII_PERIOD_PS * FS_PER_PS) * (1.0 + ppm * 1e-6);
  scheduler_.set_period_fs(receive ? side.rx_clock : side.tx_clock,
                           static_cast<uint64_t>(period + 0.5));
}

// STAMPS

void StampStats::add(const StampStats& other) {
  checked += other.checked;
  flagged += other.flagged;
  worst_ns = std::max(worst_ns, other.worst_ns);
  for (unsigned kind = 0; kind < 2; ++kind) {
    for (unsigned lane = 0; lane < 2; ++lane) lanes[kind][lane] += other.lanes[kind][lane];
  }
}

void Harness::allow_unlocked(uint64_t until_fs) {
  for (auto& side : sides_) {
    side->rx_unlocked_until_fs = std::max(side->rx_unlocked_until_fs, until_fs);
    side->tx_unlocked_until_fs = std::max(side->tx_unlocked_until_fs, until_fs);
  }
}

bool Harness::stamp_beat_present() const {
  return second_beat(AxisSink::Received{}, 0).first;
}

uint64_t Harness::expected_stamp(uint64_t smd_fs, unsigned lane) const {
  PtpUnits lanes = static_cast<PtpUnits>(lane) * 4 * PTP_UNITS_PER_NS / 5;  // 0.8 ns each
  return stamp_of(time_model_.clock().at(smd_fs) + lanes);
}

bool Harness::unlocked_allowed(uint64_t until_fs, uint64_t smd_fs) const {
  return smd_fs <= until_fs;
}

// SMD of every express and start mPacket the partner put on the receive pins in this word
void Harness::record_smd(unsigned port, size_t mpackets_before, uint64_t sample_fs,
                         uint64_t period_fs) {
  const auto& mpackets = sides_[port]->partner.tx.mpackets();
  for (size_t index = mpackets_before; index < mpackets.size(); ++index) {
    const MpacketInfo& mpacket = mpackets[index];
    if (mpacket.kind != MpacketKind::Express && mpacket.kind != MpacketKind::Start) continue;
    unsigned start_lane = static_cast<unsigned>(mpacket.start_octet % 8);
    unsigned smd = start_lane + OCTET_SMD;
    SmdRecord record;
    record.port = port;
    record.edge_fs = sample_fs + (smd / 8) * period_fs;
    record.lane = smd % 8;
    record.start_lane = start_lane;
    record.express = mpacket.kind == MpacketKind::Express;
    rx_smd_[mpacket.frame_id] = record;
  }

  // Records of frames that never reached the CPU are dropped after a while
  const uint64_t keep_fs = 4000000ull * 1000 * 1000;
  while (!rx_smd_.empty() && rx_smd_.begin()->second.edge_fs + keep_fs < sample_fs) {
    rx_smd_.erase(rx_smd_.begin());
  }
}

void Harness::check_rx_stamp(uint64_t id, uint64_t stamp) {
  auto found = rx_smd_.find(id);
  if (found == rx_smd_.end()) {
    error("no receive SMD recorded for frame " + hex(id) + " to the CPU, so its stamp cannot be checked");
    return;
  }
  const SmdRecord& record = found->second;
  StampCheck check;
  check.id = id;
  check.port = record.port;
  check.express = record.express;
  check.start_lane = record.start_lane;
  check.smd_fs = record.edge_fs;
  check.expected = expected_stamp(record.edge_fs, record.lane);
  check.stamp = stamp;
  check.flagged = (stamp & STAMP_UNCERTAIN) != 0;
  check.error_ns = stamp_difference_ns(stamp, check.expected);
  rx_smd_.erase(found);

  std::string what = "receive stamp of frame " + hex(id) + " from port " + std::to_string(check.port);
  if (!(stamp & STAMP_VALID)) error(what + " is not VALID: " + hex(stamp));
  if (check.flagged) {
    if (!unlocked_allowed(sides_[check.port]->rx_unlocked_until_fs, check.smd_fs)) {
      error(what + " is flagged UNCERTAIN outside the lock window");
    }
    ++rx_stamps_.flagged;
  } else {
    rx_stamps_.worst_ns = std::max(rx_stamps_.worst_ns, std::abs(check.error_ns));
    if (std::abs(check.error_ns) > STAMP_LIMIT_NS) {
      char text[160];
      std::snprintf(text, sizeof text, " is off by %.3f ns (stamp %llx, model %llx)", check.error_ns,
                    static_cast<unsigned long long>(stamp),
                    static_cast<unsigned long long>(check.expected));
      error(what + text);
    }
  }
  ++rx_stamps_.checked;
  ++rx_stamps_.lanes[check.express][check.start_lane == 4];
  if (rx_stamp_log_.size() < 100000) rx_stamp_log_.push_back(check);
}

bool Harness::check_two_step(unsigned port, uint16_t tag, uint64_t stamp) {
  auto found = two_step_expected_.find({port, tag});
  if (found == two_step_expected_.end()) return false;
  StampCheck check = found->second;
  two_step_expected_.erase(found);
  check.stamp = stamp;
  check.flagged = (stamp & STAMP_UNCERTAIN) != 0;
  check.error_ns = stamp_difference_ns(stamp, check.expected);
  std::string what = "two-step stamp of frame " + hex(check.id) + " at port " + std::to_string(port);
  if (!(stamp & STAMP_VALID)) error(what + " is not VALID: " + hex(stamp));
  if (check.flagged) {
    if (!unlocked_allowed(sides_[port]->tx_unlocked_until_fs, check.smd_fs)) {
      error(what + " is flagged UNCERTAIN outside the lock window");
    }
    ++tx_stamps_.flagged;
  } else {
    tx_stamps_.worst_ns = std::max(tx_stamps_.worst_ns, std::abs(check.error_ns));
    if (std::abs(check.error_ns) > STAMP_LIMIT_NS) {
      char text[160];
      std::snprintf(text, sizeof text, " is off by %.3f ns (stamp %llx, model %llx)", check.error_ns,
                    static_cast<unsigned long long>(stamp),
                    static_cast<unsigned long long>(check.expected));
      error(what + text);
    }
  }
  ++tx_stamps_.checked;
  ++tx_stamps_.lanes[check.express][check.start_lane == 4];
  if (tx_stamp_log_.size() < 100000) tx_stamp_log_.push_back(check);
  return true;
}

void Harness::set_rx_reset(unsigned port, bool asserted) { sides_.at(port)->rx_reset = asserted; }
void Harness::set_tx_reset(unsigned port, bool asserted) { sides_.at(port)->tx_reset = asserted; }

// REGISTERS

uint32_t Harness::read(uint32_t address, unsigned* response) {
  axil_.post(false, address);
  if (!run_until([this] { return axil_.front_done(); }, 50000)) {
    error("register read of 0x" + hex(address) + " timed out");
    axil_.reset();
    return 0;
  }
  AxilMaster::Access access = axil_.take();
  if (response) {
    *response = access.response;
  } else if (access.response != 0) {
    error("register read of 0x" + hex(address) + " answered " + std::to_string(access.response));
  }
  return access.read_data;
}

void Harness::write(uint32_t address, uint32_t data, uint8_t strobe, unsigned* response) {
  axil_.post(true, address, data, strobe);
  if (!run_until([this] { return axil_.front_done(); }, 50000)) {
    error("register write of 0x" + hex(address) + " timed out");
    axil_.reset();
    return;
  }
  AxilMaster::Access access = axil_.take();
  if (response) {
    *response = access.response;
  } else if (access.response != 0) {
    error("register write of 0x" + hex(address) + " answered " + std::to_string(access.response));
  }
}

uint64_t Harness::read64(uint32_t address_low) {
  uint64_t low = read(address_low);
  uint64_t high = read(address_low + 4);
  return (high << 32) | low;
}

// TRAFFIC

void Harness::put_mac(std::vector<uint8_t>& octets, size_t offset, Mac mac) {
  for (size_t index = 0; index < 6; ++index) {
    octets.at(offset + index) = static_cast<uint8_t>(mac >> (8 * (5 - index)));
  }
}

std::vector<uint8_t> Harness::stamp(std::vector<uint8_t> octets, uint64_t id,
                                    size_t offset) const {
  for (size_t index = 0; index < 4; ++index) {
    octets.at(offset + index) = static_cast<uint8_t>(id >> (8 * (3 - index)));
  }
  return octets;
}

uint64_t Harness::send(unsigned port, std::vector<uint8_t> octets, bool express,
                       uint64_t ready_octet) {
  uint64_t id = next_id();
  size_t offset = octets.size() - 4;
  Frame frame;
  frame.octets = stamp(std::move(octets), id, offset);
  frame.id = id;
  frame.ready_octet = ready_octet;
  if (express) {
    sides_.at(port)->partner.tx.push_express(frame);
  } else {
    sides_.at(port)->partner.tx.push_preemptable(frame);
  }
  return id;
}

uint64_t Harness::inject(const CpuControl& control, std::vector<uint8_t> octets) {
  uint64_t id = next_id();
  size_t offset = octets.size() - 4;
  octets = stamp(std::move(octets), id, offset);
  if (control.two_step) two_step_tags_[id] = control.tag;
  cpu_in_.push(control.beat(), octets);
  model_.inject(control, octets, id, now_ps());
  return id;
}

// RAW RECEIVE INPUT

void Harness::raw_octet(PortSide& side, uint8_t value, bool control) {
  side.raw_partial.emplace_back(value, control);
  if (side.raw_partial.size() < 8) return;
  XgmiiWord word;
  for (unsigned lane = 0; lane < 8; ++lane) {
    word.set(lane, side.raw_partial[lane].first, side.raw_partial[lane].second);
  }
  side.raw_in.push_back(word);
  side.raw_partial.clear();
}

uint64_t Harness::raw_frame(unsigned port, std::vector<uint8_t> octets, unsigned gap, int lane,
                            uint32_t fcs_xor, int error_at) {
  PortSide& side = *sides_.at(port);
  uint64_t id = next_id();
  size_t offset = octets.size() - 4;
  octets = stamp(std::move(octets), id, offset);
  append_check(octets, crc32_of(octets) ^ fcs_xor);

  // Idle up to the gap, counted from the /T/ of the last raw frame, and a start lane
  unsigned since_end = 1;
  if (!side.raw_ended) {
    raw_flush(port);
    since_end = gap;
  }
  while (since_end < gap || side.raw_partial.size() % 4 != 0 ||
         (lane >= 0 && side.raw_partial.size() % 8 != static_cast<unsigned>(lane))) {
    raw_octet(side, XGMII_IDLE, true);
    ++since_end;
  }

  raw_octet(side, XGMII_START, true);
  for (unsigned index = 0; index < 6; ++index) raw_octet(side, PREAMBLE_OCTET, false);
  raw_octet(side, SMD_E, false);
  for (size_t index = 0; index < octets.size(); ++index) {
    bool error = static_cast<int>(index) == error_at;
    raw_octet(side, error ? XGMII_ERROR : octets[index], error);
  }
  raw_octet(side, XGMII_TERM, true);
  side.raw_ended = true;
  return id;
}

void Harness::raw_flush(unsigned port) {
  PortSide& side = *sides_.at(port);
  while (!side.raw_partial.empty()) raw_octet(side, XGMII_IDLE, true);
  side.raw_ended = false;
}

std::vector<std::vector<uint8_t>> Harness::load_cases(const std::string& name) const {
  return read_pcap(options_.cases_dir + "/" + name);
}

bool Harness::traffic_idle() const {
  for (const auto& side : sides_) {
    if (side->partner.tx.busy() || !side->raw_in.empty()) return false;
  }
  return cpu_in_.idle();
}

// CLOCK DOMAINS

void Harness::core_before() {
  core_sampled_high_ = top_->core_rst_n;

  // Nothing is accepted or offered while the core is in reset. The first cycles are
  // skipped because the reset is synchronous.
  core_reset_cycles_ = top_->core_rst_n ? 0 : core_reset_cycles_ + 1;
  if (core_reset_cycles_ > 2) {
    bool accepted = (top_->s_axil_awvalid && top_->s_axil_awready) ||
                    (top_->s_axil_wvalid && top_->s_axil_wready) ||
                    (top_->s_axil_arvalid && top_->s_axil_arready) ||
                    (top_->s_axis_cpu_tvalid && top_->s_axis_cpu_tready);
    bool offered = top_->s_axil_bvalid || top_->s_axil_rvalid || top_->m_axis_cpu_tvalid;
    if (accepted) error("a transfer was accepted during the core reset");
    if (offered) error("a valid was raised during the core reset");
  }
  axil_.before_edge();
  cpu_in_.before_edge();
  cpu_out_.before_edge(scheduler_.now());
}

void Harness::core_after() {
  // PTP clock of this edge, and pps as the edge left it
  uint64_t edge = scheduler_.clock(core_clock_).cycles;
  time_model_.edge(edge, scheduler_.now_fs(), core_sampled_high_);
  std::pair<bool, bool> pps = pps_pin(*top_, 0);
  pps_present_ = pps.first;
  if (core_sampled_high_ && pps.second != pps_level_) {
    (pps.second ? pps_rises_ : pps_falls_).push_back(edge);
  }
  pps_level_ = pps.second;
  if (!core_sampled_high_) allow_unlocked(scheduler_.now_fs() + LOCK_TIME_NS * 1000 * 1000);

  // Gates and HOLD of every port, one sample per change
  for (unsigned port = 0; port < ports() && sched_trace_present_; ++port) {
    SchedSample sample = sched_trace(*top_, port, 0).second;
    sample.edge = edge;
    std::vector<SchedSample>& samples = sched_samples_[port];
    if (samples.empty() || samples.back().gates != sample.gates || samples.back().hold != sample.hold) {
      samples.push_back(sample);
    }
  }

  if (!core_plan_.empty()) {
    bool was_reset = core_reset_;
    core_reset_ = core_plan_.front().asserted;
    if (--core_plan_.front().cycles == 0) core_plan_.pop_front();
    if (was_reset && !core_reset_ && on_core_release_) on_core_release_();
  }
  if (core_reset_ && top_->core_rst_n) cpu_out_.drop_partial();
  top_->core_rst_n = !core_reset_;
  axil_.after_edge(scheduler_.clock(core_clock_).cycles);
  cpu_in_.after_edge();
  cpu_out_.after_edge();
  while (!cpu_out_.frames().empty()) {
    cpu_frame(cpu_out_.frames().front());
    cpu_out_.frames().pop_front();
  }
}

void Harness::rx_after(unsigned port) {
  PortSide& side = *sides_[port];
  if (!side.rx_plan.empty()) {
    bool was_reset = side.rx_reset;
    side.rx_reset = side.rx_plan.front().asserted;
    if (--side.rx_plan.front().cycles == 0) side.rx_plan.pop_front();
    if (!was_reset && side.rx_reset) {
      side.shadow.reset();
      ++side.rx_resets;
    }
    if (was_reset && !side.rx_reset && side.on_rx_release) side.on_rx_release();
  }
  set_bits(top_->xgmii_rx_rst_n, port, 1, side.rx_reset ? 0 : 1);
  if (side.rx_reset) {
    side.rx_unlocked_until_fs = std::max(side.rx_unlocked_until_fs,
                                         scheduler_.now_fs() + LOCK_TIME_NS * 1000 * 1000);
  }

  // Partner transmit, or raw words while the partner is idle, through the link, onto
  // the receive pins
  size_t mpackets_before = side.partner.tx.mpackets().size();
  XgmiiWord word;
  bool raw = !side.raw_in.empty() && (side.raw_first || !side.partner.tx.busy());
  if (raw) {
    word = side.raw_in.front();
    side.raw_in.pop_front();
  } else {
    word = side.partner.tx_step();
    ++side.partner_tx_steps;
  }
  uint64_t delay = 0;
  if (side.in_link) {
    word = side.in_link->step(word);
    delay = LINK_DELAY_WORDS;
  }
  uint64_t sample_ps = scheduler_.now() + XGMII_PERIOD_PS * (1 + delay);
  side.in_word_ps.push_back(sample_ps);
  const Scheduler::Clock& rx_clock = scheduler_.clock(side.rx_clock);
  record_smd(port, mpackets_before, rx_clock.next_rise_fs + delay * rx_clock.period_fs,
             rx_clock.period_fs);
  const auto& mpackets = side.partner.tx.mpackets();
  for (size_t index = mpackets_before; index < mpackets.size(); ++index) {
    if (mpackets[index].kind != MpacketKind::Express) continue;
    uint64_t lane = mpackets[index].start_octet % 8;
    express_in_ps_[mpackets[index].frame_id] = sample_ps + lane * OCTET_PS;
    express_in_port_[mpackets[index].frame_id] = port;
  }
  set_bits(top_->xgmii_rxd, 64 * port, 64, word.data);
  set_bits(top_->xgmii_rxc, 8 * port, 8, word.ctrl);

  // What the switch should make of it. A receive domain in reset drops its input.
  if (side.rx_reset) return;
  shadow_step(port, word);
}

void Harness::shadow_step(unsigned port, const XgmiiWord& word) {
  PortSide& side = *sides_[port];
  side.shadow.step(word);
  while (!side.shadow.frames().empty()) {
    frame_in(port, side.shadow.frames().front());
    side.shadow.frames().pop_front();
  }
  side.shadow.events().clear();
}

void Harness::tx_before(unsigned port) {
  PortSide& side = *sides_[port];
  XgmiiWord word;
  word.data = get_bits(top_->xgmii_txd, 64 * port, 64);
  word.ctrl = static_cast<uint8_t>(get_bits(top_->xgmii_txc, 8 * port, 8));

  // Idle during a transmit reset. Before the first reset has taken effect the pins hold
  // their random start values, so the monitors see idle instead.
  side.tx_reset_cycles = side.tx_reset ? side.tx_reset_cycles + 1 : 0;
  if (side.tx_reset_cycles > 3) side.tx_was_reset = true;
  if (!side.tx_was_reset) word = XgmiiWord::idle();
  if (side.tx_reset_cycles > 3 && !word.is_idle()) {
    error("port " + std::to_string(port) + " transmits during its reset");
  }
  if (expect_tx_idle_ && !word.is_idle()) {
    error("port " + std::to_string(port) + " transmits during the core reset");
  }

  // Pin monitor: transmit rules and latency
  side.out_word_ps.push_back(scheduler_.now() - XGMII_PERIOD_PS);
  side.out_word_fs.push_back(scheduler_.now_fs() - scheduler_.clock(side.tx_clock).period_fs);
  if (side.tx_reset) {
    side.tx_unlocked_until_fs = std::max(side.tx_unlocked_until_fs,
                                         scheduler_.now_fs() + LOCK_TIME_NS * 1000 * 1000);
  }
  size_t violations_before = side.pins.violations().size();
  side.pins.step(word);
  for (size_t index = violations_before; index < side.pins.violations().size(); ++index) {
    if (side.output_abort_allowed) continue;
    error("port " + std::to_string(port) + " transmit rule: " + side.pins.violations()[index]);
  }
  while (!side.pins.frames().empty()) {
    frame_on_pins(port, side.pins.frames().front());
    side.pins.frames().pop_front();
  }
  side.pins.events().clear();

  // Partner, through the link
  if (side.out_link) word = side.out_link->step(word);
  side.partner.rx_step(word);
  ++side.partner_rx_steps;
  while (!side.partner.rx.frames().empty()) {
    frame_out(port, side.partner.rx.frames().front());
    side.partner.rx.frames().pop_front();
  }
}

void Harness::tx_after(unsigned port) {
  PortSide& side = *sides_[port];
  if (!side.tx_plan.empty()) {
    bool was_reset = side.tx_reset;
    side.tx_reset = side.tx_plan.front().asserted;
    if (--side.tx_plan.front().cycles == 0) side.tx_plan.pop_front();
    if (!was_reset && side.tx_reset) ++side.tx_resets;
    if (was_reset && !side.tx_reset && side.on_tx_release) side.on_tx_release();
  }
  set_bits(top_->xgmii_tx_rst_n, port, 1, side.tx_reset ? 0 : 1);
}

// SCOREBOARD

uint64_t Harness::id_of(const std::vector<uint8_t>& octets) const {
  // The number is in the last four octets, or before the padding of a short CPU frame
  for (size_t back = 4; back <= 12 && back <= octets.size(); ++back) {
    size_t offset = octets.size() - back;
    if (octets[offset] != (ID_TAG >> 24)) continue;
    uint64_t id = 0;
    for (size_t index = 0; index < 4; ++index) id = (id << 8) | octets[offset + index];
    return id;
  }
  return 0;
}

void Harness::frame_in(unsigned port, const RxFrame& frame) {
  uint64_t id = id_of(frame.octets);
  bool good = frame.status == RxStatus::Good;
  MacTally& tally = sides_[port]->tally;
  ++tally.rx_status[static_cast<unsigned>(frame.status)];
  if (good) {
    ++tally.rx_frames[frame.express];
    tally.rx_octets[frame.express] += frame.octets.size();
    if (sides_[port]->input_uncertain) ++tally.rx_uncertain;
  }
  Decision decision = model_.receive(port, frame.octets, good, id, now_ps(),
                                     sides_[port]->input_uncertain);
  if (good) ++decisions_[static_cast<unsigned>(decision.reason) & 15];
  if (options_.verbose) {
    std::printf("  in  port %u id %llx %zu octets %s -> mask %x class %u %s\n", port,
                static_cast<unsigned long long>(id), frame.octets.size(), to_string(frame.status),
                decision.dest, decision.tclass, to_string(decision.reason));
  }
}

bool Harness::match(unsigned egress, const std::vector<uint8_t>& octets, Expected* found) {
  for (unsigned src = 0; src <= ports(); ++src) {
    for (unsigned tclass = 0; tclass < NUM_CLASSES; ++tclass) {
      std::deque<Expected>& stream = model_.stream(egress, src, tclass);
      for (size_t index = 0; index < stream.size(); ++index) {
        if (stream[index].octets.size() != octets.size() || stream[index].octets != octets) continue;
        for (size_t before = 0; before < index; ++before) {
          if (!stream[before].may_drop) {
            error("egress " + std::to_string(egress) + ": frame " + hex(stream[index].id) +
                  " overtook frame " + hex(stream[before].id) + " of class " +
                  std::to_string(tclass) + " from " + std::to_string(src));
          }
          model_.released(egress, stream[before]);
          ++skipped_;
          ++skipped_to_[egress];
        }
        *found = stream[index];
        model_.released(egress, stream[index]);
        ++matched_from_[src];
        ++matched_to_[egress];
        stream.erase(stream.begin(), stream.begin() + static_cast<long>(index) + 1);
        ++matched_;
        return true;
      }
    }
  }
  return false;
}

void Harness::frame_on_pins(unsigned port, const RxFrame& frame) {
  PortSide& side = *sides_[port];
  uint64_t id = id_of(frame.octets);
  if (frame.status != RxStatus::Good && !side.output_abort_allowed) {
    error("port " + std::to_string(port) + " sent a bad frame (" + to_string(frame.status) +
          "), id " + hex(id) + ", " + std::to_string(frame.octets.size()) + " octets");
  }
  if (frame.express && frame.fragments > 1) {
    error("port " + std::to_string(port) + " cut express frame " + hex(id));
  }
  ++side.frames_out;
  if (frame.express) ++side.express_out;

  // A two-step CPU frame waits for its FIFO entry, stamped at the launch edge of its SMD
  auto two_step = two_step_tags_.find(id);
  if (frame.status == RxStatus::Good && two_step != two_step_tags_.end()) {
    unsigned start_lane = 0;
    const auto& records = side.pins.mpackets();
    for (auto it = records.rbegin(); it != records.rend(); ++it) {
      if (it->start_word == frame.start_word) {
        start_lane = it->start_lane;
        break;
      }
    }
    unsigned smd = start_lane + OCTET_SMD;
    StampCheck check;
    check.id = id;
    check.port = port;
    check.transmit = true;
    check.express = frame.express;
    check.start_lane = start_lane;
    check.smd_fs = side.out_word_fs.at(frame.start_word + smd / 8);
    check.expected = expected_stamp(check.smd_fs, smd % 8);
    two_step_expected_.insert({{port, two_step->second}, check});
  }
  if (frame.fragments > 1) ++side.fragments_out;
  if (record_pins_) {
    PinFrameLog log;
    log.id = id;
    log.port = port;
    log.express = frame.express;
    log.octets = static_cast<unsigned>(frame.octets.size());
    log.fragments = frame.fragments;
    log.status = frame.status;
    auto position_fs = [&side](uint64_t position) {
      return side.out_word_fs.at(position / 8) + (position % 8) * OCTET_FS;
    };
    const auto& records = side.pins.mpackets();
    size_t first = records.size();
    for (size_t index = records.size(); index-- > 0;) {
      const MpacketRecord& record = records[index];
      if (record.start_word == frame.start_word &&
          (record.smd == SmdKind::E || record.smd == SmdKind::S)) {
        first = index;
        break;
      }
    }
    for (size_t index = first; index < records.size() && log.mpackets.size() < frame.fragments; ++index) {
      const MpacketRecord& record = records[index];
      bool continuation = record.smd == SmdKind::C && record.frame_count == records[first].frame_count;
      if (index != first && !continuation) continue;
      log.mpackets.push_back({record.smd, position_fs(record.start_position), position_fs(record.end_position)});
    }
    pin_log_.push_back(std::move(log));
  }
  auto in = express_in_ps_.find(id);
  if (frame.status == RxStatus::Good && in != express_in_ps_.end()) {
    LatencyRecord record;
    record.id = id;
    record.in_port = express_in_port_[id];
    record.out_port = port;
    record.in_ps = in->second;
    const auto& records = side.pins.mpackets();
    uint64_t lane = 0;
    for (auto it = records.rbegin(); it != records.rend(); ++it) {
      if (it->start_word == frame.start_word) {
        lane = it->start_lane;
        break;
      }
    }
    record.out_ps = side.out_word_ps.at(frame.start_word) + lane * OCTET_PS;
    latencies_.push_back(record);
    express_in_ps_.erase(in);
  }
}

void Harness::frame_out(unsigned port, const RxFrame& frame) {
  PortSide& side = *sides_[port];
  bool allowed_abort = frame.status != RxStatus::Good && side.output_abort_allowed;
  if (!allowed_abort) {
    // A bad frame keeps a bad FCS in the capture, so the decoder flags it too
    std::vector<uint8_t> wire = frame.octets;
    uint32_t fcs = crc32_of(wire);
    if (frame.status != RxStatus::Good) fcs = ~fcs;
    append_check(wire, fcs);
    side.pcap.write(now_ps(), wire);
  }

  last_output_ps_ = now_ps();
  uint64_t id = id_of(frame.octets);
  if (frame.status != RxStatus::Good) {
    if (allowed_abort) {
      ++side.aborted_out;
    } else if (!side.out_link) {
      error("port " + std::to_string(port) + " partner got a bad frame (" +
            to_string(frame.status) + "), id " + hex(id));
    }
    return;
  }
  Expected expected;
  if (!match(port, frame.octets, &expected)) {
    error("port " + std::to_string(port) + " sent an unexpected frame, id " + hex(id) + ", " +
          std::to_string(frame.octets.size()) + " octets: " + hex_dump(frame.octets, 24));
    return;
  }
  // A frame sent with SMD-S or SMD-C must come from a queue marked preemptable
  if (!frame.express && (model_.port(port).express_classes >> expected.tclass) & 1u) {
    error("port " + std::to_string(port) + " sent frame " + hex(expected.id) + " of express class " +
          std::to_string(expected.tclass) + " as a preemptable frame");
  }
  last_express_[port][expected.tclass] = frame.express;
  if (record_egress_) {
    // Pin positions of the mPackets that began and ended the frame, the link delay taken off
    uint64_t delay = side.out_link ? LINK_DELAY_WORDS : 0;
    EgressRecord record;
    record.id = expected.id;
    record.port = port;
    record.src_port = expected.src_port;
    record.tclass = expected.tclass;
    record.express = frame.express;
    record.octets = static_cast<unsigned>(frame.octets.size());
    record.fragments = frame.fragments;
    const auto& mpackets = side.pins.mpackets();
    for (auto it = mpackets.rbegin(); it != mpackets.rend(); ++it) {
      if (it->end_word + delay == frame.end_word && record.end_fs == 0) {
        record.end_fs = side.out_word_fs.at(it->end_position / 8) +
                        (it->end_position % 8) * OCTET_PS * FS_PER_PS;
      }
      if (it->start_word + delay == frame.start_word) {
        record.start_fs = side.out_word_fs.at(it->start_position / 8) +
                          (it->start_position % 8) * OCTET_PS * FS_PER_PS;
        break;
      }
    }
    egress_log_.push_back(record);
  }
  unsigned emac = (model_.port(port).express_classes >> expected.tclass) & 1u;
  ++side.tally.tx_frames[emac];
  side.tally.tx_octets[emac] += frame.octets.size();
  if (options_.verbose) {
    std::printf("  out port %u id %llx %zu octets express %d fragments %u\n", port,
                static_cast<unsigned long long>(expected.id), frame.octets.size(), frame.express,
                frame.fragments);
  }
}

void Harness::add_links(unsigned port) {
  PortSide& side = *sides_.at(port);
  side.in_link.reset(new MmLink(LINK_DELAY_WORDS));
  side.out_link.reset(new MmLink(LINK_DELAY_WORDS));
}

void Harness::cpu_frame(const AxisSink::Received& frame) {
  CpuMetadata meta = CpuMetadata::from_beat(frame.metadata);
  if (frame.aborted) {
    ++cpu_aborts_;
    note("a frame to the CPU was aborted");
    return;
  }
  if (check_stamps_) {
    std::pair<bool, uint64_t> stamp = second_beat(frame, 0);
    if (!stamp.first) {
      error("the harness takes no second metadata beat, so no receive stamp can be checked");
    } else {
      check_rx_stamp(id_of(frame.octets), stamp.second);
    }
  }
  ++cpu_received_;
  last_output_ps_ = now_ps();
  std::vector<uint8_t> wire = frame.octets;
  append_check(wire, crc32_of(wire));
  cpu_pcap_.write(now_ps(), wire);
  if (frame.keep_error) error("CPU stream: a beat before the last was not full");
  if (meta.stored_octets != frame.octets.size()) {
    error("CPU metadata length " + std::to_string(meta.stored_octets) + ", frame " +
          std::to_string(frame.octets.size()));
  }
  Expected expected;
  if (!match(ports(), frame.octets, &expected)) {
    error("CPU port got an unexpected frame, id " + hex(id_of(frame.octets)) + ": " +
          hex_dump(frame.octets, 24));
    return;
  }
  if (meta.ingress_port != expected.src_port || meta.reason != expected.reason ||
      meta.tclass != expected.tclass) {
    std::ostringstream text;
    text << "CPU metadata of " << hex(expected.id) << ": port " << meta.ingress_port << " reason "
         << to_string(meta.reason) << " class " << unsigned(meta.tclass) << ", expected port "
         << expected.src_port << " reason " << to_string(expected.reason) << " class "
         << unsigned(expected.tclass);
    error(text.str());
  }
}

bool Harness::drain(uint64_t timeout_ns) {
  auto certain_left = [this] {
    for (unsigned egress = 0; egress <= ports(); ++egress) {
      for (unsigned src = 0; src <= ports(); ++src) {
        for (unsigned tclass = 0; tclass < NUM_CLASSES; ++tclass) {
          for (const Expected& frame : model_.stream(egress, src, tclass)) {
            if (!frame.may_drop) return true;
          }
        }
      }
    }
    return false;
  };
  bool done = run_until([&] { return traffic_idle() && !certain_left(); }, timeout_ns);

  // Settle until the ports have been quiet for a while, so that a frame the model let
  // go as droppable, a late duplicate or an extra frame is still seen
  const uint64_t quiet_ps = 5000 * 1000;
  run_until([&] { return now_ps() - last_output_ps_ > quiet_ps; }, timeout_ns);
  if (!done) {
    error("frames still expected after " + std::to_string(timeout_ns) + " ns:\n" +
          model_.dump_outstanding());
  }
  for (unsigned egress = 0; egress <= ports(); ++egress) {
    for (unsigned src = 0; src <= ports(); ++src) {
      for (unsigned tclass = 0; tclass < NUM_CLASSES; ++tclass) {
        std::deque<Expected>& stream = model_.stream(egress, src, tclass);
        for (const Expected& frame : stream) {
          model_.released(egress, frame);
          if (frame.may_drop) {
            ++skipped_;
            ++skipped_to_[egress];
          }
        }
        stream.clear();
      }
    }
  }
  return done;
}

void Harness::error(const std::string& text) {
  ++errors_;
  if (errors_ <= 40) {
    std::printf("ERROR %.3f us: %s\n", static_cast<double>(now_ps()) / 1e6, text.c_str());
  }
}

void Harness::note(const std::string& text) {
  std::printf("%.3f us: %s\n", static_cast<double>(now_ps()) / 1e6, text.c_str());
}

}  // namespace kt

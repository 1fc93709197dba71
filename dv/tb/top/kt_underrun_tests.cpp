#include <algorithm>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "kt_gcl_model.h"
#include "kt_regs.h"
#include "kt_sched_access.h"
#include "kt_switch_regs.h"
#include "kt_tests.h"

namespace kt {

namespace {

constexpr uint8_t EXPRESS_CLASSES = 0x80;  // class 7 express, classes 0 to 6 on the pMAC stream
constexpr Mac CPU_STATION = 0x024B540F0000ull;
constexpr uint64_t QUEUE_WAIT_NS = 20000;
constexpr uint64_t DELIVER_WAIT_NS = 5000;
constexpr unsigned MESSAGE_LIMIT = 12;

std::string num(uint64_t value) { return std::to_string(value); }

// A frame from the CPU without LOOKUP, so its control beat gives its class and ports
struct CpuFrame {
  size_t stored;
  uint8_t tclass;
  PortMask dest;
};

// A pMAC frame of class 6 to every port ahead of three express frames, the last two to
// overlapping sets of ports
const CpuFrame BURST[] = {{189, 6, 0x3F}, {60, 7, 0x3F}, {362, 7, 0x2B}, {351, 7, 0x37}};

unsigned burst_copies(unsigned ports) {
  unsigned copies = 0;
  for (const CpuFrame& frame : BURST) {
    for (unsigned port = 0; port < ports; ++port) copies += (frame.dest >> port) & 1u;
  }
  return copies;
}

uint64_t port_reg(unsigned port, uint32_t offset) { return KT_WINDOW_PORT(port) + offset; }

// Ports up without preemption, class 7 express and the others preemptable, every gate
// closed by GATE_DEFAULT
bool set_up(Harness& h, const std::string& test) {
  if (h.ports() < 6) {
    h.error(test + " needs 6 ports");
    return false;
  }
  if (!bring_up_stations(h, false)) return false;
  h.run_past_assertions(true);
  for (unsigned port = 0; port < h.ports(); ++port) {
    regs::express_queues(h, port, EXPRESS_CLASSES);
    h.model().port(port).express_classes = EXPRESS_CLASSES;
  }
  regs::apply(h);
  for (unsigned port = 0; port < h.ports(); ++port)
    h.write(sched(KT_SCHED_GATE_DEFAULT(port)), 0);
  return h.errors() == 0;
}

void inject_burst(Harness& h) {
  for (const CpuFrame& frame : BURST) {
    CpuControl control;
    control.dest = frame.dest;
    control.tclass = frame.tclass;
    h.inject(control, tagged_frame(BROADCAST, CPU_STATION, class_pcp(frame.tclass), 0x01,
                                   frame.stored, 5, frame.tclass));
  }
}

// Until every port's PORT_CELLS holds the cells that the model has queued for it
bool wait_queued(Harness& h, const std::string& test) {
  uint64_t start = h.now_ps();
  while (!h.stopped() && h.now_ps() - start < QUEUE_WAIT_NS * 1000) {
    bool queued = true;
    for (unsigned port = 0; port < h.ports() && queued; ++port) {
      uint32_t cells = h.read(KT_WINDOW_BM + KT_BM_PORT_CELLS(port));
      queued = cells == h.model().queued_cells(port);
    }
    if (queued) return true;
    h.run_ns(200);
  }
  h.error(test + ": the frames were not all queued within " + num(QUEUE_WAIT_NS / 1000) + " us");
  return false;
}

// Register writes, each posted as soon as the one before has its response, so they follow
// at the register bus's own pace. Returns the core edge of each write's handshake.
using Write = std::pair<uint32_t, uint32_t>;  // address, data

std::vector<uint64_t> back_to_back(Harness& h, const std::vector<Write>& writes) {
  std::vector<uint64_t> handshakes;
  for (const Write& write : writes) h.axil().post(true, write.first, write.second);
  uint64_t start = h.now_ps();
  while (handshakes.size() < writes.size()) {
    if (h.stopped() || h.now_ps() - start > 5000 * 1000) {
      h.axil().reset();
      break;
    }
    if (!h.axil().front_done()) {
      h.run_ns(1);
      continue;
    }
    AxilMaster::Access access = h.axil().take();
    if (access.response != 0) h.error("write of 0x" + hex(access.address) + " answered an error");
    handshakes.push_back(access.handshake_cycle);
  }
  return handshakes;
}

std::vector<uint64_t> underruns_now(Harness& h) {
  std::vector<uint64_t> counts;
  for (unsigned port = 0; port < h.ports(); ++port)
    counts.push_back(h.read64(port_reg(port, KT_PORT_TX_UNDERRUNS)));
  return counts;
}

// Frames of every port since the log index, as class/octets, and a bad frame's status
std::string port_frames(Harness& h, unsigned port, size_t log_from) {
  std::string text;
  for (size_t index = log_from; index < h.pin_log().size(); ++index) {
    const PinFrameLog& log = h.pin_log()[index];
    if (log.port != port) continue;
    text += " " + num(log.octets) + (log.express ? "E" : "P");
    if (log.status != RxStatus::Good) text += std::string("(") + to_string(log.status) + ")";
  }
  return text;
}

struct Totals {
  CounterSnapshot counters;
  regs::CpuCounters cpu;
  CpuPortCounts model_cpu;
  std::vector<uint64_t> underruns;
};

Totals totals_now(Harness& h) {
  return {snapshot(h), regs::cpu_counters(h), h.model().cpu_counts(), underruns_now(h)};
}

// Every port counter and CPU counter against the model, TX_UNDERRUNS 0 on every port
void check_totals(Harness& h, const std::string& test, const Totals& before) {
  std::vector<uint64_t> underruns = underruns_now(h);
  std::string text;
  for (unsigned port = 0; port < h.ports(); ++port) {
    uint64_t count = underruns[port] - before.underruns[port];
    text += " " + num(count);
    if (count != 0) h.error(test + ": port " + num(port) + " TX_UNDERRUNS counted " + num(count));
  }
  std::printf("%s: TX_UNDERRUNS by port:%s\n", test.c_str(), text.c_str());
  compare_counters(h, before.counters);
  compare_cpu_counters(h, before.cpu, before.model_cpu);
}

}  // namespace

// Four CPU frames wait behind closed gates on every port: a 189-octet pMAC frame of class 6
// to all six ports and three express frames. GATE_DEFAULT then opens the ports one after the
// other, one register write apart. Preemption is not active, so the pMAC frame goes out
// whole with SMD-E after the express frames ahead of it, and no transmit FIFO may run dry.
bool test_underrun_gate_default(Harness& h) {
  const std::string test = "underrun gate default";
  if (!set_up(h, test)) return false;
  Totals before = totals_now(h);
  size_t pins_from = h.pin_log().size();
  uint64_t matched_before = h.matched();
  h.record_pins(true);

  inject_burst(h);
  if (!wait_queued(h, test)) return false;
  std::vector<Write> opens;
  for (unsigned port = 0; port < h.ports(); ++port)
    opens.push_back({sched(KT_SCHED_GATE_DEFAULT(port)), 0xFF});
  std::vector<uint64_t> opened = back_to_back(h, opens);
  if (opened.size() != opens.size()) {
    h.error(test + ": a GATE_DEFAULT write timed out");
    return false;
  }
  h.drain(DELIVER_WAIT_NS);
  h.record_pins(false);

  std::string spacing;
  for (size_t index = 1; index < opened.size(); ++index)
    spacing += " " + num(opened[index] - opened[index - 1]);
  std::printf("%s: GATE_DEFAULT writes of ports 1 to %u took their handshakes%s core cycles "
              "after the one before\n",
              test.c_str(), h.ports() - 1, spacing.c_str());
  for (unsigned port = 0; port < h.ports(); ++port) {
    std::printf("%s: port %u sent%s\n", test.c_str(), port,
                port_frames(h, port, pins_from).c_str());
  }
  uint64_t delivered = h.matched() - matched_before;
  unsigned copies = burst_copies(h.ports());
  std::printf("%s: %llu of %u copies delivered, %u assertions of the design failed\n", test.c_str(),
              static_cast<unsigned long long>(delivered), copies, h.assertions());
  if (delivered != copies) h.error(test + ": " + num(copies - delivered) + " copies lost");
  check_totals(h, test, before);
  return h.errors() == 0;
}

// GATES OPENED BY LISTS

namespace {

constexpr unsigned LIST_ROUNDS = 20;
constexpr uint32_t OPEN_NS = 2000;        // every gate open, then closed for the rest
constexpr uint32_t LIST_CYCLE_NS = 1000000;
constexpr uint64_t ARM_MARGIN_NS = 700;   // for the base and arming writes of six ports
constexpr uint64_t SWITCH_WAIT_NS = 30;   // after the last base, before the next arming
constexpr unsigned OFFSET_MIN_NS = 1;
constexpr unsigned OFFSET_MAX_NS = 40;

// Copies of the round that never arrived are taken out of the model's streams, so that
// the next round's copies meet an empty stream, without the quiet time of a drain
void forget_lost(Harness& h, const std::string& test) {
  h.error(test + ": frames still expected:\n" + h.model().dump_outstanding());
  for (unsigned egress = 0; egress < h.ports(); ++egress) {
    for (unsigned tclass = 0; tclass < NUM_CLASSES; ++tclass) {
      std::deque<Expected>& stream = h.model().stream(egress, h.model().cpu_port(), tclass);
      for (const Expected& frame : stream) h.model().released(egress, frame);
      stream.clear();
    }
  }
}

// Arms the next round's list on every port, each base 1 to 40 ns after the one of the
// port before. The entries go to the administrative bank in the first two rounds only,
// because every switchover swaps the banks and both then hold the list.
std::vector<uint64_t> arm_round(Harness& h, const std::string& test, unsigned round) {
  std::uniform_int_distribution<unsigned> offset(OFFSET_MIN_NS, OFFSET_MAX_NS);
  std::vector<Write> writes;
  for (unsigned port = 0; port < h.ports() && round < 2; ++port) {
    writes.push_back({sched(KT_SCHED_ENTRY_INDEX(port)), 0});
    writes.push_back({sched(KT_SCHED_ENTRY_INTERVAL(port)), OPEN_NS});
    writes.push_back({sched(KT_SCHED_ENTRY_CTL(port)), 0xFF});
    writes.push_back({sched(KT_SCHED_ENTRY_INTERVAL(port)), LIST_CYCLE_NS - OPEN_NS});
    writes.push_back({sched(KT_SCHED_ENTRY_CTL(port)), 0x00});
    if (round == 0) {
      writes.push_back({sched(KT_SCHED_ADMIN_CYCLE_TIME(port)), LIST_CYCLE_NS});
      writes.push_back({sched(KT_SCHED_ADMIN_LENGTH(port)), 2});
    }
  }
  back_to_back(h, writes);

  std::vector<uint64_t> bases(h.ports());
  bases[0] = ptp_ns(h) + ARM_LEAD_NS + ARM_MARGIN_NS;
  for (unsigned port = 1; port < h.ports(); ++port) bases[port] = bases[port - 1] + offset(h.random());
  writes.clear();
  for (unsigned port = 0; port < h.ports(); ++port) {
    uint64_t seconds = bases[port] / NS_PER_SECOND;
    writes.push_back({sched(KT_SCHED_ADMIN_BASE_NS(port)),
                      static_cast<uint32_t>(bases[port] % NS_PER_SECOND)});
    writes.push_back({sched(KT_SCHED_ADMIN_BASE_SEC_LO(port)), static_cast<uint32_t>(seconds)});
    writes.push_back({sched(KT_SCHED_ADMIN_BASE_SEC_HI(port)), static_cast<uint32_t>(seconds >> 32)});
  }
  for (unsigned port = 0; port < h.ports(); ++port)
    writes.push_back({sched(KT_SCHED_GATE_CTL(port)), KT_SCHED_GATE_CTL_ARM});
  back_to_back(h, writes);
  for (unsigned port = 0; port < h.ports(); ++port) {
    uint32_t status = h.read(sched(KT_SCHED_GATE_STATUS(port)));
    if (!(status & KT_SCHED_GATE_STATUS_ARMED))
      h.error(test + ": port " + num(port) + " not armed, GATE_STATUS 0x" + hex(status));
  }
  return bases;
}

}  // namespace

// The same four frames in each of 20 rounds, released by a list on every port that opens
// every gate for 2 us and then closes them. Each port's base time lies 1 to 40 ns after the
// one of the port before it, drawn anew in every round. The next round's lists are armed as
// soon as every port has switched over, and its frames are queued once the gates have
// closed again.
bool test_underrun_gate_lists(Harness& h) {
  const std::string test = "underrun gate lists";
  if (!set_up(h, test)) return false;
  Totals before = totals_now(h);
  unsigned copies = burst_copies(h.ports());
  unsigned lost_rounds = 0;
  unsigned bad_rounds = 0;
  h.record_pins(true);

  inject_burst(h);
  if (!wait_queued(h, test)) return false;
  std::vector<uint64_t> bases = arm_round(h, test, 0);
  for (unsigned round = 0; round < LIST_ROUNDS && !h.stopped(); ++round) {
    size_t pins_from = h.pin_log().size();
    uint64_t matched_before = h.matched();
    std::vector<uint64_t> current = bases;
    run_to(h, current.back() + SWITCH_WAIT_NS);
    if (round + 1 < LIST_ROUNDS) bases = arm_round(h, test, round + 1);
    run_to(h, current.back() + OPEN_NS + SWITCH_WAIT_NS);
    uint64_t delivered = h.matched() - matched_before;
    if (delivered != copies) forget_lost(h, test);

    // Ports that ended a frame on the pins with an error, TX_UNDERRUNS is read at the end
    std::string ports_hit;
    for (unsigned port = 0; port < h.ports(); ++port) {
      bool bad = false;
      for (size_t index = pins_from; index < h.pin_log().size(); ++index) {
        const PinFrameLog& log = h.pin_log()[index];
        bad = bad || (log.port == port && log.status != RxStatus::Good);
      }
      if (bad) ports_hit += " " + num(port) + ":" + port_frames(h, port, pins_from);
    }
    std::string spacing;
    for (unsigned port = 1; port < h.ports(); ++port)
      spacing += " " + num(current[port] - current[port - 1]);
    bool lost = delivered != copies;
    lost_rounds += lost;
    bad_rounds += !ports_hit.empty();
    if (lost || !ports_hit.empty()) {
      h.error(test + ": round " + num(round) + ", bases" + spacing + " ns apart: " +
              num(copies - std::min<uint64_t>(delivered, copies)) + " copies lost, bad frame on" +
              (ports_hit.empty() ? std::string(" no port") : ports_hit));
    }
    std::printf("%s: round %u, bases%s ns apart, %llu of %u copies delivered%s\n", test.c_str(),
                round, spacing.c_str(), static_cast<unsigned long long>(delivered), copies,
                ports_hit.empty() ? "" : ", a bad frame on the pins");
    if (round + 1 < LIST_ROUNDS) {
      inject_burst(h);
      if (!wait_queued(h, test)) return false;
      if (ptp_ns(h) >= bases.front())
        h.error(test + ": round " + num(round + 1) + " was queued after its first base time");
    }
  }
  std::vector<Write> stops;
  for (unsigned port = 0; port < h.ports(); ++port)
    stops.push_back({sched(KT_SCHED_GATE_CTL(port)), KT_SCHED_GATE_CTL_STOP});
  back_to_back(h, stops);
  h.drain(DELIVER_WAIT_NS);
  h.record_pins(false);
  std::printf("%s: %u rounds, %u lost a copy, %u with a bad frame on the pins, %u assertions of "
              "the design failed\n",
              test.c_str(), LIST_ROUNDS, lost_rounds, bad_rounds, h.assertions());
  check_totals(h, test, before);
  return h.errors() == 0;
}

}  // namespace kt

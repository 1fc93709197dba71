#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "kt_gcl_model.h"
#include "kt_regs.h"
#include "kt_sched_access.h"
#include "kt_switch_regs.h"
#include "kt_tests.h"

namespace kt {

namespace {

constexpr uint16_t ETHERTYPE_TEST = 0x88B5;
constexpr unsigned MESSAGE_LIMIT = 12;
constexpr uint32_t ARM_FLAGS = KT_SCHED_GATE_STATUS_RUNNING | KT_SCHED_GATE_STATUS_ARMED |
                               KT_SCHED_GATE_STATUS_ERR_PAST | KT_SCHED_GATE_STATUS_ERR_CONFIG |
                               KT_SCHED_GATE_STATUS_ERR_BUSY | KT_SCHED_GATE_STATUS_STEP_STOP;

std::vector<uint8_t> tagged(unsigned dest, unsigned src, unsigned tclass, size_t stored) {
  return tagged_frame(Harness::station(dest), Harness::station(src), class_pcp(tclass), 0x01, stored,
                      3, tclass);
}

// First core edge in [low, high] whose T(n) reaches the time, high + 1 if none does
uint64_t reach_edge(const PtpClock& clock, PtpUnits time, uint64_t low, uint64_t high) {
  while (low <= high) {
    uint64_t middle = low + (high - low) / 2;
    if (clock.value(middle) >= time) {
      if (middle == low) return middle;
      high = middle;
    } else {
      low = middle + 1;
    }
  }
  return low;
}

}  // namespace

// HOLD BOUND

namespace {

constexpr uint32_t BOUND_GUARD_NS = 384;
constexpr uint64_t BLOCK_NS = 2500;
constexpr uint32_t BOUND_WINDOW_NS = 300;
constexpr uint8_t WINDOW_GATES = 0x80;
constexpr uint8_t OPEN_GATES = 0xFF;
constexpr uint8_t TOGGLE_GATES = 0xBF;  // class 6 closed, so every entry changes the gates
constexpr unsigned BOUND_CLASS = 0;
constexpr size_t BOUND_FRAME = 1500;

// HOLD rises on time when at most seven entries start after H less six core cycles and
// before W (doc/sched.rst)
constexpr unsigned HOLD_BOUND_ENTRIES = 7;
constexpr uint64_t HOLD_SPAN_NS = 16;  // an entry that starts more than this before H is out

// Start of the entry in effect at H, before H, one value per block. Up to 16 ns that entry
// is inside the span and its refill meets the three edges before H.
const uint32_t BOUND_LEADS_NS[] = {0, 3, 6, 9, 12, 16, 17, 20, 30};
constexpr unsigned BOUND_BLOCKS = sizeof BOUND_LEADS_NS / sizeof BOUND_LEADS_NS[0];

// Entries of the run that can lead up to the entry in effect at H. At 9 ns each they last
// more than three core cycles, so the reader keeps up with the walker through them.
constexpr uint32_t SHORT_ENTRY_NS = 9;

// One block per lead: a release, a run of short entries, the entry in effect at H, the
// entries up to W that make span entries in the span, a zero interval where asked, and the
// window
std::vector<GateEntry> bound_entries(unsigned span, bool zero_ahead, unsigned short_run) {
  std::vector<GateEntry> entries;
  for (uint32_t lead : BOUND_LEADS_NS) {
    unsigned inside = 0;  // the entry in effect at H and the run, in the span
    for (unsigned index = 0; index <= short_run; ++index)
      inside += lead + index * SHORT_ENTRY_NS <= HOLD_SPAN_NS;
    unsigned between = span - inside;
    uint32_t step = BOUND_GUARD_NS / (between + 1);
    uint32_t run = short_run * SHORT_ENTRY_NS;
    uint32_t before =
        static_cast<uint32_t>(BLOCK_NS) - BOUND_WINDOW_NS - BOUND_GUARD_NS - lead - run;
    entries.push_back(entry(OPEN_GATES, GateOp::SetAndRelease, before));
    for (unsigned index = 0; index < short_run; ++index)
      entries.push_back(
          entry(index % 2 ? OPEN_GATES : TOGGLE_GATES, GateOp::SetGates, SHORT_ENTRY_NS));
    uint8_t gates = short_run % 2 ? OPEN_GATES : TOGGLE_GATES;
    entries.push_back(entry(gates, GateOp::SetGates, lead + step));
    for (unsigned index = 1; index <= between; ++index) {
      uint32_t interval = index < between ? step : BOUND_GUARD_NS - between * step;
      uint8_t gates = (index + short_run) % 2 ? OPEN_GATES : TOGGLE_GATES;
      entries.push_back(entry(gates, GateOp::SetGates, interval));
    }
    if (zero_ahead) entries.push_back(entry(OPEN_GATES, GateOp::SetGates, 0));
    entries.push_back(entry(WINDOW_GATES, GateOp::SetAndHold, BOUND_WINDOW_NS));
  }
  return entries;
}

// The list's entries, posted at once so that they go at the register bus's own pace
void post_list(Harness& h, unsigned port, const std::vector<GateEntry>& entries) {
  size_t posted = 1;
  h.axil().post(true, sched(KT_SCHED_ENTRY_INDEX(port)), 0);
  for (const GateEntry& item : entries) {
    h.axil().post(true, sched(KT_SCHED_ENTRY_INTERVAL(port)), item.interval);
    h.axil().post(true, sched(KT_SCHED_ENTRY_CTL(port)),
                  item.gates | (static_cast<uint32_t>(item.op) << KT_SCHED_ENTRY_CTL_OP_SHIFT));
    posted += 2;
  }
  for (size_t done = 0; done < posted; ++done) {
    if (!h.run_until([&] { return h.axil().front_done(); }, 5000)) {
      h.error("entry writes of port " + std::to_string(port) + " timed out");
      h.axil().reset();
      return;
    }
    if (h.axil().take().response != 0)
      h.error("an entry write of port " + std::to_string(port) + " failed");
  }
}

struct HoldRise {
  uint64_t window = 0;     // W, ns
  unsigned span = 0;       // entries after H less six core cycles and before W
  uint32_t lead = 0;       // H less the start of the entry in effect at H
  int64_t late = 0;        // expected rise less the edge that reaches H
  int64_t offset = 0;      // seen rise less the expected one
  uint64_t rise_edge = 0;  // expected
  bool seen = false;
  unsigned rises = 0;      // rises from the fall before up to W
};

// For every window of the model within the edges, the edge at which HOLD must rise and the
// rise in the trace
std::vector<HoldRise> hold_rises(Harness& h, unsigned port, const GclModel& model,
                                 uint64_t from_edge, uint64_t to_edge) {
  const PtpClock& clock = h.time_model().clock();
  std::vector<std::pair<uint64_t, bool>> edges;
  bool level = false;
  for (const SchedSample& sample : h.sched_samples(port)) {
    if (sample.edge > to_edge) break;
    if (sample.hold != level && sample.edge > from_edge) edges.push_back({sample.edge, sample.hold});
    level = sample.hold;
  }
  std::vector<HoldRise> rises;
  uint64_t after_edge = from_edge;
  for (const GclModel::Window& window : model.windows()) {
    uint64_t hold = window.start - model.guard_band();
    uint64_t hold_edge = reach_edge(clock, ns_units(hold), from_edge, to_edge);
    uint64_t read = model.entry_back(window, LOOKAHEAD_ENTRIES);
    uint64_t read_edge = reach_edge(clock, ns_units(read), from_edge, to_edge);
    uint64_t window_edge = reach_edge(clock, ns_units(window.start), from_edge, to_edge);
    uint64_t end_edge = window.end == SCHED_NEVER
                            ? to_edge + 1
                            : reach_edge(clock, ns_units(window.end), from_edge, to_edge);
    if (read_edge <= from_edge + 8 || end_edge > to_edge) {
      after_edge = std::max(after_edge, end_edge);
      continue;
    }
    HoldRise rise;
    rise.window = window.start;
    rise.span = model.entries_before(window, hold - HOLD_SPAN_NS - 1);
    rise.lead = static_cast<uint32_t>(hold - model.segment_at(ns_units(hold)).start);
    rise.rise_edge = std::max(hold_edge, read_edge + HOLD_READ_EDGES);
    rise.late = static_cast<int64_t>(rise.rise_edge) - static_cast<int64_t>(hold_edge);
    for (const auto& edge : edges) {
      if (edge.first <= after_edge || !edge.second) continue;
      if (edge.first > window_edge + 1) break;
      if (!rise.seen) {
        rise.offset = static_cast<int64_t>(edge.first) - static_cast<int64_t>(rise.rise_edge);
        rise.seen = true;
      }
      ++rise.rises;
    }
    rises.push_back(rise);
    after_edge = end_edge + 1;
  }
  return rises;
}

// Gate changes and HOLD falls of the model within one edge of the edge that reaches them,
// and no other change of the gates in the trace
unsigned check_gates_and_falls(Harness& h, unsigned port, const GclModel& model,
                               uint64_t from_edge, uint64_t to_edge, const std::string& what,
                               unsigned* failures) {
  const PtpClock& clock = h.time_model().clock();
  PtpUnits low = clock.value(from_edge + 1);
  PtpUnits high = clock.value(to_edge - 2);
  auto fail = [&](const std::string& text) {
    if (++*failures <= MESSAGE_LIMIT) h.error(what + ", port " + std::to_string(port) + text);
  };
  unsigned checked = 0;
  for (bool hold : {false, true}) {
    std::vector<std::pair<uint64_t, unsigned>> expected;
    if (hold) {
      for (const GclModel::Edge& edge : model.hold_edges()) {
        if (!edge.level) expected.push_back({edge.time, 0});
      }
    } else {
      for (const GclModel::Change& change : model.gate_changes())
        expected.push_back({change.time, change.gates});
    }
    std::vector<std::pair<uint64_t, unsigned>> seen;
    unsigned last = 0;
    bool known = false;
    for (const SchedSample& sample : h.sched_samples(port)) {
      unsigned value = hold ? sample.hold : sample.gates;
      if (sample.edge <= from_edge) {
        last = value;
        known = true;
        continue;
      }
      if (sample.edge > to_edge) break;
      if (known && value == last) continue;
      if (!hold || value == 0) seen.push_back({sample.edge, value});
      last = value;
      known = true;
    }
    size_t next = 0;
    for (const auto& change : expected) {
      PtpUnits time = ns_units(change.first);
      if (time <= low || time > high) continue;
      ++checked;
      if (next >= seen.size()) {
        fail(std::string(hold ? ": no HOLD fall" : ": no gate change") + " for " +
             std::to_string(change.first) + " ns");
        continue;
      }
      uint64_t edge = seen[next].first;
      int64_t offset = static_cast<int64_t>(edge) -
                       static_cast<int64_t>(reach_edge(clock, time, from_edge, to_edge));
      if (seen[next].second != change.second || offset < -1 || offset > 1) {
        fail(std::string(hold ? ": HOLD fall" : ": gates 0x" + hex(change.second)) + " at " +
             std::to_string(change.first) + " ns seen " + std::to_string(offset) +
             " edges from the edge that reaches it" +
             (hold ? "" : ", value 0x" + hex(seen[next].second)));
      }
      ++next;
    }
    for (; next < seen.size(); ++next) {
      if (clock.value(seen[next].first) > high) break;
      fail(std::string(hold ? ": HOLD fall" : ": gate change") + " after edge " +
           std::to_string(seen[next].first) + " that the model does not have");
    }
  }
  return checked;
}

struct BoundPins {
  unsigned frames = 0;
  unsigned failures = 0;
  unsigned windows_cut = 0;  // windows with a preemptable frame cut after H and resumed after
  double slowest_ns = 0;     // HOLD rise to the end of the last preemptable octet
};

// Frames of a port against the fit rule and its windows. From the edge at which HOLD must
// rise, and one edge later, no preemptable mPacket may start after TX_LEAD_NS and every one
// must end within GUARD_BAND_MIN.
BoundPins check_bound_pins(Harness& h, unsigned port, const GclModel& model,
                           const std::vector<HoldRise>& rises,
                           const std::map<uint64_t, unsigned>& classes, const std::string& what) {
  BoundPins result;
  PinsChecker checker(model, true, 0);
  const PtpClock& clock = h.time_model().clock();
  std::vector<bool> cut(rises.size(), false);
  auto fail = [&](const std::string& text) {
    if (++result.failures <= MESSAGE_LIMIT)
      h.error(what + ", port " + std::to_string(port) + ": " + text);
  };
  for (const PinFrameLog& log : h.pin_log()) {
    if (log.port != port) continue;
    auto known = classes.find(log.id);
    if (known == classes.end() || log.mpackets.size() != log.fragments) {
      fail("frame " + hex(log.id) + " not sent by the test or with fragments unmatched at the pins");
      continue;
    }
    PinFrame frame;
    frame.id = log.id;
    frame.tclass = known->second;
    frame.preemptable = !((h.model().port(port).express_classes >> frame.tclass) & 1u);
    frame.stored_octets = log.octets;
    for (const PinMpacketTimes& times : log.mpackets) {
      PinMpacket mpacket;
      mpacket.kind = times.smd == SmdKind::S   ? PinKind::Start
                     : times.smd == SmdKind::C ? PinKind::Continuation
                                               : PinKind::Express;
      mpacket.first = clock.at(times.first_fs);
      mpacket.last = clock.at(times.last_fs);
      frame.mpackets.push_back(mpacket);
    }
    ++result.frames;
    for (const std::string& failure : checker.check(frame)) fail(failure);
    if (!frame.preemptable) continue;
    for (size_t index = 0; index < rises.size(); ++index) {
      const HoldRise& rise = rises[index];
      PtpUnits hold = clock.value(rise.rise_edge + 1);
      PtpUnits window = ns_units(rise.window);
      for (size_t part = 0; part < frame.mpackets.size(); ++part) {
        const PinMpacket& mpacket = frame.mpackets[part];
        PtpUnits end = mpacket.last + octet_units(1);
        if (mpacket.first >= window || end <= clock.value(rise.rise_edge)) continue;
        if (mpacket.first > hold + ns_units(TX_LEAD_NS)) {
          fail("preemptable mPacket of frame " + hex(frame.id) + " starts " +
               std::to_string(ns_of_units(mpacket.first - hold)) + " ns after HOLD rose for " +
               std::to_string(rise.window) + " ns");
        }
        double reaction = ns_of_units(end) - ns_of_units(hold);
        result.slowest_ns = std::max(result.slowest_ns, reaction);
        if (end > hold + units_of_ns(223.2)) {
          fail("preemptable mPacket of frame " + hex(frame.id) + " ends " + std::to_string(reaction) +
               " ns after HOLD rose for " + std::to_string(rise.window) + " ns");
        }
        if (part + 1 < frame.mpackets.size() && end > clock.value(rise.rise_edge)) cut[index] = true;
      }
    }
  }
  result.windows_cut = static_cast<unsigned>(std::count(cut.begin(), cut.end(), true));
  return result;
}

struct BoundCase {
  unsigned port;
  unsigned source;
  unsigned span;
  bool zero_ahead;
  unsigned short_run;
  unsigned cut_windows;  // windows at least with a frame cut by HOLD on the pins
  const char* name;
};

// Each case's port runs blocks that put the entry before H at another lead. HOLD must rise
// at the later of the edge that reaches H and the sixth edge after entry k - 8 takes effect,
// and fall at the window's end. Every port is kept busy with preemptable frames, so HOLD
// cuts one on the pins ahead of most windows, and the pins must show HOLD's effect from the
// edge at which it rises.
bool hold_bound_run(Harness& h, const std::string& test, const std::vector<BoundCase>& cases) {
  if (!bring_up_stations(h, true)) return false;
  if (!trace_present(h)) return false;
  for (const BoundCase& item : cases) {
    if (item.port >= h.ports() || item.source >= h.ports()) {
      h.error(test + " needs " + std::to_string(std::max(item.port, item.source) + 1) + " ports");
      return false;
    }
  }
  const unsigned count = static_cast<unsigned>(cases.size());
  std::vector<GclModel> models(count);
  std::map<uint64_t, unsigned> classes;
  for (unsigned index = 0; index < count; ++index) {
    h.write(sched(KT_SCHED_GUARD_BAND(cases[index].port)), BOUND_GUARD_NS);
    models[index].set_guard_band(BOUND_GUARD_NS);
  }
  regs::apply(h);
  uint64_t drops_before = regs::drops(h).losses();

  uint64_t cycle = BLOCK_NS * BOUND_BLOCKS;
  std::vector<GateList> lists(count);
  for (unsigned index = 0; index < count; ++index) {
    lists[index].entries =
        bound_entries(cases[index].span, cases[index].zero_ahead, cases[index].short_run);
    lists[index].cycle = cycle;
    post_list(h, cases[index].port, lists[index].entries);
  }
  uint64_t base = round_up(ptp_ns(h) + 8000, 1000);
  for (unsigned index = 0; index < count; ++index) {
    unsigned port = cases[index].port;
    lists[index].base = base;
    set_base(h, port, base, cycle, static_cast<uint32_t>(lists[index].entries.size()));
    h.write(sched(KT_SCHED_GATE_CTL(port)), KT_SCHED_GATE_CTL_ARM);
    uint32_t status = h.read(sched(KT_SCHED_GATE_STATUS(port)));
    if ((status & ARM_FLAGS) != KT_SCHED_GATE_STATUS_ARMED)
      h.error("port " + std::to_string(port) + ": list not armed, GATE_STATUS 0x" + hex(status));
    models[index].switchover(lists[index]);
    models[index].build(base + 3 * cycle);
  }

  // A preemptable backlog at every port from a little before the base time to the end
  h.record_pins(true);
  run_to(h, base - 4000);
  uint64_t from_edge = h.core_cycles();
  unsigned frames = static_cast<unsigned>((cycle + 5000) / 1200) + 1;
  for (unsigned index = 0; index < frames; ++index) {
    for (const BoundCase& item : cases) {
      uint64_t id =
          h.send(item.source, tagged(item.port, item.source, BOUND_CLASS, BOUND_FRAME), false);
      classes[id] = BOUND_CLASS;
    }
  }
  run_to(h, base + cycle + 500);
  uint64_t to_edge = h.core_cycles();
  h.drain(100000);
  h.record_pins(false);

  for (unsigned index = 0; index < count; ++index) {
    const BoundCase& item = cases[index];
    const GclModel& model = models[index];
    std::string what = test + " " + item.name;
    std::vector<HoldRise> rises = hold_rises(h, item.port, model, from_edge, to_edge);
    unsigned failures = 0;
    std::string table;
    for (const HoldRise& rise : rises) {
      table += " " + std::to_string(rise.lead) + ":" + std::to_string(rise.late);
      if (rise.span != item.span) {
        h.error(what + ": the model has " + std::to_string(rise.span) +
                " entries in the span of the window at " + std::to_string(rise.window) + " ns");
      }
      if (!rise.seen) {
        table += "/none";
        if (++failures <= MESSAGE_LIMIT)
          h.error(what + ": no HOLD rise before the window at " + std::to_string(rise.window) +
                  " ns");
        continue;
      }
      if (rise.offset != 0) table += "/" + std::to_string(rise.offset);
      if (rise.offset < -1 || rise.offset > 1 || rise.rises != 1) {
        if (++failures <= MESSAGE_LIMIT) {
          h.error(what + ": HOLD for the window at " + std::to_string(rise.window) + " ns rose " +
                  std::to_string(rise.offset) + " edges from the edge at which it must, " +
                  std::to_string(rise.late) + " edges after H is reached (lead " +
                  std::to_string(rise.lead) + " ns, " + std::to_string(rise.rises) + " rises)");
        }
      }
    }
    unsigned changes =
        check_gates_and_falls(h, item.port, model, from_edge, to_edge, what, &failures);
    BoundPins pins = check_bound_pins(h, item.port, model, rises, classes, what);
    std::printf("%s: port %u, %zu windows; lead:edges after H that HOLD must rise/seen off that "
                "where not 0:%s\n",
                what.c_str(), item.port, rises.size(), table.c_str());
    std::printf("%s: port %u, %u gate changes and HOLD falls checked, %u off; %u frames at the "
                "pins, %u failures, a frame cut by HOLD ahead of %u windows, last preemptable "
                "octet %.1f ns after HOLD at most\n",
                what.c_str(), item.port, changes, failures, pins.frames, pins.failures,
                pins.windows_cut, pins.slowest_ns);
    if (rises.size() < BOUND_BLOCKS)
      h.error(what + ": only " + std::to_string(rises.size()) + " windows checked");
    if (pins.windows_cut < item.cut_windows) {
      h.error(what + ": HOLD cut a frame on the pins ahead of only " +
              std::to_string(pins.windows_cut) + " windows");
    }
  }
  if (h.skipped() != 0) h.error(std::to_string(h.skipped()) + " frames lost");
  uint64_t drops = regs::drops(h).losses() - drops_before;
  if (drops != 0) h.error(std::to_string(drops) + " frames dropped by the buffer manager");
  return h.errors() == 0;
}

}  // namespace

// Seven entries in the span on port 1, eight on port 2, and seven on port 4 behind a run of
// eight short entries. The short entries cut the fit checks' horizon to the entry in effect
// at H, so on port 4 a frame is seldom on the wire when HOLD rises.
bool test_hold_bound(Harness& h) {
  return hold_bound_run(
      h, "gate hold bound",
      {{1, 0, HOLD_BOUND_ENTRIES, false, 0, BOUND_BLOCKS / 2, "at the bound"},
       {2, 3, HOLD_BOUND_ENTRIES + 1, false, 0, BOUND_BLOCKS / 2, "past the bound"},
       {4, 5, HOLD_BOUND_ENTRIES, false, 8, 1, "at the bound behind short entries"}});
}

// Seven entries in the span and an entry of interval zero just before the window's entry.
// The zero entry is not counted, so HOLD must rise as at the bound.
bool test_hold_bound_zero(Harness& h) {
  return hold_bound_run(h, "gate hold bound zero",
                        {{1, 0, HOLD_BOUND_ENTRIES, true, 0, BOUND_BLOCKS / 2,
                          "at the bound with a zero interval"}});
}

// ZERO INTERVALS

namespace {

constexpr unsigned ZERO_PORT = 1;
constexpr uint64_t ZERO_LEAD_NS = 8000;  // base time ahead of the arming
constexpr uint64_t ZERO_AHEAD_CYCLE_NS = 3805;
constexpr unsigned ZERO_AHEAD_CYCLES = 4;
constexpr uint8_t ZERO_DEFAULT = 0xA5;  // none of the gate states of the all-zero list
constexpr uint32_t IRQ_SWITCHOVER = KT_SCHED_EVENT_SWITCHOVER << KT_HOST_IRQ_SCHED_SHIFT;
constexpr uint32_t GATE_ERRORS = KT_SCHED_GATE_STATUS_ERR_PAST | KT_SCHED_GATE_STATUS_ERR_CONFIG |
                                 KT_SCHED_GATE_STATUS_ERR_BUSY | KT_SCHED_GATE_STATUS_STEP_STOP;

// Entries 2 to 8 of 15 ns each lead up to an entry of interval zero and the window. Counting
// only entries whose interval is not zero, entry 1 is the eighth before the window's entry.
std::vector<GateEntry> zero_ahead_entries() {
  std::vector<GateEntry> entries = {entry(0x01, GateOp::SetGates, 1000),
                                    entry(0x02, GateOp::SetGates, 200)};
  for (unsigned index = 2; index <= 8; ++index)
    entries.push_back(entry(static_cast<uint8_t>(1u << (index % 8)), GateOp::SetGates, 15));
  entries.push_back(entry(0x77, GateOp::SetGates, 0));
  entries.push_back(entry(0x80, GateOp::SetAndHold, 300));
  entries.push_back(entry(0x7F, GateOp::SetAndRelease, 2000));
  return entries;
}

// Arms a list on the port with a base ZERO_LEAD_NS ahead and expects it armed
void arm_zero_list(Harness& h, const std::string& what, GateList& list) {
  post_list(h, ZERO_PORT, list.entries);
  list.base = round_up(ptp_ns(h) + ZERO_LEAD_NS, 1000);
  set_base(h, ZERO_PORT, list.base, list.cycle, static_cast<uint32_t>(list.entries.size()));
  h.write(sched(KT_SCHED_GATE_CTL(ZERO_PORT)), KT_SCHED_GATE_CTL_ARM);
  uint32_t status = h.read(sched(KT_SCHED_GATE_STATUS(ZERO_PORT)));
  if ((status & ARM_FLAGS) != KT_SCHED_GATE_STATUS_ARMED)
    h.error(what + ": list not armed, GATE_STATUS 0x" + hex(status));
}

// Steps edge by edge from before the base time until irq rises, at most 150 ns past it.
// Returns the edge at which it was first seen high less the edge that reaches the base
// time, or INT64_MIN if it stayed low.
int64_t irq_rise(Harness& h, uint64_t base) {
  uint64_t from_edge = h.core_cycles();
  uint64_t seen = 0;
  while (!h.stopped() && ptp_ns(h) < base + 150) {
    h.run_ns(1);
    if (h.top()->irq) {
      seen = h.core_cycles();
      break;
    }
  }
  if (seen == 0) return INT64_MIN;
  uint64_t reach = reach_edge(h.time_model().clock(), ns_units(base), from_edge, h.core_cycles());
  return static_cast<int64_t>(seen) - static_cast<int64_t>(reach);
}

}  // namespace

// The window's SET_AND_HOLD entry follows an entry of interval zero, and entry k - 8, counting
// only entries whose interval is not zero, starts 17 ns before H with a guard band of 288 ns
// and 20 ns before it with 285 ns. HOLD must rise at the edge at which H is reached in every
// cycle of the list, and the gate changes and HOLD falls must land within one edge.
bool test_hold_zero_ahead(Harness& h) {
  const std::string test = "hold zero ahead";
  if (!bring_up_stations(h, false)) return false;
  if (!trace_present(h)) return false;
  for (uint32_t guard : {288u, 285u}) {
    std::string what = test + ", guard band " + std::to_string(guard) + " ns";
    h.write(sched(KT_SCHED_GUARD_BAND(ZERO_PORT)), guard);
    regs::apply(h);
    GclModel model;
    model.set_guard_band(guard);
    GateList list;
    list.entries = zero_ahead_entries();
    list.cycle = ZERO_AHEAD_CYCLE_NS;
    arm_zero_list(h, what, list);
    model.switchover(list);
    uint64_t end = list.base + ZERO_AHEAD_CYCLES * list.cycle;
    model.build(end);

    run_to(h, list.base - 2000);
    uint64_t from_edge = h.core_cycles();
    run_to(h, end);
    uint64_t to_edge = h.core_cycles();
    h.write(sched(KT_SCHED_GATE_CTL(ZERO_PORT)), KT_SCHED_GATE_CTL_STOP);

    std::vector<HoldRise> rises = hold_rises(h, ZERO_PORT, model, from_edge, to_edge);
    unsigned failures = 0;
    std::string table;
    for (const HoldRise& rise : rises) {
      uint64_t back = 0;
      for (const GclModel::Window& window : model.windows()) {
        if (window.start == rise.window)
          back = rise.window - guard - model.entry_back(window, LOOKAHEAD_ENTRIES);
      }
      table += " " + std::to_string(back) + ":" + std::to_string(rise.late);
      if (rise.late != 0) {
        h.error(what + ": by the rule HOLD for the window at " + std::to_string(rise.window) +
                " ns rises " + std::to_string(rise.late) + " edges after H, so the list is not the "
                "one intended");
      }
      if (!rise.seen) {
        table += "/none";
        if (++failures <= MESSAGE_LIMIT)
          h.error(what + ": no HOLD rise before the window at " + std::to_string(rise.window) + " ns");
        continue;
      }
      table += "/" + std::to_string(rise.offset);
      if (rise.offset < -1 || rise.offset > 1 || rise.rises != 1) {
        if (++failures <= MESSAGE_LIMIT) {
          h.error(what + ": HOLD for the window at " + std::to_string(rise.window) + " ns rose " +
                  std::to_string(rise.offset) + " edges after the edge at which H is reached (" +
                  std::to_string(rise.rises) + " rises)");
        }
      }
    }
    unsigned changes = check_gates_and_falls(h, ZERO_PORT, model, from_edge, to_edge, what, &failures);
    std::printf("%s: %zu windows; entry k - 8 before H (ns):edges after H by the rule/edges "
                "seen after H:%s; %u gate changes and HOLD falls checked, %u failures\n",
                what.c_str(), rises.size(), table.c_str(), changes, failures);
    if (rises.size() != ZERO_AHEAD_CYCLES)
      h.error(what + ": " + std::to_string(rises.size()) + " windows checked, not " +
              std::to_string(ZERO_AHEAD_CYCLES));
    h.run_ns(500);
  }
  return h.errors() == 0;
}

// A list whose three entries all have an interval of zero, armed with cycle times of 500 and
// 3,000 ns. The banks must swap at the base time: RUNNING and the switchover event in the
// first reads after it, the administrative bank open to entry writes, and the gates and HOLD
// untouched by the new list.
bool test_gate_zero_list(Harness& h) {
  const std::string test = "gate zero list";
  if (!bring_up_stations(h, false)) return false;
  if (!trace_present(h)) return false;
  const uint32_t status_address = sched(KT_SCHED_GATE_STATUS(ZERO_PORT));
  GclModel model;
  h.write(sched(KT_SCHED_GATE_DEFAULT(ZERO_PORT)), ZERO_DEFAULT);
  model.set_default(ptp_ns(h), ZERO_DEFAULT);
  regs::irq_enable(h, IRQ_SWITCHOVER);

  // The edge at which irq rises after the switchover of a list with an entry that is not
  // zero, which the zero lists must meet
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_STATUS, 0xFFFFFFFFu);
  GateList reference;
  reference.entries = {entry(0x3C, GateOp::SetGates, 1000)};
  reference.cycle = 1000;
  arm_zero_list(h, test + ", reference list", reference);
  model.switchover(reference);
  run_to(h, reference.base - 300);
  int64_t reference_irq = irq_rise(h, reference.base);
  h.write(sched(KT_SCHED_GATE_CTL(ZERO_PORT)), KT_SCHED_GATE_CTL_STOP);
  model.stop(ptp_ns(h));
  if (reference_irq == INT64_MIN) {
    h.error(test + ": irq did not rise after the switchover of a list with an entry of 1,000 ns");
    return false;
  }
  std::printf("%s: irq rose %lld edges after the edge that reaches the base time of a list "
              "with an entry of 1,000 ns\n",
              test.c_str(), static_cast<long long>(reference_irq));
  h.run_ns(500);

  for (uint64_t cycle : {500u, 3000u}) {
    std::string what = test + ", cycle " + std::to_string(cycle) + " ns";
    h.write(KT_WINDOW_HOST + KT_HOST_IRQ_STATUS, 0xFFFFFFFFu);
    uint32_t bank = h.read(status_address) & KT_SCHED_GATE_STATUS_OPER_BANK;
    GateList list;
    list.entries = {entry(0x0F, GateOp::SetGates, 0), entry(0xF0, GateOp::SetAndHold, 0),
                    entry(0x33, GateOp::SetAndRelease, 0)};
    list.cycle = cycle;
    arm_zero_list(h, what, list);
    model.switchover(list);

    run_to(h, list.base - 2000);
    uint64_t from_edge = h.core_cycles();
    run_to(h, list.base - 300);
    uint32_t before = h.read(status_address);
    if ((before & ARM_FLAGS) != KT_SCHED_GATE_STATUS_ARMED)
      h.error(what + ": GATE_STATUS 0x" + hex(before) + " just before the base time, not ARMED");
    int64_t irq_edge = irq_rise(h, list.base);
    if (irq_edge == INT64_MIN) {
      h.error(what + ": irq still low 150 ns after the base time");
    } else if (irq_edge < reference_irq - 1 || irq_edge > reference_irq + 1) {
      h.error(what + ": irq rose " + std::to_string(irq_edge) + " edges after the edge that "
              "reaches the base time, the reference list " + std::to_string(reference_irq));
    }
    uint32_t after = h.read(status_address);
    uint32_t irq = regs::irq_status(h);
    run_to(h, list.base + 3000);
    uint32_t later = h.read(status_address);
    uint64_t to_edge = h.core_cycles();
    uint32_t later_irq = regs::irq_status(h);

    // The administrative bank takes an entry once the list has switched over
    h.write(sched(KT_SCHED_ENTRY_INDEX(ZERO_PORT)), 0);
    h.write(sched(KT_SCHED_ENTRY_INTERVAL(ZERO_PORT)), 1000);
    h.write(sched(KT_SCHED_ENTRY_CTL(ZERO_PORT)), 0xFF);
    uint32_t written = h.read(status_address);
    h.write(sched(KT_SCHED_GATE_CTL(ZERO_PORT)), KT_SCHED_GATE_CTL_STOP);
    model.stop(ptp_ns(h));
    h.write(status_address, GATE_ERRORS);

    std::printf("%s: GATE_STATUS 0x%08x before the base time, 0x%08x 150 ns and 0x%08x 3 us "
                "after it, IRQ_STATUS 0x%08x and 0x%08x, 0x%08x after an entry write\n",
                what.c_str(), before, after, later, irq, later_irq, written);
    uint32_t want = KT_SCHED_GATE_STATUS_RUNNING | (bank ^ KT_SCHED_GATE_STATUS_OPER_BANK);
    uint32_t state = ARM_FLAGS | KT_SCHED_GATE_STATUS_OPER_BANK | KT_SCHED_GATE_STATUS_HOLD;
    const std::pair<uint32_t, const char*> reads[2] = {{after, "150 ns"}, {later, "3 us"}};
    for (const auto& read : reads) {
      if ((read.first & state) != want) {
        h.error(what + ": GATE_STATUS 0x" + hex(read.first) + " " + read.second + " after the base "
                "time, RUNNING with OPER_BANK 0x" + hex(want & KT_SCHED_GATE_STATUS_OPER_BANK) +
                " expected");
      }
      if (((read.first & KT_SCHED_GATE_STATUS_GATES_MASK) >> KT_SCHED_GATE_STATUS_GATES_SHIFT) !=
          ZERO_DEFAULT) {
        h.error(what + ": GATE_STATUS 0x" + hex(read.first) + " " + read.second +
                " after the base time shows gates other than GATE_DEFAULT");
      }
    }
    if (!(irq & IRQ_SWITCHOVER))
      h.error(what + ": no switchover event in IRQ_STATUS 0x" + hex(irq) + " after the base time");
    if (written & KT_SCHED_GATE_STATUS_ERR_BUSY)
      h.error(what + ": an entry write after the base time was refused with ERR_BUSY");

    // Gates and HOLD of the trace against the model, which has the default throughout
    model.build(list.base + 4000);
    unsigned failures = 0;
    unsigned changes = check_gates_and_falls(h, ZERO_PORT, model, from_edge, to_edge, what, &failures);
    // The trace keeps a sample at each change, so the one in effect at from_edge and every
    // later one up to to_edge must hold the default without HOLD
    unsigned traced = 0;
    SchedSample first;
    for (const SchedSample& sample : h.sched_samples(ZERO_PORT)) {
      if (sample.edge > to_edge) break;
      if (sample.edge <= from_edge) {
        first = sample;
        continue;
      }
      ++traced;
      if ((sample.gates != ZERO_DEFAULT || sample.hold) && ++failures <= MESSAGE_LIMIT) {
        h.error(what + ": gates 0x" + hex(sample.gates) + (sample.hold ? " with HOLD" : "") +
                " after edge " + std::to_string(sample.edge) + ", not GATE_DEFAULT 0x" +
                hex(ZERO_DEFAULT));
      }
    }
    if (first.gates != ZERO_DEFAULT || first.hold)
      h.error(what + ": gates 0x" + hex(first.gates) + " before the base time, not GATE_DEFAULT");
    std::printf("%s: gates 0x%02x%s from 2 us before the base time, %u changes of the trace and "
                "%u of the model up to 3 us after it, %u failures\n",
                what.c_str(), first.gates, first.hold ? " with HOLD" : "", traced, changes, failures);
    h.run_ns(500);
  }
  return h.errors() == 0;
}

// TIME UNIT

namespace {

constexpr uint8_t EXPRESS_CLASS = 7;
constexpr uint8_t PMAC_CLASS = 0;
constexpr Mac CPU_STATION = 0x024B540F0000ull;
constexpr Mac PTP_GROUP = 0x011B19000000ull;
constexpr uint16_t ETHERTYPE_PTP = 0x88F7;
constexpr uint64_t FS_PER_NS = 1000000;
constexpr size_t SHORT_FRAME = 60;
constexpr unsigned TWO_STEP_DEPTH = 16;

// A flagged frame's tag waits from its header, at most TX_LEAD_NS ahead of its SMD on the
// pins, until its stamp is paired: three transmit cycles and the stamp FIFO's crossing
// and pop, taken here as six core cycles
constexpr uint64_t TAG_WAIT_NS = TX_LEAD_NS + 3 * 6400 / 1000 + 6 * CORE_PERIOD_PS / 1000 + 2;
constexpr unsigned TAG_QUEUE = 4;

uint32_t time_address(uint32_t offset) { return KT_WINDOW_TIME + offset; }

std::vector<uint8_t> ptp_frame(Mac da, Mac sa, size_t stored, int pcp = -1) {
  std::vector<uint8_t> octets(stored, 0);
  Harness::put_mac(octets, 0, da);
  Harness::put_mac(octets, 6, sa);
  size_t type_at = 12;
  if (pcp >= 0) {
    octets[12] = 0x81;
    octets[13] = 0x00;
    octets[14] = static_cast<uint8_t>(pcp << 5);
    octets[15] = 0x01;
    type_at = 16;
  }
  octets[type_at] = static_cast<uint8_t>(ETHERTYPE_PTP >> 8);
  octets[type_at + 1] = static_cast<uint8_t>(ETHERTYPE_PTP);
  for (size_t index = type_at + 2; index < stored; ++index)
    octets[index] = static_cast<uint8_t>(index * 11 + 5);
  return octets;
}

CpuControl flagged(PortMask dest, uint8_t tclass, uint16_t tag) {
  CpuControl control;
  control.dest = dest;
  control.tclass = tclass;
  control.two_step = true;
  control.tag = tag;
  return control;
}

// Time window access, answered OKAY, with its handshake edge
AxilMaster::Access time_access(Harness& h, bool write, uint32_t offset, uint32_t data = 0) {
  h.axil().post(write, time_address(offset), data);
  if (!h.run_until([&] { return h.axil().front_done(); }, 50000)) {
    h.error("time window access at 0x" + hex(offset) + " timed out");
    h.axil().reset();
    return AxilMaster::Access();
  }
  AxilMaster::Access done = h.axil().take();
  if (done.response != 0) h.error("time window access at 0x" + hex(offset) + " answered an error");
  if (!write && done.expected_known && done.read_data != done.expected) {
    h.error("time window read at 0x" + hex(offset) + ": 0x" + hex(done.read_data) + ", model 0x" +
            hex(done.expected));
  }
  return done;
}

uint32_t time_read(Harness& h, uint32_t offset) { return time_access(h, false, offset).read_data; }

uint32_t all_locked(Harness& h) {
  uint32_t ports = (1u << h.ports()) - 1;
  return (ports << KT_TIME_STATUS_RX_LOCKED_SHIFT) | (ports << KT_TIME_STATUS_TX_LOCKED_SHIFT);
}

// Polls TIME_STATUS every 200 ns until every domain is locked, and returns the time of
// the poll that saw it
uint64_t wait_locked(Harness& h, uint64_t timeout_ns, const std::string& what) {
  uint64_t start = h.now_ps();
  uint32_t status = 0;
  while (h.now_ps() - start < timeout_ns * 1000 && !h.stopped()) {
    status = h.read(time_address(KT_TIME_STATUS));
    if ((status & all_locked(h)) == all_locked(h)) return h.now_fs();
    h.run_ns(200);
  }
  h.error(what + ": TIME_STATUS 0x" + hex(status) + " not locked within " +
          std::to_string(timeout_ns / 1000) + " us");
  return h.now_fs();
}

// Pops the two-step FIFO until it reads empty, each entry against the frames that left
// the pins. An entry of a tag in cut_short may belong to a frame that a transmit reset
// cut on the pins after its stamp was taken.
unsigned pop_entries(Harness& h, const std::set<uint16_t>& cut_short = {}) {
  unsigned taken = 0;
  for (unsigned index = 0; index < 4 * TWO_STEP_DEPTH; ++index) {
    uint32_t entry = time_read(h, KT_TIME_TWO_STEP_POP);
    if (!(entry & KT_TIME_TWO_STEP_POP_VALID)) return taken;
    unsigned port = (entry & KT_TIME_TWO_STEP_POP_PORT_MASK) >> KT_TIME_TWO_STEP_POP_PORT_SHIFT;
    uint16_t tag = static_cast<uint16_t>(entry & KT_TIME_TWO_STEP_POP_TAG_MASK);
    uint64_t low = time_read(h, KT_TIME_TWO_STEP_STAMP_LO);
    uint64_t high = time_read(h, KT_TIME_TWO_STEP_STAMP_HI);
    if (!h.check_two_step(port, tag, (high << 32) | low) && !cut_short.count(tag)) {
      h.error("two-step entry of port " + std::to_string(port) + " tag 0x" + hex(tag) +
              " matches no frame that left that port");
    }
    ++taken;
  }
  h.error("the two-step FIFO never read empty");
  return taken;
}

void gate_default(Harness& h, unsigned port, uint8_t gates) {
  h.write(sched(KT_SCHED_GATE_DEFAULT(port)), gates);
}

}  // namespace

// TWO-STEP FRAMES AND A FULL TAG QUEUE

namespace {

// Flagged frames of one port whose tag could have met four others in the queue, by the
// SMD times on the pins
unsigned tags_possibly_full(const std::vector<uint64_t>& smd_fs) {
  unsigned possible = 0;
  for (size_t index = 0; index < smd_fs.size(); ++index) {
    unsigned waiting = 0;
    for (size_t earlier = 0; earlier < index; ++earlier) {
      waiting += smd_fs[earlier] + TAG_WAIT_NS * FS_PER_NS > smd_fs[index];
    }
    possible += waiting >= TAG_QUEUE;
  }
  return possible;
}

}  // namespace

// Flagged frames back to back on one port and on every port, a preemptable flagged frame
// cut by flagged express frames, and a transmit reset in a flagged burst. Each burst is
// held behind a closed gate and let go at once, which is the densest order the pins can
// carry. TWO_STEP_MISSED must match the model's count of frames that met a full tag
// queue, and every other frame must have its entry.
bool test_time_two_step_full(Harness& h) {
  const std::string test = "time two-step full";
  if (!bring_up_stations(h, true)) return false;
  h.check_stamps(true);
  wait_locked(h, LOCK_TIME_NS, "after bring-up");
  unsigned ports = h.ports();
  if (ports < 4) {
    h.error("the two-step test needs 4 ports");
    return false;
  }
  if (time_read(h, KT_TIME_TWO_STEP_MISSED) != 0) h.error("TWO_STEP_MISSED is not 0 after reset");
  time_access(h, true, KT_TIME_TWO_STEP_MISSED, 0xFFFFFFFFu);
  if (time_read(h, KT_TIME_TWO_STEP_MISSED) != 0) h.error("a write changed TWO_STEP_MISSED");
  uint16_t tag = 0x3000;
  unsigned sent = 0;
  unsigned entries = 0;
  unsigned possible = 0;
  unsigned lost_to_reset = 0;

  // SMD times of the flagged frames of a phase on the pins, with an entry or still waiting
  uint64_t phase_fs = 0;
  size_t log_before = 0;
  auto count_phase = [&]() {
    std::map<unsigned, std::vector<uint64_t>> smd_by_port;
    for (const auto& waiting : h.two_step_expected()) {
      if (waiting.second.smd_fs >= phase_fs)
        smd_by_port[waiting.first.first].push_back(waiting.second.smd_fs);
    }
    for (size_t index = log_before; index < h.tx_stamp_log().size(); ++index)
      smd_by_port[h.tx_stamp_log()[index].port].push_back(h.tx_stamp_log()[index].smd_fs);
    for (auto& port : smd_by_port) {
      std::sort(port.second.begin(), port.second.end());
      possible += tags_possibly_full(port.second);
    }
  };
  auto start_phase = [&]() {
    phase_fs = h.now_fs();
    log_before = h.tx_stamp_log().size();
  };
  auto settle = [&](const std::string& phase) {
    h.drain(50000);
    h.run_ns(1000);
    entries += pop_entries(h);
    count_phase();
    std::printf("%s: %s, %u flagged frames sent, %u entries so far\n", test.c_str(), phase.c_str(),
                sent, entries);
  };

  // One port, twelve express frames back to back
  start_phase();
  gate_default(h, 1, 0x7F);
  for (unsigned index = 0; index < 12; ++index, ++sent)
    h.inject(flagged(1u << 1, EXPRESS_CLASS, tag++), ptp_frame(PTP_GROUP, CPU_STATION, SHORT_FRAME));
  h.run_ns(2500);
  gate_default(h, 1, 0xFF);
  settle("one port");

  // Every port, two frames each
  start_phase();
  for (unsigned port = 0; port < ports; ++port) gate_default(h, port, 0x7F);
  PortMask all = static_cast<PortMask>((1u << ports) - 1);
  for (unsigned index = 0; index < 2; ++index, sent += ports)
    h.inject(flagged(all, EXPRESS_CLASS, tag++), ptp_frame(PTP_GROUP, CPU_STATION, SHORT_FRAME));
  h.run_ns(1000);
  for (unsigned port = 0; port < ports; ++port) gate_default(h, port, 0xFF);
  settle("every port");

  // Preemptable flagged frames cut by flagged express frames
  start_phase();
  uint64_t fragments_before = h.side(2).fragments_out;
  gate_default(h, 2, 0x7E);
  for (unsigned index = 0; index < 3; ++index, ++sent)
    h.inject(flagged(1u << 2, PMAC_CLASS, tag++), ptp_frame(PTP_GROUP, CPU_STATION, 400));
  for (unsigned index = 0; index < 6; ++index, ++sent)
    h.inject(flagged(1u << 2, EXPRESS_CLASS, tag++), ptp_frame(PTP_GROUP, CPU_STATION, SHORT_FRAME));
  h.run_ns(1500);
  gate_default(h, 2, 0x7F);
  h.run_ns(150);
  gate_default(h, 2, 0xFF);
  settle("cut");
  uint64_t cut = h.side(2).fragments_out - fragments_before;
  if (cut == 0) h.error("no preemptable flagged frame was cut at port 2");

  // Transmit reset of port 3 after the first frames of a burst
  start_phase();
  const unsigned reset_port = 3;
  PortSide& side = h.side(reset_port);
  gate_default(h, reset_port, 0x7F);
  std::set<uint16_t> reset_tags;
  for (unsigned index = 0; index < 10; ++index, ++sent) {
    reset_tags.insert(tag);
    h.inject(flagged(1u << reset_port, EXPRESS_CLASS, tag++),
             ptp_frame(PTP_GROUP, CPU_STATION, SHORT_FRAME));
  }
  h.run_ns(2000);
  gate_default(h, reset_port, 0xFF);
  h.run_ns(250);
  side.output_abort_allowed = true;
  h.model().set_unsure(reset_port, true);
  uint64_t reset_fs = h.now_fs();
  h.set_tx_reset(reset_port, true);
  h.run_ns(400);
  h.set_tx_reset(reset_port, false);
  uint64_t release_fs = h.now_fs();
  uint64_t skipped_before = h.skipped_to(reset_port);
  h.drain(50000);
  h.run_ns(1000);
  uint64_t dropped = h.skipped_to(reset_port) - skipped_before;
  entries += pop_entries(h, reset_tags);
  count_phase();
  for (auto entry = h.two_step_expected().begin(); entry != h.two_step_expected().end();) {
    bool near = entry->first.first == reset_port &&
                entry->second.smd_fs + 2000 * FS_PER_NS >= reset_fs &&
                entry->second.smd_fs <= release_fs;
    if (near) {
      ++lost_to_reset;
      entry = h.two_step_expected().erase(entry);
    } else {
      ++entry;
    }
  }
  side.output_abort_allowed = false;
  h.model().set_unsure(reset_port, false);
  std::printf("%s: transmit reset, %u flagged frames sent, %u entries so far\n", test.c_str(), sent,
              entries);

  // Frames that left the pins without an entry are the frames counted as missed
  unsigned without = static_cast<unsigned>(h.two_step_expected().size());
  h.two_step_expected().clear();
  uint32_t missed = time_read(h, KT_TIME_TWO_STEP_MISSED);
  uint32_t drops = time_read(h, KT_TIME_TWO_STEP_DROPS);
  std::printf("%s: %u flagged frames, %u entries, %u without an entry, %u dropped and %u without "
              "an entry at the reset, %llu cut at port 2; TWO_STEP_MISSED %u, the model allows 0 to "
              "%u; drops %u\n",
              test.c_str(), sent, entries, without, static_cast<unsigned>(dropped), lost_to_reset,
              static_cast<unsigned long long>(cut), missed, possible, drops);
  if (missed > possible) {
    h.error("TWO_STEP_MISSED reads " + std::to_string(missed) + " but at most " +
            std::to_string(possible) + " frames could have found the tag queue full");
  }
  if (missed != without) {
    h.error("TWO_STEP_MISSED reads " + std::to_string(missed) + " but " + std::to_string(without) +
            " frames left the pins without an entry");
  }
  if (drops != 0) h.error("the two-step FIFO dropped entries, so the test lost its count");
  if (dropped > reset_tags.size()) h.error("frames other than the burst were lost at the reset");
  if (h.skipped() != dropped) h.error(std::to_string(h.skipped() - dropped) + " frames lost");
  return h.errors() == 0;
}

// STAMPS AROUND STEPS

namespace {

// First core edge that sampled core_rst_n high, where T first holds the increment. Valid
// before any step.
uint64_t first_running_edge(Harness& h) {
  const PtpClock& clock = h.time_model().clock();
  uint64_t low = 0;
  uint64_t high = h.core_cycles();
  while (low < high) {
    uint64_t middle = low + (high - low) / 2;
    if (clock.value(middle) != 0) {
      high = middle;
    } else {
      low = middle + 1;
    }
  }
  return low;
}

struct StepCase {
  StepFlagWindow window;
  bool unlocks = false;      // the domains reload at the mark and stay flagged until lock
  uint64_t locked_fs = 0;    // poll that saw every domain locked again
};

struct FlagCounts {
  unsigned must = 0;       // stamps that had to be flagged
  unsigned may = 0;        // stamps that could be either
  unsigned clear = 0;      // stamps that had to be clear
  unsigned old_time = 0;   // flagged stamps that carried the time before the step
  unsigned failures = 0;
  double after_step_ns = 1e30;   // nearest stamp that had to be flagged to W+4
  double before_mark_ns = 1e30;  // the same to m
  double after_flag_ns = 1e30;   // nearest stamp that had to be clear to m+16 of a small step
};

// One stamp against the steps: its flag by the rule of doc/time.rst, and a flagged stamp
// that had to be flagged against the time without the steps that its domain has not taken.
// A step beyond the capture limit is loaded at its mark. A smaller one never is, so it stays
// out of the domain's time, and the test undoes it with a second step.
void check_step_stamp(Harness& h, const StampCheck& check, const std::vector<StepCase>& steps,
                      FlagCounts& counts) {
  bool must = false;
  bool may = false;
  __int128 pending = 0;  // steps in T that the domain's time does not have yet
  double after_step = 1e30;
  double before_mark = 1e30;
  double after_flag = 1e30;
  auto ns_apart = [](uint64_t later_fs, uint64_t earlier_fs) {
    return static_cast<double>(later_fs - earlier_fs) / static_cast<double>(FS_PER_NS);
  };
  for (const StepCase& step : steps) {
    uint64_t must_from = h.core_edge_fs(step.window.must_from());
    uint64_t must_to = h.core_edge_fs(step.window.mark_edge);
    uint64_t may_from = h.core_edge_fs(step.window.may_from());
    uint64_t may_to = step.unlocks ? step.locked_fs : h.core_edge_fs(step.window.may_to());
    if (check.smd_fs > must_from && check.smd_fs < must_to) {
      must = true;
      after_step = std::min(after_step, ns_apart(check.smd_fs, must_from));
      before_mark = std::min(before_mark, ns_apart(must_to, check.smd_fs));
    }
    bool kept = step.unlocks ? check.smd_fs < must_to : true;
    if (check.smd_fs > must_from && kept) pending += step.window.offset;
    if (check.smd_fs > may_from && check.smd_fs < may_to) may = true;
    if (!step.unlocks && check.smd_fs >= may_to)
      after_flag = std::min(after_flag, ns_apart(check.smd_fs, may_to));
  }
  std::string what = std::string(check.transmit ? "two-step" : "receive") + " stamp of frame " +
                     hex(check.id) + " at port " + std::to_string(check.port);
  auto fail = [&](const std::string& text) {
    if (++counts.failures <= MESSAGE_LIMIT) h.error(what + text);
  };
  if (must) {
    ++counts.must;
    counts.after_step_ns = std::min(counts.after_step_ns, after_step);
    counts.before_mark_ns = std::min(counts.before_mark_ns, before_mark);
    if (!check.flagged) {
      fail(" was taken between a step and its mark but is not flagged UNCERTAIN");
      return;
    }
    double error = stamp_difference_ns(check.stamp, check.expected) +
                   static_cast<double>(pending) / static_cast<double>(PTP_UNITS_PER_NS);
    if (std::abs(error) > STAMP_LIMIT_NS) {
      char text[120];
      std::snprintf(text, sizeof text, " is %.3f ns off the time before the step", error);
      fail(text);
      return;
    }
    ++counts.old_time;
  } else if (may) {
    ++counts.may;
  } else {
    ++counts.clear;
    counts.after_flag_ns = std::min(counts.after_flag_ns, after_flag);
    if (check.flagged) fail(" is flagged UNCERTAIN with no step pending and every domain locked");
  }
}

// Express and preemptable PTP frames from every port to the CPU, back to back from a
// stagger that moves with the round
void receive_train(Harness& h, unsigned round, unsigned frames) {
  for (unsigned port = 0; port < h.ports(); ++port) {
    for (unsigned index = 0; index < frames; ++index) {
      bool express = (index + port + round) % 2 == 0;
      size_t stored = SHORT_FRAME + ((round * 7 + port * 3 + index) % 5) * 4;
      h.send(port, ptp_frame(PTP_GROUP, Harness::station(port), stored, express ? 7 : -1), express);
    }
  }
}

}  // namespace

// A refused step, steps below the capture limit, each undone by a second step after its
// mark so that every domain stays locked and in phase, and two steps beyond the limit, each
// followed by the relock. PTP frames from every port to the CPU and flagged frames from the
// CPU to four ports cross the pins from before each step to its mark. Every stamp's flag is
// checked by the rule, and every stamp that had to be flagged against the time before the
// step. The frames of a small step end before its mark, because after it the loop follows
// the step as a phase error that no rule bounds, and those of the step that undoes it start
// just after that step and run past its mark.
bool test_time_step_uncertain(Harness& h) {
  const std::string test = "time step uncertain";
  if (!bring_up_stations(h, false)) return false;
  h.check_stamps(true);
  wait_locked(h, LOCK_TIME_NS, "after bring-up");
  if (h.ports() < 4) {
    h.error("the step test needs 4 ports");
    return false;
  }
  const uint64_t core_fs = CORE_PERIOD_PS * FS_PER_PS;
  const PortMask two_step_ports = 0xF;
  uint64_t first_edge = first_running_edge(h);
  uint64_t start_fs = h.now_fs();
  uint16_t tag = 0x5000;
  std::vector<StepCase> steps;
  auto inject_flagged = [&]() {
    h.inject(flagged(two_step_ports, EXPRESS_CLASS, tag++),
             ptp_frame(PTP_GROUP, CPU_STATION, SHORT_FRAME));
  };

  // Where a flagged frame from the CPU meets the pins after its injection
  uint64_t inject_fs = h.now_fs();
  inject_flagged();
  h.drain(20000);
  h.run_ns(500);
  uint64_t cpu_to_pins_fs = 0;
  for (const auto& waiting : h.two_step_expected())
    cpu_to_pins_fs = std::max(cpu_to_pins_fs, waiting.second.smd_fs - inject_fs);
  pop_entries(h);

  auto run_to_fs = [&](uint64_t fs) {
    while (!h.stopped() && h.now_fs() < fs)
      h.run_ns(std::max<uint64_t>(1, (fs - h.now_fs()) / FS_PER_NS / 2));
  };

  // A step command a few edges after a mark, with trains of four frames from 100 ns before
  // it and a flagged frame that reaches the pins skew after it. Returns the edge of the
  // command.
  auto step_at = [&](unsigned round, unsigned phase, uint64_t skew_ns) -> uint64_t {
    uint64_t now_edge = h.core_cycles();
    uint64_t first_mark = first_edge + TIME_MARK_PERIOD - 1;
    uint64_t marks = (now_edge + 600 - first_mark) / TIME_MARK_PERIOD + 1;
    uint64_t mark = first_mark + marks * TIME_MARK_PERIOD;
    uint64_t target_fs = h.core_edge_fs(now_edge) + (mark + phase - now_edge) * core_fs;
    uint64_t inject_at = target_fs + skew_ns * FS_PER_NS - cpu_to_pins_fs;
    uint64_t train_at = target_fs - 100 * FS_PER_NS;
    bool injected = false;
    if (inject_at < train_at) {
      run_to_fs(inject_at);
      inject_flagged();
      injected = true;
    }
    run_to_fs(train_at);
    receive_train(h, round, 4);
    if (!injected) {
      run_to_fs(inject_at);
      inject_flagged();
    }
    run_to_fs(target_fs - 3 * core_fs);
    return time_access(h, true, KT_TIME_CMD, KT_TIME_CMD_APPLY_STEP).handshake_cycle;
  };
  // The step that undoes a small one, with trains from just after it, where the domain is
  // in phase again
  auto undo_at = [&](unsigned round) -> uint64_t {
    h.axil().post(true, time_address(KT_TIME_CMD), KT_TIME_CMD_APPLY_STEP);
    h.run_ns(30);
    receive_train(h, round, 4);
    if (!h.run_until([&] { return h.axil().front_done(); }, 5000)) {
      h.error("the step command did not complete");
      h.axil().reset();
      return 0;
    }
    AxilMaster::Access done = h.axil().take();
    if (done.response != 0) h.error("the step command answered an error");
    return done.handshake_cycle;
  };
  auto set_step = [&](int32_t seconds, uint32_t ns) {
    time_access(h, true, KT_TIME_STEP_SEC, static_cast<uint32_t>(seconds));
    time_access(h, true, KT_TIME_STEP_NS, ns);
  };
  auto settle = [&]() {
    h.drain(20000);
    h.run_ns(500);
    pop_entries(h);
  };

  // A refused step, with frames around it that must stay clear
  set_step(0, static_cast<uint32_t>(NS_PER_SECOND));
  step_at(0, 5, 40);
  if (!(time_read(h, KT_TIME_STATUS) & KT_TIME_STATUS_STEP_REFUSED))
    h.error("the step of 10^9 ns was not refused");
  settle();

  // Small steps, each undone after its mark
  const int32_t small_ns[] = {1, -2, 2, -1};
  const unsigned small_phase[] = {1, 4, 2, 6};
  const uint64_t small_skew_ns[] = {20, 60, 100, 140};
  for (unsigned index = 0; index < sizeof small_ns / sizeof small_ns[0]; ++index) {
    int32_t ns = small_ns[index];
    for (int32_t sign : {1, -1}) {
      int32_t step = sign * ns;
      int32_t seconds = step >= 0 ? 0 : -1;
      uint32_t part =
          static_cast<uint32_t>(step >= 0 ? step : static_cast<int64_t>(NS_PER_SECOND) + step);
      set_step(seconds, part);
      StepCase small;
      uint64_t edge = sign > 0 ? step_at(index + 1, small_phase[index], small_skew_ns[index])
                               : undo_at(index + 5);
      small.window = step_flag_window(first_edge, edge, step_offset(seconds, part));
      if (sign < 0 && edge <= steps.back().window.may_to()) {
        h.error("the step that undoes " + std::to_string(ns) +
                " ns came before the mark of the first");
      }
      steps.push_back(small);
      h.allow_unlocked(h.core_edge_fs(small.window.may_to()));
    }
    settle();
  }

  // Steps beyond the capture limit: flagged from the step, unlocked from the mark until the
  // relock
  const std::pair<int32_t, uint32_t> large[] = {{1, 500000000}, {-1, 999999970}};
  for (unsigned index = 0; index < 2; ++index) {
    set_step(large[index].first, large[index].second);
    StepCase big;
    big.unlocks = true;
    uint64_t edge = step_at(10 + index, 3 + 5 * index, 30 + 60 * index);
    big.window =
        step_flag_window(first_edge, edge, step_offset(large[index].first, large[index].second));
    h.allow_unlocked(h.now_fs() + 2 * LOCK_TIME_NS * FS_PER_NS);
    settle();
    big.locked_fs = wait_locked(h, 2 * LOCK_TIME_NS, "after a step beyond the capture limit");
    steps.push_back(big);
  }
  receive_train(h, 12, 3);
  inject_flagged();
  settle();
  if (!h.two_step_expected().empty()) {
    h.error(std::to_string(h.two_step_expected().size()) + " flagged frames left without an entry");
  }

  // Every stamp since the first lock against the rule
  FlagCounts receive;
  FlagCounts transmit;
  for (const StampCheck& check : h.rx_stamp_log()) {
    if (check.smd_fs > start_fs) check_step_stamp(h, check, steps, receive);
  }
  for (const StampCheck& check : h.tx_stamp_log()) {
    if (check.smd_fs > start_fs) check_step_stamp(h, check, steps, transmit);
  }
  uint64_t shortest = UINT64_MAX;
  uint64_t longest = 0;
  for (const StepCase& step : steps) {
    shortest = std::min(shortest, step.window.mark_edge - step.window.write_edge);
    longest = std::max(longest, step.window.mark_edge - step.window.write_edge);
  }
  for (const FlagCounts* counts : {&receive, &transmit}) {
    std::printf("%s: %s stamps, %u that had to be flagged (%u with the time before the step), "
                "%u that could be either, %u that had to be clear, %u failures\n",
                test.c_str(), counts == &receive ? "receive" : "two-step", counts->must,
                counts->old_time, counts->may, counts->clear, counts->failures);
    std::printf("%s: %s stamps nearest the rule's edges: %.1f ns after W+4, %.1f ns before m, "
                "%.1f ns after m+16 of a small step\n",
                test.c_str(), counts == &receive ? "receive" : "two-step", counts->after_step_ns,
                counts->before_mark_ns, counts->after_flag_ns);
  }
  std::printf("%s: %zu steps and a refused one, marks %llu to %llu edges after the step\n",
              test.c_str(), steps.size(), static_cast<unsigned long long>(shortest),
              static_cast<unsigned long long>(longest));
  if (receive.must < 20 || transmit.must < 4)
    h.error("too few stamps were taken between a step and its mark");
  if (h.skipped() != 0) h.error(std::to_string(h.skipped()) + " frames lost");
  return h.errors() == 0;
}

}  // namespace kt

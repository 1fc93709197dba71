#include "kt_tests.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <set>

#include "kt_regs.h"
#include "kt_switch_regs.h"

namespace kt {

namespace {

constexpr uint8_t EXPRESS_CLASS = 7;
constexpr uint8_t EXPRESS_CLASSES = 1u << EXPRESS_CLASS;
constexpr uint64_t VERIFY_TIME = 20;      // register value, shortened for simulation
constexpr uint64_t VERIFY_WAIT_NS = 60000;
constexpr uint64_t PARTNER_VERIFY_WORDS = 400;
constexpr Mac CPU_STATION = 0x024B540F0000ull;
constexpr Mac UNKNOWN_STATION = 0x024B54FF0000ull;  // never sends, so never learned

std::vector<uint8_t> addressed(std::vector<uint8_t> octets, Mac da, Mac sa) {
  Harness::put_mac(octets, 0, da);
  Harness::put_mac(octets, 6, sa);
  return octets;
}

std::vector<uint8_t> with_pcp(std::vector<uint8_t> octets, uint8_t pcp) {
  if (octets.size() > 15 && octets[12] == 0x81 && octets[13] == 0x00) {
    octets[14] = static_cast<uint8_t>((octets[14] & 0x1F) | (pcp << 5));
  }
  return octets;
}

}  // namespace

// SETUP

bool bring_up(Harness& h, bool preempt) {
  h.reset_all();
  if (!regs::wait_init(h, 200000)) {
    h.error("buffer manager never reported INIT_DONE");
    return false;
  }
  for (unsigned port = 0; port < h.ports(); ++port) {
    regs::verify_time(h, port, VERIFY_TIME);
    regs::express_queues(h, port, EXPRESS_CLASSES);
    h.model().port(port).express_classes = EXPRESS_CLASSES;
  }
  regs::apply(h);
  for (unsigned port = 0; port < h.ports(); ++port) {
    regs::port_enable(h, port, true);
    h.model().port(port).enabled = true;
  }
  if (!regs::wait_links(h, 100000)) {
    h.error("links did not come up");
    return false;
  }
  for (unsigned port = 0; port < h.ports(); ++port) h.model().set_link(port, true);
  if (preempt) {
    for (unsigned port = 0; port < h.ports(); ++port) {
      regs::preemption(h, port, true, true, 0);
      h.model().port(port).preempt_enable = true;
      h.side(port).partner.start_verification(PARTNER_VERIFY_WORDS);
    }
    bool done = h.run_until(
        [&] {
          for (unsigned port = 0; port < h.ports(); ++port) {
            if (h.side(port).partner.verify_state() != VerifyState::Succeeded) return false;
          }
          return true;
        },
        VERIFY_WAIT_NS);
    if (!done) h.error("a partner's verification of the switch did not succeed");
    for (unsigned port = 0; port < h.ports(); ++port) {
      if (regs::verify_state(h, port) != regs::Verify::Succeeded) {
        h.error("port " + std::to_string(port) + " verification did not succeed");
      }
    }
  }
  return h.errors() == 0;
}

namespace {

// Every station sends one broadcast, so the database learns it and every other port sees it.
void prime(Harness& h) {
  std::vector<uint8_t> frame = h.load_cases("learn.pcap").at(0);
  for (unsigned port = 0; port < h.ports(); ++port) {
    h.send(port, addressed(frame, BROADCAST, Harness::station(port)), false);
  }
  h.drain(50000);
  h.run_ns(2000);  // learning lands after the frame ends
}

uint64_t total_drops(Harness& h) { return regs::drops(h).losses(); }

}  // namespace

CounterSnapshot snapshot(Harness& h) {
  CounterSnapshot snap;
  for (unsigned port = 0; port < h.ports(); ++port) {
    snap.switch_counts.push_back(regs::port_counters(h, port));
    snap.shadow.push_back(h.side(port).shadow.counters());
    snap.pins.push_back(h.side(port).pins.counters());
    snap.tally.push_back(h.side(port).tally);
  }
  return snap;
}

namespace {

// Counts the model expects between two snapshots. No test that uses this drives HOLD, lets
// a transmit FIFO run dry or aborts a transmit frame, so those counters stay at zero.
regs::PortCounters expected_counters(const CounterSnapshot& after, const CounterSnapshot& before,
                                     unsigned port) {
  const MmCounters& sa = after.shadow[port];
  const MmCounters& sb = before.shadow[port];
  const MacTally& ta = after.tally[port];
  const MacTally& tb = before.tally[port];
  auto status = [&](RxStatus code) {
    unsigned index = static_cast<unsigned>(code);
    return ta.rx_status[index] - tb.rx_status[index];
  };
  regs::PortCounters expected{};
  expected[0] = ta.rx_frames[1] - tb.rx_frames[1];
  expected[1] = ta.rx_frames[0] - tb.rx_frames[0];
  expected[2] = ta.rx_octets[1] - tb.rx_octets[1];
  expected[3] = ta.rx_octets[0] - tb.rx_octets[0];
  expected[4] = ta.tx_frames[1] - tb.tx_frames[1];
  expected[5] = ta.tx_frames[0] - tb.tx_frames[0];
  expected[6] = ta.tx_octets[1] - tb.tx_octets[1];
  expected[7] = ta.tx_octets[0] - tb.tx_octets[0];
  expected[8] = status(RxStatus::Fcs);
  expected[9] = status(RxStatus::Runt);
  expected[10] = status(RxStatus::Oversize);
  expected[11] = status(RxStatus::Code);
  expected[12] = status(RxStatus::Abort);
  expected[15] = sa.assembly_errors - sb.assembly_errors;
  expected[16] = sa.smd_errors - sb.smd_errors;
  expected[17] = sa.assembly_ok - sb.assembly_ok;
  expected[18] = sa.fragments - sb.fragments;
  expected[19] = after.pins[port].fragments - before.pins[port].fragments;
  return expected;
}

}  // namespace

uint64_t compare_counters(Harness& h, const CounterSnapshot& before, uint32_t port_mask,
                          uint32_t skip) {
  CounterSnapshot after = snapshot(h);
  uint64_t errors = 0;
  unsigned nonzero = 0;
  unsigned compared = 0;
  for (unsigned port = 0; port < h.ports(); ++port) {
    if (!((port_mask >> port) & 1u)) continue;
    regs::PortCounters expected = expected_counters(after, before, port);
    for (unsigned index = 0; index < regs::PORT_COUNTERS; ++index) {
      if ((skip >> index) & 1u) continue;
      ++compared;
      uint64_t counted = after.switch_counts[port][index] - before.switch_counts[port][index];
      if (index >= 8 && index <= 16) errors += expected[index];
      nonzero += expected[index] != 0;
      if (counted != expected[index]) {
        h.error("port " + std::to_string(port) + " " + regs::port_counter_name(index) +
                " counted " + std::to_string(counted) + ", the model " +
                std::to_string(expected[index]));
      }
    }
  }
  std::printf("port counters: %u compared, %u of them expected above zero\n", compared, nonzero);
  return errors;
}

void compare_cpu_counters(Harness& h, const regs::CpuCounters& before,
                          const CpuPortCounts& model_before) {
  regs::CpuCounters after = regs::cpu_counters(h);
  const CpuPortCounts& model = h.model().cpu_counts();
  auto exact = [&](const char* name, uint64_t counted, uint64_t expected) {
    if (counted != expected) {
      h.error(std::string(name) + " counted " + std::to_string(counted) + ", the model " +
              std::to_string(expected));
    }
  };
  auto bounded = [&](const char* name, uint64_t counted, uint64_t low, uint64_t extra) {
    if (counted < low || counted > low + extra) {
      h.error(std::string(name) + " counted " + std::to_string(counted) + ", the model " +
              std::to_string(low) + " to " + std::to_string(low + extra));
    }
  };
  bounded("CPU_RX_FRAMES", after.rx_frames - before.rx_frames,
          model.rx_frames - model_before.rx_frames,
          model.rx_uncertain - model_before.rx_uncertain);
  bounded("CPU_RX_OCTETS", after.rx_octets - before.rx_octets,
          model.rx_octets - model_before.rx_octets,
          model.rx_uncertain_octets - model_before.rx_uncertain_octets);
  exact("CPU_RX_ABORTS", after.rx_aborts - before.rx_aborts, 0);
  exact("CPU_TX_FRAMES", after.tx_frames - before.tx_frames,
        model.tx_frames - model_before.tx_frames);
  exact("CPU_TX_OCTETS", after.tx_octets - before.tx_octets,
        model.tx_octets - model_before.tx_octets);
  exact("CPU_TX_ERRORS", after.tx_errors - before.tx_errors,
        model.tx_errors - model_before.tx_errors);
  std::printf("cpu port: %llu frames and %llu octets to the CPU, %llu frames and %llu octets "
              "from it, %llu injection errors\n",
              static_cast<unsigned long long>(after.rx_frames - before.rx_frames),
              static_cast<unsigned long long>(after.rx_octets - before.rx_octets),
              static_cast<unsigned long long>(after.tx_frames - before.tx_frames),
              static_cast<unsigned long long>(after.tx_octets - before.tx_octets),
              static_cast<unsigned long long>(after.tx_errors - before.tx_errors));
}

namespace {

// Express frames mixed into a stream of preemptable frames, cut where they land
void express_between(Harness& h, unsigned port, unsigned dest, unsigned count,
                     uint64_t spacing_octets, uint64_t first_octet) {
  std::vector<uint8_t> express = h.load_cases("express128.pcap").at(0);
  uint64_t base = h.side(port).partner.tx.octet_time();
  for (unsigned index = 0; index < count; ++index) {
    uint64_t id = h.next_id();
    Frame frame;
    frame.octets = h.stamp(addressed(express, Harness::station(dest), Harness::station(port)), id,
                           express.size() - 4);
    frame.id = id;
    frame.ready_octet = base + first_octet + index * spacing_octets;
    h.side(port).partner.tx.push_express(frame);
  }
}

std::vector<std::vector<uint8_t>> line_rate_sizes(Harness& h) {
  if (!h.options().sizes_file.empty()) return read_pcap(h.options().sizes_file);
  return h.load_cases("sizes_stride.pcap");
}

}  // namespace

// LINE RATE

bool test_line_rate(Harness& h, bool preempt) {
  if (!bring_up(h, preempt)) return false;
  prime(h);
  uint64_t drops_before = total_drops(h);
  CounterSnapshot counters_before = snapshot(h);
  regs::CpuCounters cpu_before = regs::cpu_counters(h);
  CpuPortCounts model_cpu_before = h.model().cpu_counts();
  std::vector<std::vector<uint8_t>> sizes = line_rate_sizes(h);
  unsigned passes = h.options().sizes_file.empty() ? 2 : 1;
  unsigned ports = h.ports();
  uint64_t express_sent = 0;
  for (unsigned port = 0; port < ports; ++port) {
    unsigned count = static_cast<unsigned>(sizes.size()) * passes;
    // Express frames become ready where they stand in the sequence, so they meet a
    // preemptable frame on the wire instead of all leaving first
    uint64_t ready = h.side(port).partner.tx.octet_time();
    for (unsigned index = 0; index < count; ++index) {
      unsigned dest = (port + 1 + index % (ports - 1)) % ports;
      std::vector<uint8_t> frame = sizes[(index + 5 * port) % sizes.size()];
      bool express = preempt && index % 6 == 3;
      if (express) frame = with_pcp(frame, EXPRESS_CLASS);
      h.send(port, addressed(frame, Harness::station(dest), Harness::station(port)), express,
             express ? ready : 0);
      ready += frame.size() + 4 + 8 + NOMINAL_IPG;
      express_sent += express;
    }
  }
  uint64_t start = h.now_ps();
  h.drain(4000000);
  uint64_t drops = total_drops(h) - drops_before;
  uint64_t fragments = 0;
  for (unsigned port = 0; port < ports; ++port) fragments += h.side(port).fragments_out;
  std::printf("line rate%s: %llu frames in %.1f us, %llu express, %llu cut frames out, %llu drops\n",
              preempt ? " with preemption" : "", static_cast<unsigned long long>(h.matched()),
              static_cast<double>(h.now_ps() - start) / 1e6,
              static_cast<unsigned long long>(express_sent),
              static_cast<unsigned long long>(fragments), static_cast<unsigned long long>(drops));
  if (drops != 0 || h.skipped() != 0) h.error("line rate lost frames");
  if (compare_counters(h, counters_before) != 0) h.error("the model expected receive errors");
  compare_cpu_counters(h, cpu_before, model_cpu_before);
  if (preempt && fragments == 0) h.error("preemption never cut a frame");
  if (!preempt && fragments != 0) h.error("a frame was cut with preemption off");
  return h.errors() == 0;
}

// REASSEMBLY UNDER FAULTS

bool test_reassembly(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  const unsigned port = 0;
  const unsigned dest = 1;
  h.add_links(port);
  PortSide& side = h.side(port);
  CounterSnapshot counters_before = snapshot(h);
  MmCounters shadow_before = side.shadow.counters();
  regs::MmCounts switch_before = regs::mm_counts(h, port);

  // Plan: 1,518-octet preemptable frames, each cut twice by express frames
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  const unsigned frames = 24;
  for (unsigned index = 0; index < frames; ++index) {
    h.send(port, addressed(bulk, Harness::station(dest), Harness::station(port)), false);
  }
  express_between(h, port, dest + 1, frames * 2, 771, 400);

  // Aim the faults with a dry run of the same transmit plan, so they hit fragments. The
  // shadow receiver decides what the switch must do, so a fault that lands elsewhere
  // still gives a correct expectation.
  MmTransmitter plan;
  plan.set_preempt_active(true);
  for (unsigned index = 0; index < frames; ++index) plan.push_preemptable(Frame{bulk});
  for (unsigned index = 0; index < frames * 2; ++index) {
    Frame frame;
    frame.octets = h.load_cases("express128.pcap").at(0);
    frame.ready_octet = 400 + index * 771;
    plan.push_express(frame);
  }
  while (plan.busy()) plan.step();
  std::vector<uint64_t> starts, continuations, cut_starts, expresses;
  for (const MpacketInfo& info : plan.mpackets()) {
    if (info.kind == MpacketKind::Continuation) continuations.push_back(info.index);
    if (info.kind == MpacketKind::Start) starts.push_back(info.index);
    if (info.kind == MpacketKind::Start && !info.final) cut_starts.push_back(info.index);
    if (info.kind == MpacketKind::Express) expresses.push_back(info.index);
  }
  if (continuations.size() < 15 || cut_starts.size() < 8 || expresses.size() < 40) {
    h.error("the transmit plan cuts too few frames");
    return false;
  }
  auto add = [&](MmFault::Kind kind, uint64_t mpacket, unsigned count, int octet) {
    MmFault fault;
    fault.kind = kind;
    fault.mpacket = mpacket;
    fault.count = count;
    fault.octet = octet;
    fault.mask = 0x10;
    side.in_link->add_fault(fault);
  };
  add(MmFault::Kind::FlipBits, continuations[1], 1, 40);      // fragment data
  add(MmFault::Kind::FlipBits, cut_starts[2], 1, -2);         // MCRC
  add(MmFault::Kind::DropMpackets, continuations[4], 1, 0);   // one fragment
  add(MmFault::Kind::DropMpackets, cut_starts[4], 2, 0);      // start and an express frame
  add(MmFault::Kind::DropMpackets, continuations[14], 3, 0);  // three in a row
  add(MmFault::Kind::InsertError, continuations[10], 1, 30);
  add(MmFault::Kind::Truncate, cut_starts[7], 1, 70);

  // Three express frames away from the dropped mPackets: a flipped bit gives an FCS error,
  // a cut after 40 octets a runt, and /E/ a code error
  auto clear_of_drops = [&](uint64_t mpacket) {
    const std::pair<uint64_t, unsigned> drops[] = {
        {continuations[4], 1}, {cut_starts[4], 2}, {continuations[14], 3}};
    for (const auto& drop : drops) {
      if (mpacket + 1 >= drop.first && mpacket <= drop.first + drop.second) return false;
    }
    return true;
  };
  std::vector<uint64_t> express_targets;
  for (size_t index = 6; index < expresses.size() && express_targets.size() < 3; index += 7) {
    if (clear_of_drops(expresses[index])) express_targets.push_back(expresses[index]);
  }
  if (express_targets.size() < 3) {
    h.error("no express frame clear of the dropped mPackets");
    return false;
  }
  add(MmFault::Kind::FlipBits, express_targets[0], 1, 30);
  add(MmFault::Kind::Truncate, express_targets[1], 1, 48);
  add(MmFault::Kind::InsertError, express_targets[2], 1, 60);
  MmFault last;
  last.kind = MmFault::Kind::DropFinalAndNextStart;
  last.pmac_frame = 14;
  side.in_link->add_fault(last);

  h.drain(400000);
  MmCounters shadow = side.shadow.counters();
  regs::MmCounts counts = regs::mm_counts(h, port);

  auto compare = [&](const char* name, uint64_t model, uint64_t rtl) {
    std::printf("  %-16s model %llu switch %llu\n", name, static_cast<unsigned long long>(model),
                static_cast<unsigned long long>(rtl));
    if (model != rtl) h.error(std::string("counter ") + name + " differs from the model");
  };
  std::printf("reassembly: %llu octet faults applied, %llu mPackets dropped\n",
              static_cast<unsigned long long>(side.in_link->faults_applied()),
              static_cast<unsigned long long>(side.in_link->mpackets_dropped()));
  compare("assembly errors", shadow.assembly_errors - shadow_before.assembly_errors,
          counts.assembly_errors - switch_before.assembly_errors);
  compare("smd errors", shadow.smd_errors - shadow_before.smd_errors,
          counts.smd_errors - switch_before.smd_errors);
  compare("assembly ok", shadow.assembly_ok - shadow_before.assembly_ok,
          counts.assembly_ok - switch_before.assembly_ok);
  compare("fragments rx", shadow.fragments - shadow_before.fragments,
          counts.fragments_rx - switch_before.fragments_rx);
  // Seven faults change octets; the drops take 1 + 2 + 3 mPackets and a final with a start
  if (side.in_link->faults_applied() != 7 || side.in_link->mpackets_dropped() < 8) {
    h.error("not every planned fault hit the link");
  }
  const MacTally& tally = side.tally;
  const MacTally& tally_before = counters_before.tally[port];
  uint64_t fcs_errors = tally.rx_status[static_cast<unsigned>(RxStatus::Fcs)] -
                        tally_before.rx_status[static_cast<unsigned>(RxStatus::Fcs)];
  uint64_t runts = tally.rx_status[static_cast<unsigned>(RxStatus::Runt)] -
                   tally_before.rx_status[static_cast<unsigned>(RxStatus::Runt)];
  uint64_t code_errors = tally.rx_status[static_cast<unsigned>(RxStatus::Code)] -
                         tally_before.rx_status[static_cast<unsigned>(RxStatus::Code)];
  std::printf("  receive errors by the model: %llu FCS, %llu runt, %llu code\n",
              static_cast<unsigned long long>(fcs_errors), static_cast<unsigned long long>(runts),
              static_cast<unsigned long long>(code_errors));
  if (fcs_errors == 0 || runts == 0 || code_errors == 0) {
    h.error("the faults gave no FCS error, runt or code error");
  }
  compare_counters(h, counters_before);
  if (shadow.assembly_errors == shadow_before.assembly_errors) {
    h.error("no reassembly was discarded");
  }
  return h.errors() == 0;
}

// EXPRESS LATENCY

bool test_latency(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  unsigned ports = h.ports();
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  const unsigned bulk_frames = 40;
  for (unsigned port = 0; port < ports; ++port) {
    unsigned dest = (port + 1) % ports;
    for (unsigned index = 0; index < bulk_frames; ++index) {
      h.send(port, addressed(bulk, Harness::station(dest), Harness::station(port)), false);
    }
  }
  // Express frames start once every egress queue holds bulk frames
  std::uniform_int_distribution<uint64_t> offset(0, 1500);
  for (unsigned port = 0; port < ports; ++port) {
    unsigned dest = (port + 2) % ports;
    express_between(h, port, dest, 12, 3000 + offset(h.random()), 12000 + offset(h.random()));
  }
  h.drain(1000000);
  uint64_t worst = 0;
  double sum = 0;
  for (const LatencyRecord& record : h.latencies()) {
    uint64_t latency = record.out_ps - record.in_ps;
    worst = std::max(worst, latency);
    sum += static_cast<double>(latency);
  }
  size_t count = h.latencies().size();
  std::printf("express latency: %zu frames, worst %.1f ns, mean %.1f ns, target 600 ns\n", count,
              static_cast<double>(worst) / 1000, count ? sum / static_cast<double>(count) / 1000 : 0);
  if (count != 12 * ports) h.error("not every express frame was measured");
  if (worst > 600000) h.error("express latency above 600 ns");
  uint64_t fragments = 0;
  for (unsigned port = 0; port < ports; ++port) fragments += h.side(port).fragments_out;
  if (fragments == 0) h.error("no bulk frame was cut");
  return h.errors() == 0;
}

// BAD REPEATER

bool test_bad_repeater(Harness& h) {
  const unsigned port = 1;
  h.add_links(port);
  h.side(port).in_link->set_repeater(true);
  h.side(port).out_link->set_repeater(true);
  if (!bring_up(h, false)) return false;

  regs::preemption(h, port, true, true, 0);
  h.side(port).partner.start_verification(PARTNER_VERIFY_WORDS);
  h.run_ns(VERIFY_WAIT_NS);
  regs::Verify state = regs::verify_state(h, port);
  bool active = regs::preempt_active(h, port);
  std::printf("bad repeater: switch verification %s, preemption %s, partner %s\n",
              state == regs::Verify::Failed ? "failed" : "not failed",
              active ? "active" : "inactive",
              h.side(port).partner.verify_state() == VerifyState::Failed ? "failed" : "other");
  if (state != regs::Verify::Failed) h.error("verification through the repeater did not fail");
  if (active) h.error("preemption active through the repeater");

  // Preemptable traffic both ways still flows, as ordinary frames
  prime(h);
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  std::vector<uint8_t> express = h.load_cases("express128.pcap").at(0);
  for (unsigned index = 0; index < 16; ++index) {
    h.send(0, addressed(bulk, Harness::station(port), Harness::station(0)), false);
    h.send(2, addressed(with_pcp(express, EXPRESS_CLASS), Harness::station(port),
                        Harness::station(2)), true);
    h.send(port, addressed(bulk, Harness::station(3), Harness::station(port)), false);
  }
  h.drain(400000);
  for (const MpacketRecord& record : h.side(port).pins.mpackets()) {
    if (record.smd == SmdKind::S || record.smd == SmdKind::C) {
      h.error("port " + std::to_string(port) + " sent an SMD-S or SMD-C mPacket");
      break;
    }
  }
  if (h.skipped() != 0) h.error("frames lost behind the repeater");
  return h.errors() == 0;
}

// RESETS OF ONE DOMAIN

namespace {

void background(Harness& h, unsigned frames_per_port, unsigned skip_port) {
  std::vector<std::vector<uint8_t>> sizes = h.load_cases("sizes_stride.pcap");
  for (unsigned port = 0; port < h.ports(); ++port) {
    if (port == skip_port) continue;
    for (unsigned index = 0; index < frames_per_port; ++index) {
      unsigned dest = (port + 1 + index % (h.ports() - 1)) % h.ports();
      h.send(port, addressed(sizes[(index * 7 + port) % sizes.size()], Harness::station(dest),
                             Harness::station(port)),
             false);
    }
  }
}

// Register access posted so that its valid is high in the first core cycle after the reset
bool first_cycle_read(Harness& h, uint32_t address) {
  h.axil().post(false, address);
  bool done = h.run_until([&] { return h.axil().front_done(); }, 20000);
  if (!done) {
    h.error("register access after reset never completed");
    h.axil().reset();
    return false;
  }
  AxilMaster::Access access = h.axil().take();
  if (access.response != 0) h.error("register access after reset answered an error");
  return true;
}

}  // namespace

bool test_resets(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  unsigned ports = h.ports();
  const unsigned rx_port = 2 % ports;
  const unsigned tx_port = 3 % ports;
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);

  // Receive reset of one port in the middle of a frame from it
  background(h, 40, rx_port);
  // The port is link-down while its receive side is in reset, so its own queues are
  // drained and the frame it is sending is cut
  PortSide& rx_side = h.side(rx_port);
  rx_side.input_uncertain = true;
  rx_side.output_abort_allowed = true;
  h.model().set_unsure(rx_port, true);
  h.send(rx_port, addressed(bulk, Harness::station(0), Harness::station(rx_port)), false);
  h.run_ns(600);
  h.set_rx_reset(rx_port, true);
  rx_side.shadow.reset();
  h.run_until([&] { return !rx_side.partner.tx.busy(); }, 10000);
  h.run_ns(200);
  // Its /S/ is driven with the first receive cycle out of reset
  h.set_rx_reset(rx_port, false);
  h.send(rx_port, addressed(unicast, Harness::station(1), Harness::station(rx_port)), false);
  first_cycle_read(h, static_cast<uint32_t>(regs::port_status_address(rx_port)));
  h.run_ns(6000);
  rx_side.input_uncertain = false;
  rx_side.output_abort_allowed = false;
  h.model().set_unsure(rx_port, false);
  h.send(rx_port, addressed(unicast, Harness::station(1), Harness::station(rx_port)), false);
  h.drain(500000);
  h.note("receive reset of port " + std::to_string(rx_port) + " done, " +
         std::to_string(h.skipped()) + " frames dropped so far");

  // Transmit reset of one port in mid-traffic
  background(h, 40, ports);
  h.run_ns(8000);
  PortSide& tx_side = h.side(tx_port);
  tx_side.output_abort_allowed = true;
  h.model().set_unsure(tx_port, true);
  h.set_tx_reset(tx_port, true);
  h.run_ns(100);
  h.set_tx_reset(tx_port, false);
  first_cycle_read(h, static_cast<uint32_t>(regs::port_status_address(tx_port)));
  h.run_ns(6000);
  h.model().set_unsure(tx_port, false);
  h.drain(500000);
  tx_side.output_abort_allowed = false;
  h.note("transmit reset of port " + std::to_string(tx_port) + " done, " +
         std::to_string(tx_side.aborted_out) + " frames cut on the wire");

  // Core reset in mid-traffic. Everything queued may be lost, and the switch comes back
  // with every port disabled and an empty database.
  background(h, 20, ports);
  h.run_ns(6000);
  for (unsigned port = 0; port <= ports; ++port) h.model().set_unsure(port, true);
  for (unsigned port = 0; port < ports; ++port) {
    h.side(port).output_abort_allowed = true;
    h.side(port).input_uncertain = true;
    h.model().port(port).enabled = false;
    h.model().set_link(port, false);
  }
  h.model().fdb().clear_learned();
  h.set_core_reset(true);
  h.run_ns(100);
  h.expect_tx_idle(true);

  // A register read and a CPU frame wait through the reset and go in its first cycle
  h.axil().post(false, regs::port_status_address(0) & 0xF0000u);
  CpuControl control;
  control.dest = 1u << 1;
  h.inject(control, addressed(unicast, Harness::station(1), CPU_STATION));
  h.run_ns(100);
  h.expect_tx_idle(false);
  h.set_core_reset(false);
  if (!h.run_until([&] { return h.axil().front_done(); }, 20000)) {
    h.error("register access after the core reset never completed");
    h.axil().reset();
  } else if (h.axil().take().response != 0) {
    h.error("register access after the core reset answered an error");
  }
  h.drain(200000);
  for (unsigned port = 0; port <= ports; ++port) h.model().set_unsure(port, false);
  for (unsigned port = 0; port < ports; ++port) {
    h.side(port).output_abort_allowed = false;
    h.side(port).input_uncertain = false;
  }
  uint64_t lost_before = h.skipped();

  // Set up again and check that it runs clean
  if (!regs::wait_init(h, 200000)) h.error("no INIT_DONE after the core reset");
  for (unsigned port = 0; port < ports; ++port) {
    regs::express_queues(h, port, EXPRESS_CLASSES);
  }
  regs::apply(h);
  for (unsigned port = 0; port < ports; ++port) {
    regs::port_enable(h, port, true);
    h.model().port(port).enabled = true;
  }
  if (!regs::wait_links(h, 100000)) h.error("links did not come back after the core reset");
  for (unsigned port = 0; port < ports; ++port) h.model().set_link(port, true);
  prime(h);
  background(h, 20, ports);
  h.drain(500000);
  if (h.skipped() != lost_before) h.error("frames lost after the core reset");
  return h.errors() == 0;
}

// FORWARDING, TRAPS AND THE CPU PORT

bool test_forwarding(Harness& h) {
  if (!bring_up(h, false)) return false;
  unsigned ports = h.ports();
  unsigned cpu_bit = 1u << ports;
  for (unsigned port = 0; port < ports; ++port) {
    regs::traps(h, port, TrapAction::Cpu, TrapAction::Cpu, TrapAction::Cpu);
    h.model().port(port).link_local = TrapAction::Cpu;
    h.model().port(port).lldp = TrapAction::Cpu;
    h.model().port(port).ptp = TrapAction::Cpu;
  }
  h.cpu_out().set_backpressure(30);
  regs::CpuCounters cpu_before = regs::cpu_counters(h);
  CpuPortCounts model_cpu_before = h.model().cpu_counts();
  CounterSnapshot counters_before = snapshot(h);

  // Flooding of the first frames, learning from them
  prime(h);

  // Known unicast goes to one port only, unknown unicast floods
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);
  for (unsigned port = 0; port < ports; ++port) {
    unsigned dest = (port + 2) % ports;
    h.send(port, addressed(unicast, Harness::station(dest), Harness::station(port)), false);
  }
  h.send(1, addressed(unicast, UNKNOWN_STATION, Harness::station(1)), false);
  h.drain(50000);

  // Multicast by a static entry with a mask that includes the CPU
  const Mac group = 0x01005E010203ull;
  PortMask mask = static_cast<PortMask>((1u << 1) | (1u << (3 % ports)) | cpu_bit);
  regs::fdb_static(h, group, 1, mask);
  h.model().fdb().add_static(group, 1, mask);
  h.run_ns(1000);
  std::vector<uint8_t> multicast = h.load_cases("multicast.pcap").at(0);
  for (unsigned index = 0; index < 4; ++index) {
    h.send(0, addressed(multicast, group, Harness::station(0)), false);
  }

  // LLDP and PTP trapped to the CPU
  std::vector<uint8_t> lldp = h.load_cases("lldp.pcap").at(0);
  std::vector<uint8_t> ptp = h.load_cases("ptp.pcap").at(0);
  Harness::put_mac(lldp, 6, Harness::station(2 % ports));
  Harness::put_mac(ptp, 6, Harness::station(4 % ports));
  h.send(2 % ports, lldp, false);
  h.send(4 % ports, ptp, false);
  h.drain(50000);

  // CPU injection: a 58-octet frame leaves padded, as 64 octets with its FCS
  std::vector<std::vector<uint8_t>> inject = h.load_cases("inject.pcap");
  CpuControl control;
  control.dest = 1u << 1;
  control.tclass = 2;
  h.inject(control, addressed(inject.at(0), Harness::station(1), CPU_STATION));
  CpuControl lookup;
  lookup.lookup = true;
  lookup.tclass = 5;
  h.inject(lookup, addressed(inject.at(1), Harness::station(3 % ports), CPU_STATION));
  // The CPU bit of a control beat is ignored, so this frame goes to port 2 only
  CpuControl with_cpu;
  with_cpu.dest = static_cast<PortMask>(cpu_bit | (1u << 2));
  h.inject(with_cpu, addressed(inject.at(1), Harness::station(2), CPU_STATION));

  // A runt and an oversize frame from the CPU are counted as errors and dropped
  std::vector<uint8_t> runt(inject.at(1).begin(), inject.at(1).begin() + 10);
  h.inject(control, runt);
  std::vector<uint8_t> oversize = addressed(inject.at(1), Harness::station(1), CPU_STATION);
  oversize.resize(MAX_STORED_OCTETS + 12, 0x5A);
  h.inject(control, oversize);
  h.drain(50000);

  // CPU port counters and their interrupt bits
  compare_cpu_counters(h, cpu_before, model_cpu_before);
  uint32_t irq = regs::irq_status(h);
  if (!(irq & KT_HOST_IRQ_CPU_RX)) h.error("IRQ_STATUS CPU_RX not set");
  if (!(irq & KT_HOST_IRQ_CPU_TX_ERROR)) h.error("IRQ_STATUS CPU_TX_ERROR not set");
  if (irq & KT_HOST_IRQ_CPU_RX_ABORT) h.error("IRQ_STATUS CPU_RX_ABORT set without an abort");
  compare_counters(h, counters_before);
  // Aging: with a short tick every silent station is gone after two sweep periods, so a
  // frame to one of them floods again
  const uint64_t tick = 2;
  const uint64_t period_ps = 4096 * tick * CORE_PERIOD_PS;
  uint64_t aged_before = h.read64(KT_WINDOW_FDB + KT_FDB_AGED);
  h.write(KT_WINDOW_FDB + KT_FDB_AGE_TICK, static_cast<uint32_t>(tick));
  h.model().fdb().set_sweep_period(period_ps);
  h.run_ns(3 * period_ps / 1000);
  h.send(0, addressed(unicast, Harness::station(3 % ports), Harness::station(0)), false);
  h.drain(50000);
  uint64_t aged = h.read64(KT_WINDOW_FDB + KT_FDB_AGED) - aged_before;
  std::printf("aging: %llu entries aged\n", static_cast<unsigned long long>(aged));
  if (aged < ports) h.error("aging removed fewer entries than there are stations");

  bool padded = false;
  for (const MpacketRecord& record : h.side(1).pins.mpackets()) {
    if (record.data_octets == 60 && record.ends_fcs) padded = true;
  }
  if (!padded) h.error("the 58-octet CPU frame did not leave as a 64-octet frame");
  return h.errors() == 0;
}

// QUEUE MARKING AND PREEMPTION ENABLE UNDER TRAFFIC

bool test_mode_changes(Harness& h) {
  if (!bring_up(h, false)) return false;
  prime(h);
  unsigned ports = h.ports();
  const unsigned dest = 1;
  std::vector<std::vector<uint8_t>> sizes = h.load_cases("sizes_stride.pcap");

  // Preemption on port 1 while frames flow to it
  for (unsigned index = 0; index < 60; ++index) {
    unsigned src = index % 2 == 0 ? 0 : 2;
    bool express = index % 5 == 0;
    std::vector<uint8_t> frame = sizes[(index * 11) % sizes.size()];
    if (express) frame = with_pcp(frame, EXPRESS_CLASS);
    h.send(src, addressed(frame, Harness::station(dest), Harness::station(src)), express);
  }
  h.run_ns(10000);
  regs::preemption(h, dest, true, true, 0);
  h.side(dest).partner.start_verification(PARTNER_VERIFY_WORDS);
  h.drain(300000);
  if (!regs::preempt_active(h, dest)) h.error("preemption did not become active on port 1");

  // Class 3 moves from preemptable to express while it is queued
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  for (unsigned index = 0; index < 40; ++index) {
    unsigned src = 2 + index % (ports - 2);
    std::vector<uint8_t> frame = with_pcp(index % 2 ? bulk : sizes[index % sizes.size()], 3);
    h.send(src, addressed(frame, Harness::station(dest), Harness::station(src)), false);
    if (index % 3 == 0) {
      h.send(0, addressed(with_pcp(bulk, 0), Harness::station(dest), Harness::station(0)), false);
    }
  }
  h.run_ns(15000);
  regs::express_queues(h, dest, static_cast<uint8_t>(EXPRESS_CLASSES | (1u << 3)));
  regs::apply(h);
  h.drain(400000);
  h.model().port(dest).express_classes |= 1u << 3;
  std::vector<uint8_t> late = with_pcp(h.load_cases("unicast.pcap").at(0), 3);
  h.send(2, addressed(late, Harness::station(dest), Harness::station(2)), false);
  h.drain(50000);
  if (!h.last_express(dest, 3)) h.error("class 3 still leaves port 1 as preemptable");
  if (h.skipped() != 0) h.error("frames lost across the mode changes");
  return h.errors() == 0;
}

// ADMISSION

// Five ports send to one port whose threshold holds two long frames. Every frame that does
// not arrive must be counted as an admission drop.
bool test_admission(Harness& h) {
  if (!bring_up(h, false)) return false;
  prime(h);
  const unsigned dest = 1;
  const uint32_t threshold = 48;
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest), threshold);
  regs::apply(h);
  h.model().buffer().port_threshold = threshold;
  h.model().set_admission_margin(1u << 20);  // the model cannot place the refusals in time

  regs::DropCounts before = regs::drops(h);
  uint64_t admit_before = h.read64(KT_WINDOW_BM + KT_BM_ADMIT_DROP(dest, 1));
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  for (unsigned index = 0; index < 12; ++index) {
    for (unsigned src = 0; src < h.ports(); ++src) {
      if (src == dest) continue;
      h.send(src, addressed(bulk, Harness::station(dest), Harness::station(src)), false);
    }
  }
  h.drain(300000);
  regs::DropCounts after = regs::drops(h);
  uint64_t refused = after.reason[KT_BM_DROP_ADMISSION] - before.reason[KT_BM_DROP_ADMISSION];
  uint64_t admit = h.read64(KT_WINDOW_BM + KT_BM_ADMIT_DROP(dest, 1)) - admit_before;
  std::printf("admission: %llu frames delivered, %llu missing, %llu counted as admission drops\n",
              static_cast<unsigned long long>(h.matched()),
              static_cast<unsigned long long>(h.skipped()),
              static_cast<unsigned long long>(refused));
  if (refused == 0) h.error("the threshold never refused a frame");
  if (h.skipped() != refused) h.error("missing frames and admission drops differ");
  if (admit != refused) h.error("ADMIT_DROP of class 1 differs from the admission drops");
  if (after.losses() - before.losses() != refused) h.error("drops counted under other reasons");
  return h.errors() == 0;
}

// PREEMPTION CORNERS

bool test_preempt_edges(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  const unsigned src = 0;
  const unsigned dest = 1;
  const unsigned express_src = 2;
  std::vector<std::vector<uint8_t>> edges = h.load_cases("preempt_edges.pcap");
  std::vector<uint8_t> express = h.load_cases("express128.pcap").at(0);
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);

  // Frames of 123 to 130 octets and a few sizes either side of one more minimum fragment,
  // offered for preemption at the switch's egress by express frames at random times
  for (unsigned round = 0; round < 6; ++round) {
    for (const std::vector<uint8_t>& frame : edges) {
      h.send(src, addressed(frame, Harness::station(dest), Harness::station(src)), false);
    }
  }
  std::uniform_int_distribution<uint64_t> gap(60, 400);
  uint64_t ready = h.side(express_src).partner.tx.octet_time() + 2000;
  for (unsigned index = 0; index < 60; ++index) {
    ready += gap(h.random());
    h.send(express_src,
           addressed(with_pcp(express, EXPRESS_CLASS), Harness::station(dest),
                     Harness::station(express_src)),
           true, ready);
  }

  // At the switch's receiver: an express frame on the exact octet at which the open
  // fragment reaches its minimum
  const unsigned exact_port = 3;
  MmTransmitter& partner = h.side(exact_port).partner.tx;
  for (unsigned index = 0; index < 8; ++index) {
    h.send(exact_port, addressed(bulk, Harness::station(4), Harness::station(exact_port)), false);
  }
  unsigned exact = 0;
  uint64_t last_cut = UINT64_MAX;
  regs::MmCounts hold_before = regs::mm_counts(h, dest);
  unsigned hold_rises = 0;
  bool hold = false;
  std::uniform_int_distribution<unsigned> hold_time(200, 1500);
  uint64_t next_hold_ns = 3000;
  uint64_t elapsed_ns = 0;
  while (elapsed_ns < 60000) {
    uint64_t cut = partner.first_cut_octet();
    if (cut != UINT64_MAX && cut != last_cut && cut > partner.octet_time() + 8) {
      last_cut = cut;
      h.send(exact_port,
             addressed(with_pcp(express, EXPRESS_CLASS), Harness::station(5),
                       Harness::station(exact_port)),
             true, cut);
      ++exact;
    }

    // HOLD on the egress port at random times, during final fragments among others
    if (elapsed_ns >= next_hold_ns) {
      hold = !hold;
      h.write(KT_WINDOW_SCHED + KT_SCHED_MM_CTL(dest), hold ? KT_SCHED_MM_CTL_HOLD : 0u);
      hold_rises += hold;
      next_hold_ns = elapsed_ns + hold_time(h.random());
    }
    h.run_ns(20);
    elapsed_ns += 20;
  }
  if (hold) h.write(KT_WINDOW_SCHED + KT_SCHED_MM_CTL(dest), 0);
  h.drain(300000);

  regs::MmCounts hold_after = regs::mm_counts(h, dest);
  std::printf("preemption corners: %llu cut frames on port %u, %u express frames at the "
              "minimum fragment, %u HOLD rises, switch counted %llu\n",
              static_cast<unsigned long long>(h.side(dest).fragments_out), dest, exact,
              hold_rises, static_cast<unsigned long long>(hold_after.hold - hold_before.hold));
  if (exact == 0) h.error("no express frame met the minimum fragment");
  if (hold_after.hold - hold_before.hold != hold_rises) {
    h.error("MM_HOLD does not count every rise of HOLD");
  }
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// LINK FAULT

// The partner of one port reports a local fault. The port goes down, answers with remote
// fault, drops what is queued for it, and comes back when the fault clears.
bool test_link_fault(Harness& h) {
  if (!bring_up(h, false)) return false;
  prime(h);
  const unsigned port = 4 % h.ports();
  PortSide& side = h.side(port);
  uint32_t status_address = static_cast<uint32_t>(regs::port_status_address(port));

  // The faulty partner sends nothing, so only traffic to the port is cut
  background(h, 20, port);
  h.run_ns(5000);
  side.input_uncertain = true;
  side.output_abort_allowed = true;
  h.model().set_unsure(port, true);
  side.partner.tx.set_link_fault(LinkFault::Local);
  h.run_ns(3000);
  uint32_t status = h.read(status_address);
  bool remote_seen = side.partner.rx.link_fault() == LinkFault::Remote;
  std::printf("link fault: STATUS 0x%08x during the fault, partner sees %s\n", status,
              remote_seen ? "remote fault" : "no remote fault");
  if (!(status & KT_PORT_STATUS_LOCAL_FAULT)) h.error("LOCAL_FAULT not set");
  if (status & (KT_PORT_STATUS_LINK_UP | KT_PORT_STATUS_PORT_UP)) {
    h.error("port still up with a local fault");
  }
  if (regs::link_up(h, port)) h.error("host STATUS shows the port up");
  if (!remote_seen) h.error("the port does not send remote fault");
  h.model().set_link(port, false);
  h.drain(300000);

  // Frames to the down port are dropped by the decision
  h.model().set_unsure(port, false);
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);
  unsigned other = (port + 1) % h.ports();
  for (unsigned index = 0; index < 4; ++index) {
    h.send(other, addressed(unicast, Harness::station(port), Harness::station(other)), false);
  }
  h.drain(50000);

  // Fault cleared: the port comes back and carries traffic again
  side.partner.tx.set_link_fault(LinkFault::None);
  if (!regs::wait_links(h, 50000)) h.error("the port did not come back up");
  h.run_ns(2000);
  h.model().set_link(port, true);
  side.input_uncertain = false;
  side.output_abort_allowed = false;
  uint64_t lost_before = h.skipped();
  prime(h);
  background(h, 10, h.ports());
  h.drain(300000);
  if (h.skipped() != lost_before) h.error("frames lost after the fault cleared");
  if (side.partner.rx.link_fault() != LinkFault::None) h.error("remote fault still sent");
  return h.errors() == 0;
}

// REGISTER MAP

bool test_registers(Harness& h) {
  h.reset_all();
  if (!regs::wait_init(h, 200000)) h.error("buffer manager never reported INIT_DONE");
  auto expect = [&](const char* what, uint32_t got, uint32_t want) {
    if (got != want) {
      char text[160];
      std::snprintf(text, sizeof text, "%s read 0x%08x, expected 0x%08x", what, got, want);
      h.error(text);
    }
  };
  expect("ID", h.read(KT_WINDOW_HOST + KT_HOST_ID), KT_HOST_ID_VALUE);
  expect("VERSION", h.read(KT_WINDOW_HOST + KT_HOST_VERSION), KT_HOST_VERSION_VALUE);
  uint32_t config = h.read(KT_WINDOW_HOST + KT_HOST_CONFIG);
  expect("CONFIG ports", (config & KT_HOST_CONFIG_NUM_PORTS_MASK) >> KT_HOST_CONFIG_NUM_PORTS_SHIFT,
         h.ports());
  expect("CONFIG cells", (config & KT_HOST_CONFIG_NUM_CELLS_MASK) >> KT_HOST_CONFIG_NUM_CELLS_SHIFT,
         h.options().num_cells & 0xFFFF);

  // Addresses that nothing decodes answer SLVERR, reads and writes alike
  const uint32_t undecoded[] = {KT_WINDOW_PORT(h.ports()), 0xE0000u, 0xF0004u,
                                KT_WINDOW_HOST + 0x0FFCu, KT_WINDOW_SCHED + 0x0FFCu,
                                KT_WINDOW_TIME + 0x0FFCu};
  for (uint32_t address : undecoded) {
    unsigned response = 0;
    h.read(address, &response);
    expect("read response of an undecoded address", response, KT_RESP_SLVERR);
    h.write(address, 0x12345678u, 0xF, &response);
    expect("write response of an undecoded address", response, KT_RESP_SLVERR);
  }

  // Strobes: only enabled octets change
  uint32_t vlan = KT_WINDOW_CLASSIFIER + KT_CLS_VLAN(0);
  expect("PVID reset", h.read(vlan) & KT_CLS_VLAN_PVID_MASK, 1);
  h.write(vlan, 0x00030123u);
  expect("VLAN", h.read(vlan), 0x00030123u);
  h.write(vlan, 0xFFFFFFFFu, 0x1);
  expect("VLAN after a one-octet write", h.read(vlan), 0x000301FFu);
  h.write(vlan, 0x00000001u);

  // Shadowed registers read back their shadow copy
  uint32_t pcp_map = KT_WINDOW_CLASSIFIER + KT_CLS_PCP_MAP(1);
  expect("PCP_MAP reset", h.read(pcp_map), KT_CLS_PCP_MAP_RESET);
  h.write(pcp_map, 0x01234567u);
  expect("PCP_MAP shadow", h.read(pcp_map), 0x01234567u);
  h.write(pcp_map, KT_CLS_PCP_MAP_RESET);
  regs::apply(h);

  // Interrupt: INIT_DONE has set its status bit, which is cleared by writing 1
  uint32_t status = regs::irq_status(h);
  expect("IRQ_STATUS INIT_DONE", status & KT_HOST_IRQ_INIT_DONE, KT_HOST_IRQ_INIT_DONE);
  if (h.top()->irq) h.error("irq high with no enable set");
  regs::irq_enable(h, KT_HOST_IRQ_INIT_DONE);
  h.run_ns(20);
  if (!h.top()->irq) h.error("irq low with INIT_DONE enabled and set");
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_STATUS, KT_HOST_IRQ_INIT_DONE);
  h.run_ns(20);
  if (h.top()->irq) h.error("irq still high after its status bit was cleared");
  expect("IRQ_STATUS after clearing", regs::irq_status(h) & KT_HOST_IRQ_INIT_DONE, 0);
  return h.errors() == 0;
}

// BUILD SMOKE

bool test_smoke(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);
  for (unsigned port = 0; port < h.ports(); ++port) {
    for (unsigned index = 0; index < 4; ++index) {
      unsigned dest = (port + 1 + index) % h.ports();
      if (dest == port) continue;
      h.send(port, addressed(unicast, Harness::station(dest), Harness::station(port)), index == 2);
    }
  }
  h.drain(100000);
  std::printf("smoke: %u ports, %u cells, %llu frames\n", h.ports(), h.options().num_cells,
              static_cast<unsigned long long>(h.matched()));
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// HELPERS OF THE EDGE TESTS

namespace {

constexpr uint16_t ETHERTYPE_TEST = 0x88B5;
constexpr uint16_t ETHERTYPE_LLDP = 0x88CC;
constexpr uint16_t ETHERTYPE_PTP = 0x88F7;

uint32_t port_reg(unsigned port, uint32_t offset) { return KT_WINDOW_PORT(port) + offset; }

// Untagged, or tagged with VID 1 when pcp is 0 to 7
std::vector<uint8_t> ethernet(Mac da, Mac sa, uint16_t ethertype, size_t stored, int pcp = -1) {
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
  octets[type_at] = static_cast<uint8_t>(ethertype >> 8);
  octets[type_at + 1] = static_cast<uint8_t>(ethertype);
  for (size_t index = type_at + 2; index < stored; ++index) {
    octets[index] = static_cast<uint8_t>(index * 7 + 3);
  }
  return octets;
}

using DropTable = std::vector<std::array<uint64_t, 7>>;

// DROP[d][r] of every port and the CPU
DropTable all_drops(Harness& h) {
  DropTable table;
  for (unsigned port = 0; port <= h.ports(); ++port) {
    std::array<uint64_t, 7> counts{};
    for (unsigned reason = 0; reason < 7; ++reason) {
      counts[reason] = h.read64(KT_WINDOW_BM + KT_BM_DROP(port, reason));
    }
    table.push_back(counts);
  }
  return table;
}

uint64_t drop_sum(const DropTable& after, const DropTable& before, unsigned reason) {
  uint64_t sum = 0;
  for (size_t port = 0; port < after.size(); ++port) sum += after[port][reason] - before[port][reason];
  return sum;
}

uint64_t admit_drops(Harness& h, unsigned port) {
  uint64_t sum = 0;
  for (unsigned tclass = 0; tclass < NUM_CLASSES; ++tclass) {
    sum += h.read64(KT_WINDOW_BM + KT_BM_ADMIT_DROP(port, tclass));
  }
  return sum;
}

void expect_value(Harness& h, const std::string& what, uint64_t got, uint64_t want) {
  if (got == want) return;
  char text[200];
  std::snprintf(text, sizeof text, "%s read 0x%llx, expected 0x%llx", what.c_str(),
                static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
  h.error(text);
}

// Resets of 8 to 10 cycles, each released for 1 to 12 cycles only, so every one comes
// before the FIFO's handshake of the one before has finished, some just after the write
// side is released
void plan_burst(std::deque<ResetStep>& plan, unsigned resets, unsigned round) {
  for (unsigned index = 0; index < resets; ++index) {
    plan.push_back({true, 8 + (index + round) % 3});
    plan.push_back({false, 1 + (5 * index + 3 * round) % 12});
  }
}

// Frames between every pair of ports that leaves one port out
void traffic_without(Harness& h, unsigned frames_per_port, unsigned left_out) {
  std::vector<std::vector<uint8_t>> sizes = h.load_cases("sizes_stride.pcap");
  unsigned ports = h.ports();
  for (unsigned port = 0; port < ports; ++port) {
    if (port == left_out) continue;
    for (unsigned index = 0; index < frames_per_port; ++index) {
      unsigned dest = (port + 1 + index % (ports - 1)) % ports;
      if (dest == left_out) dest = (dest + 1) % ports;
      if (dest == port) continue;
      h.send(port, addressed(sizes[(index * 5 + port) % sizes.size()], Harness::station(dest),
                             Harness::station(port)),
             false);
    }
  }
}

}  // namespace

// RESETS IN BURSTS

// Bursts of short receive resets on one port, of short transmit resets on another, and of
// both on a third, in mid-traffic. A register read and frames go in with the first cycle
// after every release.
bool test_reset_bursts(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  unsigned ports = h.ports();
  const unsigned rx_port = 2 % ports;
  const unsigned tx_port = 3 % ports;
  const unsigned both_port = 4 % ports;
  const unsigned resets_per_burst = 4;
  const unsigned bursts = 6;
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  CounterSnapshot before = snapshot(h);
  DropTable drops_before = all_drops(h);
  uint64_t matched_before = h.matched();
  std::vector<uint64_t> matched_to_before;
  std::vector<uint64_t> aborted_before;
  for (unsigned port = 0; port < ports; ++port) {
    matched_to_before.push_back(h.matched_to(port));
    aborted_before.push_back(h.side(port).aborted_out);
  }

  unsigned posted = 0;
  unsigned answered = 0;
  unsigned offered = 0;
  auto reap = [&] {
    while (h.axil().front_done()) {
      AxilMaster::Access access = h.axil().take();
      ++answered;
      if (access.response != 0) h.error("register access after a reset answered an error");
    }
  };
  // At a receive release the words left from before the reset are dropped, so the frames
  // start in the first cycle. At a transmit release they queue behind the raw words still
  // going out, so no frame of the port's own input is cut.
  auto offer = [&h, &posted, &offered, unicast, ports](unsigned port, bool receive) {
    PortSide& side = h.side(port);
    if (receive) {
      side.raw_in.clear();
      side.raw_partial.clear();
      side.raw_ended = false;
    }
    unsigned dest = (port + 2) % ports;
    for (unsigned index = 0; index < 3; ++index) {
      h.raw_frame(port, addressed(unicast, Harness::station(dest), Harness::station(port)), 8,
                  index == 0 && receive ? 0 : -1);
    }
    h.raw_flush(port);
    offered += 3;
    h.axil().post(false, static_cast<uint32_t>(regs::port_status_address(port)));
    ++posted;
  };
  PortSide& rx_side = h.side(rx_port);
  PortSide& tx_side = h.side(tx_port);
  PortSide& both_side = h.side(both_port);
  rx_side.raw_first = true;
  tx_side.raw_first = true;
  both_side.raw_first = true;
  rx_side.on_rx_release = [&offer, rx_port] { offer(rx_port, true); };
  tx_side.on_tx_release = [&offer, tx_port] { offer(tx_port, false); };

  auto burst = [&](PortSide& side, unsigned port, bool receive, bool transmit) {
    for (unsigned round = 0; round < bursts; ++round) {
      // Receive bursts land in a frame from the partner, transmit bursts in a frame on
      // the wire. The transmit port's partner stays silent, so the frames offered at each
      // release go out at once. Three short frames follow every release, so a start is
      // written soon after the FIFO's write side comes back.
      if (receive) {
        background(h, 10, ports);
        h.send(port, addressed(bulk, Harness::station((port + 1) % ports), Harness::station(port)),
               false);
      } else {
        background(h, 10, port);
      }
      bool inside = h.run_until(
          [&] { return receive ? side.shadow.in_mpacket() : side.pins.in_mpacket(); }, 100000);
      if (!inside) h.error("no frame to land a reset burst in");
      side.input_uncertain = true;
      side.output_abort_allowed = true;
      h.model().set_unsure(port, true);
      if (receive) plan_burst(side.rx_plan, resets_per_burst, round);
      if (transmit) plan_burst(side.tx_plan, resets_per_burst, round + 1);
      h.run_until(
          [&] {
            reap();
            return side.rx_plan.empty() && side.tx_plan.empty() && !h.axil().busy();
          },
          20000);
      h.run_ns(2000);
      reap();
      if (!regs::wait_links(h, 50000)) {
        h.error("port " + std::to_string(port) + " did not come back after a reset burst");
      }
      h.run_ns(1000);
      side.input_uncertain = false;
      h.model().set_unsure(port, false);
    }
    h.drain(600000);
    side.output_abort_allowed = false;
  };
  burst(rx_side, rx_port, true, false);
  h.note("receive bursts on port " + std::to_string(rx_port) + " done");
  burst(tx_side, tx_port, false, true);
  h.note("transmit bursts on port " + std::to_string(tx_port) + " done");
  both_side.on_rx_release = [&offer, both_port] { offer(both_port, true); };
  // Its partner keeps sending, so only the read goes in at a transmit release
  both_side.on_tx_release = [&h, &posted, both_port] {
    h.axil().post(false, static_cast<uint32_t>(regs::port_status_address(both_port)));
    ++posted;
  };
  burst(both_side, both_port, true, true);
  h.note("receive and transmit bursts on port " + std::to_string(both_port) + " done");
  both_side.on_rx_release = nullptr;
  both_side.on_tx_release = nullptr;
  rx_side.on_rx_release = nullptr;
  tx_side.on_tx_release = nullptr;

  // Ports that were not reset count exactly what the model expects
  CounterSnapshot after = snapshot(h);
  DropTable drops_after = all_drops(h);
  uint32_t quiet = ((1u << ports) - 1) & ~((1u << rx_port) | (1u << tx_port) | (1u << both_port));
  compare_counters(h, before, quiet);
  auto delta = [&](unsigned port, unsigned index) {
    return after.switch_counts[port][index] - before.switch_counts[port][index];
  };

  // Reset ports: bounded by the shadow receiver, which cannot tell the frames lost in the
  // FIFO at each reset from those the switch still took
  for (unsigned port : {rx_port, tx_port, both_port}) {
    const MacTally& ta = after.tally[port];
    const MacTally& tb = before.tally[port];
    auto status = [&](RxStatus code) {
      unsigned index = static_cast<unsigned>(code);
      return ta.rx_status[index] - tb.rx_status[index];
    };
    uint64_t good = ta.rx_frames[0] + ta.rx_frames[1] - tb.rx_frames[0] - tb.rx_frames[1];
    uint64_t uncertain = ta.rx_uncertain - tb.rx_uncertain;
    uint64_t rx_frames = delta(port, 0) + delta(port, 1);
    std::string name = "port " + std::to_string(port) + " ";
    std::printf("reset bursts: port %u received %llu good frames, the model %llu of which %llu "
                "uncertain, %llu aborts against %llu\n",
                port, static_cast<unsigned long long>(rx_frames),
                static_cast<unsigned long long>(good), static_cast<unsigned long long>(uncertain),
                static_cast<unsigned long long>(delta(port, 12)),
                static_cast<unsigned long long>(status(RxStatus::Abort)));
    if (rx_frames > good || rx_frames + uncertain < good) {
      h.error(name + "RX_FRAMES outside the model's bounds");
    }
    if (delta(port, 12) > status(RxStatus::Abort)) h.error(name + "RX_ABORTS above the model");
    const std::pair<unsigned, RxStatus> exact[] = {
        {8, RxStatus::Fcs}, {9, RxStatus::Runt}, {10, RxStatus::Oversize}, {11, RxStatus::Code}};
    for (const auto& item : exact) {
      if (delta(port, item.first) != status(item.second)) {
        h.error(name + regs::port_counter_name(item.first) + " counted " +
                std::to_string(delta(port, item.first)) + ", the model " +
                std::to_string(status(item.second)));
      }
    }
    uint64_t sent = h.matched_to(port) - matched_to_before[port];
    uint64_t cut = h.side(port).aborted_out - aborted_before[port];
    uint64_t tx_frames = delta(port, 4) + delta(port, 5);
    unsigned resets = 2 * bursts * resets_per_burst;
    if (tx_frames < sent || tx_frames > sent + cut + 2 * resets) {
      h.error(name + "TX_FRAMES " + std::to_string(tx_frames) + " against " +
              std::to_string(sent) + " delivered and " + std::to_string(cut) + " cut");
    }
  }

  // Every frame a port counted, good or not, left once or was counted once as dropped. A
  // frame cut on the wire by a transmit reset may show in TX_ABORTS only.
  const unsigned received_counters[] = {0, 1, 8, 9, 10, 11, 12, 15};
  uint64_t received = 0;
  uint64_t tx_aborts = 0;
  uint64_t cut = 0;
  for (unsigned port = 0; port < ports; ++port) {
    for (unsigned index : received_counters) received += delta(port, index);
    tx_aborts += delta(port, 14);
    cut += h.side(port).aborted_out - aborted_before[port];
  }
  uint64_t counted = 0;
  std::string by_reason;
  for (unsigned reason = 0; reason <= 6; ++reason) {
    uint64_t count = drop_sum(drops_after, drops_before, reason);
    counted += count;
    by_reason += " " + std::to_string(count);
  }
  uint64_t delivered = h.matched() - matched_before;
  std::printf("reset bursts: %u resets, %u frames offered and %u reads posted at a release, %u "
              "answered, %llu frames received, %llu delivered, drops by reason%s, %llu TX_ABORTS, "
              "%llu cut on the wire\n",
              4 * bursts * resets_per_burst, offered, posted, answered,
              static_cast<unsigned long long>(received), static_cast<unsigned long long>(delivered),
              by_reason.c_str(), static_cast<unsigned long long>(tx_aborts),
              static_cast<unsigned long long>(cut));
  if (delivered + counted > received) h.error("more frames delivered or dropped than received");
  if (received > delivered + counted + tx_aborts + cut) {
    h.error("frames received that were neither delivered nor counted as dropped");
  }
  if (answered != posted) h.error("not every access posted at a release was answered");
  unsigned planned = bursts * resets_per_burst;
  if (rx_side.rx_resets != planned || tx_side.tx_resets != planned ||
      both_side.rx_resets != planned || both_side.tx_resets != planned) {
    h.error("not every planned reset was driven");
  }
  return h.errors() == 0;
}

// CORE RESETS IN BURSTS

// A burst of short core resets in mid-traffic, each before the FIFO handshakes of the one
// before have finished. The ports come back disabled, so no port may start an mPacket
// after the burst, and a read in the first cycle after every release answers.
bool test_core_reset_bursts(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  unsigned ports = h.ports();
  background(h, 20, ports);
  bool inside = h.run_until([&] { return h.side(1).pins.in_mpacket(); }, 50000);
  if (!inside) h.error("no frame on the wire to land the burst in");

  // Everything queued may be lost, and the switch comes back with every port disabled and
  // an empty database
  for (unsigned port = 0; port <= ports; ++port) h.model().set_unsure(port, true);
  for (unsigned port = 0; port < ports; ++port) {
    h.side(port).output_abort_allowed = true;
    h.side(port).input_uncertain = true;
    h.model().port(port).enabled = false;
    h.model().set_link(port, false);
  }
  h.model().fdb().clear_learned();
  std::vector<size_t> records_from;
  for (unsigned port = 0; port < ports; ++port) records_from.push_back(h.side(port).pins.mpackets().size());

  unsigned posted = 0;
  unsigned answered = 0;
  h.on_core_release([&h, &posted] {
    h.axil().post(false, KT_WINDOW_HOST + KT_HOST_ID);
    ++posted;
  });
  const unsigned resets = 8;
  for (unsigned round = 0; round < 2; ++round) plan_burst(h.core_plan(), resets / 2, round);
  uint64_t burst_ps = h.now_ps();
  h.run_until(
      [&] {
        while (h.axil().front_done()) {
          AxilMaster::Access access = h.axil().take();
          ++answered;
          if (access.response != 0 || access.read_data != KT_HOST_ID_VALUE) {
            h.error("ID read after a core reset answered wrong");
          }
        }
        return h.core_plan().empty() && !h.axil().busy();
      },
      20000);
  h.on_core_release(nullptr);
  h.run_ns(5000);

  // Only the end of a cut mPacket may follow the first reset
  unsigned late = 0;
  for (unsigned port = 0; port < ports; ++port) {
    PortSide& side = h.side(port);
    const auto& records = side.pins.mpackets();
    for (size_t index = records_from[port]; index < records.size(); ++index) {
      if (side.out_word_ps.at(records[index].start_word) > burst_ps + 400 * 1000) ++late;
    }
    if (side.pins.in_mpacket()) ++late;
  }
  std::printf("core reset bursts: %u resets, %u reads posted at a release, %u answered, %u "
              "mPackets started after the burst\n",
              resets, posted, answered, late);
  if (late != 0) h.error("a port transmitted after the core reset burst with every port disabled");
  if (answered != posted || posted != resets) h.error("not every read after a release was answered");
  h.drain(100000);
  for (unsigned port = 0; port <= ports; ++port) h.model().set_unsure(port, false);
  for (unsigned port = 0; port < ports; ++port) {
    h.side(port).output_abort_allowed = false;
    h.side(port).input_uncertain = false;
  }
  uint64_t lost_before = h.skipped();

  // Set up again and check that it runs clean
  if (!regs::wait_init(h, 200000)) h.error("no INIT_DONE after the core reset burst");
  for (unsigned port = 0; port < ports; ++port) regs::express_queues(h, port, EXPRESS_CLASSES);
  regs::apply(h);
  for (unsigned port = 0; port < ports; ++port) {
    regs::port_enable(h, port, true);
    h.model().port(port).enabled = true;
  }
  if (!regs::wait_links(h, 100000)) h.error("links did not come back after the burst");
  for (unsigned port = 0; port < ports; ++port) h.model().set_link(port, true);
  CounterSnapshot before = snapshot(h);
  prime(h);
  background(h, 20, ports);
  h.drain(500000);
  compare_counters(h, before);
  if (h.skipped() != lost_before) h.error("frames lost after the core reset burst");
  return h.errors() == 0;
}

// RECEIVE CLOCK LOSS

// The receive clock of one port stops in the middle of a frame while a pMAC frame is open,
// and comes back 20 us later.
bool test_rx_clock_loss(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  unsigned ports = h.ports();
  const unsigned port = 1;
  PortSide& side = h.side(port);
  uint32_t status_address = static_cast<uint32_t>(regs::port_status_address(port));
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);
  CounterSnapshot before = snapshot(h);
  DropTable drops_before = all_drops(h);
  uint64_t filtered_before = h.model().drops().filter;
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS, 0xFFFFFFFFu);

  traffic_without(h, 20, port);
  for (unsigned index = 0; index < 4; ++index) {
    h.send(port, addressed(bulk, Harness::station(0), Harness::station(port)), false);
  }
  express_between(h, port, 2 % ports, 8, 771, 400);
  if (!h.run_until([&] { return side.shadow.in_mpacket() && side.shadow.pmac_open(); }, 100000)) {
    h.error("no open pMAC frame to stop the clock in");
    return false;
  }
  h.stop_rx_clock(port);
  side.shadow.reset();
  uint64_t stopped_ps = h.now_ps();

  // Detection takes 255 core cycles without a heartbeat edge
  h.run_ns(450);
  uint32_t early = h.read(status_address);
  h.run_until([&] { return h.now_ps() - stopped_ps > 1300 * 1000; }, 5000);
  uint32_t late = h.read(status_address);
  uint32_t host_status = h.read(KT_WINDOW_HOST + KT_HOST_STATUS);
  uint32_t port_events = h.read(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS);
  uint32_t scheduler_links = h.read(KT_WINDOW_SCHED + KT_SCHED_LINK_STATUS);
  std::printf("receive clock loss: STATUS 0x%08x after 450 ns, 0x%08x after 1.3 us\n", early, late);
  if (!(early & KT_PORT_STATUS_RX_CLOCK_OK) || !(early & KT_PORT_STATUS_LINK_UP)) {
    h.error("the clock was declared lost before 708 ns");
  }
  if (late & (KT_PORT_STATUS_RX_CLOCK_OK | KT_PORT_STATUS_LINK_UP | KT_PORT_STATUS_PORT_UP |
              KT_PORT_STATUS_PREEMPT_ACTIVE)) {
    h.error("port still up 1.3 us after its receive clock stopped");
  }
  if (!(late & KT_PORT_STATUS_RX_READY)) h.error("RX_READY fell without a receive reset");
  if ((host_status >> (KT_HOST_STATUS_PORT_UP_SHIFT + port)) & 1u) {
    h.error("host STATUS shows the port up");
  }
  if ((scheduler_links >> port) & 1u) h.error("the scheduler's LINK_STATUS shows the port up");
  if (!((port_events >> KT_HOST_IRQ_PORT_SHIFT(port)) & KT_PORT_EVENT_LINK)) {
    h.error("no link event for the lost clock");
  }
  h.model().set_link(port, false);

  // Frames to the port while it is down are dropped by the decision
  for (unsigned index = 0; index < 4; ++index) {
    h.send(0, addressed(unicast, Harness::station(port), Harness::station(0)), false);
  }
  traffic_without(h, 10, port);
  h.run_ns(20000);

  // The partner stays silent for 2.5 us after the clock returns, so its next frame finds
  // the link up again
  side.raw_first = true;
  for (unsigned index = 0; index < 400; ++index) side.raw_in.push_back(XgmiiWord::idle());
  h.model().set_link(port, true);
  h.start_rx_clock(port);
  uint64_t restarted_ps = h.now_ps();
  if (!regs::wait_links(h, 20000)) h.error("the port did not come back with its clock");
  uint32_t back = h.read(status_address);
  std::printf("receive clock loss: up again %.2f us after the clock returned, STATUS 0x%08x\n",
              static_cast<double>(h.now_ps() - restarted_ps) / 1e6, back);
  if (!(back & KT_PORT_STATUS_RX_CLOCK_OK)) h.error("RX_CLOCK_OK not back with the clock");
  if (!((h.read(KT_WINDOW_SCHED + KT_SCHED_LINK_STATUS) >> port) & 1u)) {
    h.error("the scheduler's LINK_STATUS does not show the port up again");
  }
  if (side.raw_in.empty()) h.error("the port took longer than the partner's silence");

  // Verification restarts with the link, and traffic flows both ways again
  bool verified = h.run_until(
      [&] { return regs::verify_state(h, port) == regs::Verify::Succeeded; }, 60000);
  if (!verified) h.error("verification did not succeed again after the clock returned");
  for (unsigned index = 0; index < 8; ++index) {
    h.send(port, addressed(unicast, Harness::station(3 % ports), Harness::station(port)), false);
    h.send(3 % ports, addressed(unicast, Harness::station(port), Harness::station(3 % ports)), false);
  }
  traffic_without(h, 5, port);
  h.drain(400000);
  if (h.skipped() != 0) h.error("frames lost on the ports that kept their clocks");

  uint64_t expected_errors = compare_counters(h, before);
  DropTable drops_after = all_drops(h);
  uint64_t decision_drops = drop_sum(drops_after, drops_before, KT_BM_DROP_DECISION);
  uint64_t filtered = h.model().drops().filter - filtered_before;
  std::printf("receive clock loss: %llu frames dropped by the decision, the model %llu, %llu "
              "receive errors expected\n",
              static_cast<unsigned long long>(decision_drops),
              static_cast<unsigned long long>(filtered),
              static_cast<unsigned long long>(expected_errors));
  if (decision_drops != filtered) h.error("decision drops differ from the model");
  if (expected_errors == 0) h.error("the stopped frame was not counted by the model");
  return h.errors() == 0;
}

// A core reset while the receive clock of one port is stopped. That port's FIFO handshake
// cannot finish, so RX_READY stays low until the clock runs again.
bool test_rx_clock_core_reset(Harness& h) {
  if (!bring_up(h, false)) return false;
  prime(h);
  unsigned ports = h.ports();
  const unsigned port = 1;
  h.stop_rx_clock(port);
  h.side(port).shadow.reset();
  h.run_ns(2000);

  for (unsigned index = 0; index <= ports; ++index) h.model().set_unsure(index, true);
  for (unsigned index = 0; index < ports; ++index) {
    h.side(index).output_abort_allowed = true;
    h.side(index).input_uncertain = true;
    h.model().port(index).enabled = false;
    h.model().set_link(index, false);
  }
  h.model().fdb().clear_learned();
  h.set_core_reset(true);
  h.run_ns(200);
  h.set_core_reset(false);
  if (!regs::wait_init(h, 200000)) h.error("no INIT_DONE after the core reset");
  h.drain(20000);
  for (unsigned index = 0; index <= ports; ++index) h.model().set_unsure(index, false);
  for (unsigned index = 0; index < ports; ++index) {
    h.side(index).output_abort_allowed = false;
    h.side(index).input_uncertain = false;
  }

  uint32_t stopped = h.read(port_reg(port, KT_PORT_STATUS));
  uint32_t running = h.read(port_reg(0, KT_PORT_STATUS));
  h.run_ns(5000);
  uint32_t still = h.read(port_reg(port, KT_PORT_STATUS));
  h.start_rx_clock(port);
  bool ready = h.run_until(
      [&] { return (h.read(port_reg(port, KT_PORT_STATUS)) & KT_PORT_STATUS_RX_READY) != 0; }, 5000);
  std::printf("receive clock and core reset: STATUS 0x%08x with the clock stopped, 0x%08x on a "
              "port with its clock, RX_READY %s after the clock returned\n",
              stopped, running, ready ? "set" : "not set");
  if ((stopped | still) & KT_PORT_STATUS_RX_READY) h.error("RX_READY set without a receive clock");
  if (!(running & KT_PORT_STATUS_RX_READY)) h.error("RX_READY not set on a port with its clock");
  if (!ready) h.error("RX_READY not set once the clock returned");

  // Set up again and check that every port runs clean
  for (unsigned index = 0; index < ports; ++index) {
    regs::express_queues(h, index, EXPRESS_CLASSES);
  }
  regs::apply(h);
  for (unsigned index = 0; index < ports; ++index) {
    regs::port_enable(h, index, true);
    h.model().port(index).enabled = true;
  }
  if (!regs::wait_links(h, 100000)) h.error("links did not come back");
  for (unsigned index = 0; index < ports; ++index) h.model().set_link(index, true);
  uint64_t lost_before = h.skipped();
  CounterSnapshot before = snapshot(h);
  prime(h);
  background(h, 10, ports);
  h.drain(400000);
  compare_counters(h, before);
  if (h.skipped() != lost_before) h.error("frames lost after the clock returned");
  return h.errors() == 0;
}

// SHORT GAPS

// Raw express frames whose gaps run from 1 to 8 octets, with the next start in lane 0 or
// lane 4 after a start in either lane. The shadow receiver shifts lanes as the receive
// front end does, so a /T/ lost before a lane-0 start after shifted traffic is a code
// error on both sides.
bool test_short_gaps(Harness& h) {
  if (!bring_up(h, false)) return false;
  prime(h);
  const unsigned port = 0;
  const unsigned dest = 1 % h.ports();
  PortSide& side = h.side(port);
  side.shadow.set_lane_shift(true);
  h.run_ns(100);
  CounterSnapshot before = snapshot(h);
  std::vector<uint8_t> unicast =
      addressed(h.load_cases("unicast.pcap").at(0), Harness::station(dest), Harness::station(port));
  const std::pair<unsigned, unsigned> lanes[] = {{0, 0}, {0, 4}, {4, 4}, {4, 0}};
  unsigned frames = 0;
  unsigned short_lane4 = 0;
  unsigned short_lane0 = 0;
  for (unsigned pass = 0; pass < 2; ++pass) {
    int lane = 0;
    unsigned gap = 12;
    for (unsigned wanted = 1; wanted <= 8; ++wanted) {
      for (const auto& pair : lanes) {
        // A length that puts /T/ the wanted gap before a start in the next lane
        unsigned stored = 64 + 8 * pass;
        while ((pair.first + stored + 12 + wanted) % 8 != pair.second) ++stored;
        std::vector<uint8_t> frame = unicast;
        frame.resize(stored, 0x3C);
        h.raw_frame(port, frame, gap, lane);
        lane = static_cast<int>(pair.second);
        gap = wanted;
        ++frames;
        if (wanted < 5 && pair.second == 4) ++short_lane4;
        if (wanted < 5 && pair.second == 0) ++short_lane0;
      }
    }
    std::vector<uint8_t> last = unicast;
    last.resize(64, 0x3C);
    h.raw_frame(port, last, gap, lane);
    h.raw_flush(port);
    ++frames;
  }
  h.drain(200000);
  uint64_t code_errors = side.tally.rx_status[static_cast<unsigned>(RxStatus::Code)] -
                         before.tally[port].rx_status[static_cast<unsigned>(RxStatus::Code)];
  std::printf("short gaps: %u frames, %u gaps under 5 octets before a lane-4 start and %u before "
              "a lane-0 start, %llu frames lost as code errors by the model, %llu delivered\n",
              frames, short_lane4, short_lane0, static_cast<unsigned long long>(code_errors),
              static_cast<unsigned long long>(h.matched_from(port)));
  compare_counters(h, before);
  if (code_errors == 0) h.error("no /T/ was lost before a lane-0 start");
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// RUNT BURST

// Runts of 12 to 19 octets back to back with the shortest gap on every port at once, then
// one good frame from every port. Each runt is a frame start, so the classifier's record
// queues and the buffer manager's decisions see far more starts than frames of 64 octets
// can make. Every good frame must still go where its own decision sends it.
bool test_runt_burst(Harness& h) {
  if (!bring_up(h, false)) return false;
  prime(h);
  for (unsigned port = 0; port < h.ports(); ++port) h.side(port).shadow.set_lane_shift(true);
  h.run_ns(100);
  CounterSnapshot before = snapshot(h);
  const unsigned runts = 300;
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);
  for (unsigned port = 0; port < h.ports(); ++port) {
    int lane = 0;
    for (unsigned index = 0; index < runts; ++index) {
      std::vector<uint8_t> runt(8 + index % 8, static_cast<uint8_t>(0x40 + port));
      h.raw_frame(port, runt, 1, lane);
      lane = 4 - lane;
    }
    h.raw_flush(port);
  }
  for (unsigned port = 0; port < h.ports(); ++port) {
    unsigned dest = (port + 1) % h.ports();
    h.send(port, addressed(unicast, Harness::station(dest), Harness::station(port)), false);
  }
  h.drain(200000);
  uint64_t runts_seen = 0;
  for (unsigned port = 0; port < h.ports(); ++port) {
    runts_seen += h.side(port).tally.rx_status[static_cast<unsigned>(RxStatus::Runt)] -
                  before.tally[port].rx_status[static_cast<unsigned>(RxStatus::Runt)];
  }
  std::printf("runt burst: %u runts on each of %u ports, %llu counted as runts by the model, "
              "the rest lost their /T/ before a lane-0 start\n",
              runts, h.ports(), static_cast<unsigned long long>(runts_seen));
  compare_counters(h, before);
  if (runts_seen == 0) h.error("no runt reached the receivers");
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// CPU STREAM

// The CPU stalls inside frames for 15 us at a time while every port sends to it. Frames
// queued before a stall are delivered whole, the CPU queue refuses what does not fit,
// and nothing is aborted, because the CPU stream never goes down.
bool test_cpu_stream(Harness& h) {
  if (!bring_up(h, false)) return false;
  prime(h);
  unsigned ports = h.ports();
  unsigned cpu = ports;
  const Mac group = 0x01005E7F0001ull;
  PortMask cpu_only = static_cast<PortMask>(1u << cpu);
  regs::fdb_static(h, group, 1, cpu_only);
  h.model().fdb().add_static(group, 1, cpu_only);
  const uint32_t threshold = 120;
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(cpu), threshold);
  regs::apply(h);
  h.model().buffer().port_thresholds[cpu] = threshold;
  h.model().set_admission_margin(1u << 20);  // refusals depend on the CPU's pace
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_STATUS, 0xFFFFFFFFu);

  regs::CpuCounters cpu_before = regs::cpu_counters(h);
  CpuPortCounts model_cpu_before = h.model().cpu_counts();
  DropTable drops_before = all_drops(h);
  uint64_t admit_before = admit_drops(h, cpu);
  uint64_t skipped_before = h.skipped_to(cpu);
  std::vector<std::vector<uint8_t>> sizes = h.load_cases("sizes_stride.pcap");
  for (unsigned round = 0; round < 6; ++round) {
    for (unsigned port = 0; port < ports; ++port) {
      h.send(port, addressed(sizes[(round * 7 + port * 3) % sizes.size()], group,
                             Harness::station(port)),
             false);
    }
  }
  std::vector<std::vector<uint8_t>> inject = h.load_cases("inject.pcap");
  CpuControl control;
  control.dest = static_cast<PortMask>(1u << 2);
  for (unsigned index = 0; index < 4; ++index) {
    h.inject(control, addressed(inject.at(1), Harness::station(2), CPU_STATION));
  }

  unsigned stalls = 0;
  while (stalls < 6) {
    h.cpu_out().set_backpressure(0);
    if (!h.run_until([&] { return h.cpu_out().in_frame(); }, 50000)) break;
    h.cpu_out().set_backpressure(100);
    ++stalls;
    h.run_ns(15000);
  }

  // The last stall left the stream quiet for 15 us, which the drain would take for the end
  // of the droppable frames
  h.cpu_out().set_backpressure(30);
  h.run_ns(5000);
  h.drain(600000);

  DropTable drops_after = all_drops(h);
  uint64_t refused = drop_sum(drops_after, drops_before, KT_BM_DROP_ADMISSION);
  uint64_t admit = admit_drops(h, cpu) - admit_before;
  uint64_t missing = h.skipped_to(cpu) - skipped_before;
  uint32_t irq = regs::irq_status(h);
  std::printf("cpu stream: %u stalls inside a frame, %llu frames to the CPU, %llu missing, %llu "
              "refused by admission, %llu aborted\n",
              stalls, static_cast<unsigned long long>(h.matched_to(cpu)),
              static_cast<unsigned long long>(missing), static_cast<unsigned long long>(refused),
              static_cast<unsigned long long>(h.cpu_aborts()));
  compare_cpu_counters(h, cpu_before, model_cpu_before);
  if (stalls < 6) h.error("the CPU stream was not caught inside a frame six times");
  if (h.cpu_aborts() != 0) h.error("a frame to the CPU ended with an abort beat");
  if (irq & KT_HOST_IRQ_CPU_RX_ABORT) h.error("IRQ_STATUS CPU_RX_ABORT set");
  if (refused == 0) h.error("the stalls never filled the CPU queue");
  if (refused != missing) h.error("frames missing at the CPU and admission drops differ");
  if (admit != missing) h.error("ADMIT_DROP of the CPU port differs from the missing frames");
  return h.errors() == 0;
}

// CLASS AND PORT THRESHOLDS, RESERVE

namespace {

// Cells the model holds for a port and class: frames certain to be queued, and all of them
std::pair<uint64_t, uint64_t> model_cells(Harness& h, unsigned egress, int tclass) {
  uint64_t certain = 0;
  uint64_t all = 0;
  for (unsigned src = 0; src <= h.ports(); ++src) {
    for (unsigned index = 0; index < NUM_CLASSES; ++index) {
      if (tclass >= 0 && index != static_cast<unsigned>(tclass)) continue;
      for (const Expected& frame : h.model().stream(egress, src, index)) {
        all += frame.cells;
        if (!frame.may_drop) certain += frame.cells;
      }
    }
  }
  return {certain, all};
}

}  // namespace

// Port 1 is held with HOLD, so what is sent to it stays queued, and frames are sent one
// at a time so every decision sees settled counts. The reader may have taken the first
// cells of the head frame, so the model treats a margin of 8 cells as either side.
bool test_thresholds(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  unsigned ports = h.ports();
  unsigned cells = h.options().num_cells;
  const unsigned dest = 1;
  const unsigned margin = 8;
  SwitchModel& model = h.model();
  BufferConfig& buffer = model.buffer();
  const unsigned reserve_reset = 24 * (2 * ports + 1);
  DropTable drops_before = all_drops(h);
  DropCounts model_before = model.drops();
  uint64_t admit_before = admit_drops(h, dest);
  uint64_t skipped_before = h.skipped_to(dest);
  model.set_admission_margin(margin);
  expect_value(h, "RESERVE reset", h.read(KT_WINDOW_BM + KT_BM_RESERVE), reserve_reset);
  expect_value(h, "PORT_THRESHOLD reset", h.read(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest)), cells);
  expect_value(h, "CLASS_THRESHOLD reset", h.read(KT_WINDOW_BM + KT_BM_CLASS_THRESHOLD(dest, 2)),
               cells);
  // A shadowed threshold written without CFG_APPLY changes nothing
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest), 0);
  expect_value(h, "PORT_THRESHOLD shadow", h.read(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest)), 0);
  h.send(0, ethernet(Harness::station(dest), Harness::station(0), ETHERTYPE_TEST, 100, 2), false);
  h.drain(50000);
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest), cells);

  h.write(KT_WINDOW_SCHED + KT_SCHED_MM_CTL(dest), KT_SCHED_MM_CTL_HOLD);
  h.run_ns(500);

  // 250 stored octets, four cells
  auto trickle = [&](unsigned src, unsigned pcp, unsigned count) {
    for (unsigned index = 0; index < count; ++index) {
      h.send(src, ethernet(Harness::station(dest), Harness::station(src), ETHERTYPE_TEST, 250,
                           static_cast<int>(pcp)),
             false);
      h.run_ns(1500);
    }
  };
  auto occupancy = [&](const char* phase, unsigned tclass) {
    uint32_t port_cells = h.read(KT_WINDOW_BM + KT_BM_PORT_CELLS(dest)) & KT_BM_CELLS_MASK;
    uint32_t class_cells = h.read(KT_WINDOW_BM + KT_BM_CLASS_CELLS(dest, tclass)) & KT_BM_CELLS_MASK;
    std::pair<uint64_t, uint64_t> port_model = model_cells(h, dest, -1);
    std::pair<uint64_t, uint64_t> class_model = model_cells(h, dest, static_cast<int>(tclass));
    std::printf("thresholds, %s: PORT_CELLS %u (model %llu to %llu), CLASS_CELLS %u (model %llu "
                "to %llu)\n",
                phase, port_cells, static_cast<unsigned long long>(port_model.first),
                static_cast<unsigned long long>(port_model.second), class_cells,
                static_cast<unsigned long long>(class_model.first),
                static_cast<unsigned long long>(class_model.second));
    if (port_cells > port_model.second || port_cells + margin < port_model.first) {
      h.error(std::string("PORT_CELLS outside the model's bounds, ") + phase);
    }
    if (class_cells > class_model.second || class_cells + margin < class_model.first) {
      h.error(std::string("CLASS_CELLS outside the model's bounds, ") + phase);
    }
  };
  auto refusals = [&] { return model.drops().admission_frames + model.drops().reserve; };

  // Class 2 refused at 40 cells
  h.write(KT_WINDOW_BM + KT_BM_CLASS_THRESHOLD(dest, 2), 40);
  regs::apply(h);
  buffer.class_thresholds[{dest, 2}] = 40;
  uint64_t mark = refusals();
  trickle(0, 2, 16);
  occupancy("class 2 at 40", 2);
  if (refusals() == mark) h.error("the class threshold refused nothing the model was sure of");

  // The port refused at 90 cells, class 3 far from its own threshold
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest), 90);
  regs::apply(h);
  buffer.port_thresholds[dest] = 90;
  mark = refusals();
  trickle(2 % ports, 3, 16);
  occupancy("port at 90", 3);
  if (refusals() == mark) h.error("the port threshold refused nothing the model was sure of");

  // Every frame start refused once the held frames take the free cells below the reserve
  uint32_t reserve = static_cast<uint32_t>(cells - model.held_cells() - 40);
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest), cells);
  h.write(KT_WINDOW_BM + KT_BM_CLASS_THRESHOLD(dest, 2), cells);
  h.write(KT_WINDOW_BM + KT_BM_RESERVE, reserve);
  expect_value(h, "RESERVE shadow", h.read(KT_WINDOW_BM + KT_BM_RESERVE), reserve);
  regs::apply(h);
  buffer.port_thresholds.erase(dest);
  buffer.class_thresholds.erase({dest, 2});
  buffer.reserve_cells = reserve;
  uint64_t reserve_mark = model.drops().reserve;
  trickle(3 % ports, 4, 20);
  occupancy("reserve", 4);
  if (model.drops().reserve == reserve_mark) h.error("the reserve refused nothing the model was sure of");

  // A threshold of zero refuses every frame to the port
  h.write(KT_WINDOW_BM + KT_BM_RESERVE, reserve_reset);
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest), 0);
  regs::apply(h);
  buffer.reserve_cells = reserve_reset;
  buffer.port_thresholds[dest] = 0;
  mark = refusals();
  trickle(4 % ports, 5, 4);
  if (refusals() - mark != 4) h.error("a zero threshold let a frame through in the model");

  // Release
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(dest), cells);
  regs::apply(h);
  buffer.port_thresholds.erase(dest);
  h.write(KT_WINDOW_SCHED + KT_SCHED_MM_CTL(dest), 0);
  h.drain(400000);

  DropTable drops_after = all_drops(h);
  uint64_t admission = drop_sum(drops_after, drops_before, KT_BM_DROP_ADMISSION);
  uint64_t reserved = drop_sum(drops_after, drops_before, KT_BM_DROP_RESERVE);
  uint64_t certain_admission = model.drops().admission_frames - model_before.admission_frames;
  uint64_t certain_reserve = model.drops().reserve - model_before.reserve;
  uint64_t missing = h.skipped_to(dest) - skipped_before;
  uint64_t admit = admit_drops(h, dest) - admit_before;
  std::printf("thresholds: %llu admission drops (model %llu certain), %llu reserve drops (model "
              "%llu certain), %llu frames the model let go missing, %llu delivered\n",
              static_cast<unsigned long long>(admission),
              static_cast<unsigned long long>(certain_admission),
              static_cast<unsigned long long>(reserved),
              static_cast<unsigned long long>(certain_reserve),
              static_cast<unsigned long long>(missing),
              static_cast<unsigned long long>(h.matched_to(dest)));
  if (admission + reserved != certain_admission + certain_reserve + missing) {
    h.error("missing frames and counted drops differ");
  }
  if (admission < certain_admission) h.error("fewer admission drops than the model is sure of");
  if (reserved < certain_reserve) h.error("fewer reserve drops than the model is sure of");
  if (admit != admission) h.error("ADMIT_DROP of the port differs from the admission drops");
  uint64_t other = 0;
  for (unsigned reason : {2u, 3u, 5u, 6u}) other += drop_sum(drops_after, drops_before, reason);
  if (other != 0) h.error("drops counted under other reasons");
  return h.errors() == 0;
}

// LINK-LOCAL, LLDP AND PTP TRAPS

bool test_traps(Harness& h) {
  if (!bring_up(h, false)) return false;
  prime(h);
  unsigned ports = h.ports();
  struct Setting {
    uint32_t link_local, lldp, ptp;
  };
  // Register codes: 0 forward, 1 CPU, 2 and 3 drop. The last port keeps its reset value.
  const Setting settings[] = {{1, 1, 1}, {2, 2, 2}, {0, 0, 0}, {3, 1, 0}, {0, 3, 1}, {1, 1, 1}};
  auto action = [](uint32_t code) {
    return code == 0 ? TrapAction::Forward : code == 1 ? TrapAction::Cpu : TrapAction::Drop;
  };
  for (unsigned port = 0; port < ports; ++port) {
    const Setting& setting = settings[port % 6];
    uint32_t value = (setting.link_local << KT_CLS_TRAP_LINK_LOCAL_SHIFT) |
                     (setting.lldp << KT_CLS_TRAP_LLDP_SHIFT) | (setting.ptp << KT_CLS_TRAP_PTP_SHIFT);
    uint32_t address = KT_WINDOW_CLASSIFIER + KT_CLS_TRAP(port);
    if (port == ports - 1) {
      expect_value(h, "TRAP reset", h.read(address), 0x15u);
    } else {
      h.write(address, value | 0xFFFFFFC0u);
      expect_value(h, "TRAP", h.read(address), value);
    }
    h.model().port(port).link_local = action(setting.link_local);
    h.model().port(port).lldp = action(setting.lldp);
    h.model().port(port).ptp = action(setting.ptp);
  }

  const unsigned reasons[] = {0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 11, 12};
  auto decisions = [&] {
    std::vector<uint64_t> counts;
    for (unsigned reason : reasons) {
      counts.push_back(h.read64(KT_WINDOW_CLASSIFIER + KT_CLS_DECISIONS(reason)));
    }
    return counts;
  };
  std::vector<uint64_t> decisions_before = decisions();
  std::vector<uint64_t> model_before;
  for (unsigned reason : reasons) model_before.push_back(h.decisions(static_cast<Reason>(reason)));
  regs::CpuCounters cpu_before = regs::cpu_counters(h);
  CpuPortCounts model_cpu_before = h.model().cpu_counts();
  CounterSnapshot counters_before = snapshot(h);
  DropTable drops_before = all_drops(h);
  uint64_t filtered_before = h.model().drops().filter;

  const Mac link_local[] = {0x0180C2000000ull, 0x0180C2000001ull, 0x0180C2000002ull,
                            0x0180C2000003ull, 0x0180C200000Eull, 0x0180C200000Full};
  const Mac not_link_local[] = {0x0180C2000010ull, 0x0180C2000100ull};
  const Mac ptp_group = 0x011B19000000ull;
  for (unsigned port = 0; port < ports; ++port) {
    Mac sa = Harness::station(port);
    for (Mac da : link_local) h.send(port, ethernet(da, sa, ETHERTYPE_TEST, 64), false);
    for (Mac da : not_link_local) h.send(port, ethernet(da, sa, ETHERTYPE_TEST, 64), false);
    h.send(port, ethernet(0x0180C200000Eull, sa, ETHERTYPE_LLDP, 96), false);
    h.send(port, ethernet(Harness::station((port + 1) % ports), sa, ETHERTYPE_LLDP, 80), false);
    h.send(port, ethernet(ptp_group, sa, ETHERTYPE_PTP, 90), false);
    h.send(port, ethernet(ptp_group, sa, ETHERTYPE_PTP, 90, 5), false);
    h.send(port, ethernet(0x0180C200000Eull, sa, ETHERTYPE_PTP, 68, 3), false);
    h.send(port, ethernet(Harness::station((port + 2) % ports), sa, ETHERTYPE_TEST, 70, 6), false);
  }
  h.drain(200000);

  std::vector<uint64_t> decisions_after = decisions();
  unsigned index = 0;
  uint64_t trapped = 0;
  for (unsigned reason : reasons) {
    uint64_t counted = decisions_after[index] - decisions_before[index];
    uint64_t expected = h.decisions(static_cast<Reason>(reason)) - model_before[index];
    if (reason >= 2 && reason <= 4) trapped += expected;
    std::printf("  DECISIONS %-16s switch %llu model %llu\n", to_string(static_cast<Reason>(reason)),
                static_cast<unsigned long long>(counted), static_cast<unsigned long long>(expected));
    if (counted != expected) {
      h.error(std::string("DECISIONS of ") + to_string(static_cast<Reason>(reason)) +
              " differs from the model");
    }
    ++index;
  }
  uint64_t dropped_traps = h.decisions(Reason::DropTrap) - model_before[9];
  std::printf("traps: %llu frames trapped to the CPU, %llu dropped by a trap, %llu frames at the "
              "CPU\n",
              static_cast<unsigned long long>(trapped), static_cast<unsigned long long>(dropped_traps),
              static_cast<unsigned long long>(h.cpu_received()));
  DropTable drops_after = all_drops(h);
  if (drop_sum(drops_after, drops_before, KT_BM_DROP_DECISION) !=
      h.model().drops().filter - filtered_before) {
    h.error("decision drops differ from the model");
  }
  compare_cpu_counters(h, cpu_before, model_cpu_before);
  compare_counters(h, counters_before);
  if (trapped == 0 || dropped_traps == 0) h.error("no frame was trapped or dropped by a trap");
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// CORNER CASES OF PREEMPTION

// Cuts with the pMAC frame's /S/ in lane 0 and lane 4 at every addFragSize, at the
// switch's transmitter and receiver, and express frames on the exact octet at which the
// partner's fragment reaches its minimum; HOLD rising at a sweep of times around the end of a
// frame; and the final fragment of a frame lost together with the next start, for every
// frame count.
bool test_corners(Harness& h) {
  unsigned ports = h.ports();
  const unsigned src = 0;
  const unsigned dest = 1;
  const unsigned express_src = 2;
  const unsigned rx_port = 3 % ports;
  const unsigned rx_dest = 4 % ports;
  PortSide& out = h.side(dest);
  PortSide& in = h.side(rx_port);
  in.in_link.reset(new MmLink(LINK_DELAY_WORDS));
  if (!bring_up(h, true)) return false;
  prime(h);
  CounterSnapshot before = snapshot(h);
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  std::vector<uint8_t> express = with_pcp(h.load_cases("express128.pcap").at(0), EXPRESS_CLASS);
  std::vector<std::vector<uint8_t>> edges = h.load_cases("preempt_edges.pcap");
  std::uniform_int_distribution<uint64_t> spacing(150, 700);

  // Cut lanes by addFragSize
  unsigned tx_cover[4][2] = {};
  unsigned rx_cover[4][2] = {};
  unsigned exact[4] = {};
  for (unsigned add = 0; add < 4; ++add) {
    h.write(port_reg(dest, KT_PORT_FRAG_SIZE), add);
    out.pins.set_add_frag_size(add);
    in.partner.tx.set_add_frag_size(add);
    size_t pins_from = out.pins.mpackets().size();
    size_t partner_from = in.partner.tx.mpackets().size();
    for (unsigned round = 0; round < 4; ++round) {
      if (tx_cover[add][0] && tx_cover[add][1] && rx_cover[add][0] && rx_cover[add][1]) break;
      for (unsigned index = 0; index < 6; ++index) {
        h.send(src, addressed(bulk, Harness::station(dest), Harness::station(src)), false);
        h.send(src, addressed(edges[(index + round) % edges.size()], Harness::station(dest),
                              Harness::station(src)),
               false);
        h.send(rx_port, addressed(bulk, Harness::station(rx_dest), Harness::station(rx_port)), false);
      }
      uint64_t ready = h.side(express_src).partner.tx.octet_time() + 1500;
      for (unsigned index = 0; index < 16; ++index) {
        ready += spacing(h.random()) + 3 * round;
        h.send(express_src,
               addressed(express, Harness::station(dest), Harness::station(express_src)), true,
               ready);
      }
      express_between(h, rx_port, rx_dest, 16, 500 + 37 * add + 11 * round, 300);

      // Express frames on the exact octet at which the partner's open fragment reaches
      // its minimum
      MmTransmitter& partner = in.partner.tx;
      uint64_t last_cut = UINT64_MAX;
      for (uint64_t elapsed = 0; elapsed < 40000 && partner.busy(); elapsed += 20) {
        uint64_t cut = partner.first_cut_octet();
        if (cut != UINT64_MAX && cut != last_cut && cut > partner.octet_time() + 8) {
          last_cut = cut;
          h.send(rx_port, addressed(express, Harness::station(rx_dest), Harness::station(rx_port)),
                 true, cut);
          ++exact[add];
        }
        h.run_ns(20);
      }
      h.drain(400000);
      const auto& records = out.pins.mpackets();
      for (size_t index = pins_from; index < records.size(); ++index) {
        if (records[index].smd == SmdKind::S && !records[index].ends_fcs) {
          ++tx_cover[add][records[index].start_lane / 4];
        }
      }
      pins_from = records.size();
      const auto& sent = in.partner.tx.mpackets();
      for (size_t index = partner_from; index < sent.size(); ++index) {
        if (sent[index].kind == MpacketKind::Start && !sent[index].final) {
          ++rx_cover[add][(sent[index].start_octet % 8) / 4];
        }
      }
      partner_from = sent.size();
    }
    std::printf("preemption corners: addFragSize %u, cuts with /S/ in lane 0 and 4: transmit %u "
                "and %u, receive %u and %u, %u express frames at the minimum fragment\n",
                add, tx_cover[add][0], tx_cover[add][1], rx_cover[add][0], rx_cover[add][1],
                exact[add]);
    if (exact[add] == 0) {
      h.error("no express frame met the minimum fragment at addFragSize " + std::to_string(add));
    }
    for (unsigned lane = 0; lane < 2; ++lane) {
      if (tx_cover[add][lane] == 0 || rx_cover[add][lane] == 0) {
        h.error("no cut with /S/ in lane " + std::to_string(4 * lane) + " at addFragSize " +
                std::to_string(add));
      }
    }
  }
  h.write(port_reg(dest, KT_PORT_FRAG_SIZE), 0);
  out.pins.set_add_frag_size(0);
  in.partner.tx.set_add_frag_size(0);
  h.drain(100000);

  // HOLD at a sweep of times around the end of a 1,522-octet frame. A frame that HOLD
  // meets before its last 64 octets is cut, one that it meets later finishes, and no pMAC
  // mPacket starts while HOLD is set.
  uint64_t hold_before = regs::mm_counts(h, dest).hold;
  unsigned hold_rises = 0;
  unsigned hold_cut = 0;
  unsigned hold_final = 0;
  const uint64_t settle_ps = 400 * 1000;
  for (unsigned step = 0; step < 20; ++step) {
    size_t records_from = out.pins.mpackets().size();
    h.send(src, addressed(bulk, Harness::station(dest), Harness::station(src)), false);
    if (!h.run_until([&] { return out.pins.in_mpacket(); }, 50000)) {
      h.error("the frame for the HOLD sweep never started");
      break;
    }
    h.run_ns(1000 + 12 * step);
    h.write(KT_WINDOW_SCHED + KT_SCHED_MM_CTL(dest), KT_SCHED_MM_CTL_HOLD);
    uint64_t held_ps = h.now_ps();
    bool inside = out.pins.in_mpacket();
    ++hold_rises;
    h.send(src, addressed(edges[step % edges.size()], Harness::station(dest), Harness::station(src)),
           false);
    h.run_ns(4000);
    uint64_t release_ps = h.now_ps();
    h.write(KT_WINDOW_SCHED + KT_SCHED_MM_CTL(dest), 0);
    bool sent = h.run_until(
        [&] { return h.model().outstanding(dest) == 0 && !out.pins.in_mpacket(); }, 20000);
    if (!sent) h.error("frames held by HOLD did not leave after it fell");
    const auto& records = out.pins.mpackets();
    bool first = true;
    for (size_t index = records_from; index < records.size(); ++index) {
      const MpacketRecord& record = records[index];
      if (record.smd != SmdKind::S && record.smd != SmdKind::C) continue;
      uint64_t start_ps = out.out_word_ps.at(record.start_word);
      if (first) {
        if (inside && record.ends_fcs) ++hold_final;
        if (!record.ends_fcs) ++hold_cut;
        first = false;
        continue;
      }
      if (start_ps > held_ps + settle_ps && start_ps < release_ps) {
        h.error("a pMAC mPacket started on port 1 while HOLD was set");
      }
    }
  }
  uint64_t hold_counted = regs::mm_counts(h, dest).hold - hold_before;
  std::printf("preemption corners: %u HOLD rises, %u frames cut by HOLD, %u final fragments "
              "finished under HOLD, MM_HOLD counted %llu\n",
              hold_rises, hold_cut, hold_final, static_cast<unsigned long long>(hold_counted));
  if (hold_counted != hold_rises) h.error("MM_HOLD does not count every rise of HOLD");
  if (hold_final == 0) h.error("HOLD never rose during a final fragment");
  if (hold_cut == 0) h.error("HOLD never cut a frame");

  // Final fragment and next start lost together, at four pMAC frames in a row of
  // different frame counts
  MmLink& link = *in.in_link;
  uint64_t starts = 0;
  for (const MpacketInfo& info : in.partner.tx.mpackets()) starts += info.kind == MpacketKind::Start;
  for (unsigned index = 0; index < 4; ++index) {
    MmFault fault;
    fault.kind = MmFault::Kind::DropFinalAndNextStart;
    fault.pmac_frame = starts + 2 + 5 * index;
    link.add_fault(fault);
  }
  uint64_t dropped_before = link.mpackets_dropped();
  for (unsigned index = 0; index < 20; ++index) {
    h.send(rx_port, addressed(bulk, Harness::station(rx_dest), Harness::station(rx_port)), false);
  }
  express_between(h, rx_port, rx_dest, 32, 777, 400);
  h.drain(600000);
  uint64_t dropped = link.mpackets_dropped() - dropped_before;
  std::printf("preemption corners: %llu mPackets dropped as final fragment and next start\n",
              static_cast<unsigned long long>(dropped));
  if (dropped < 8) h.error("not every final fragment and next start was dropped");

  // MM_HOLD was checked above, the rest against the model
  compare_counters(h, before, ~0u, 1u << 20);
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// VERIFICATION STATES

bool test_verification(Harness& h) {
  if (!bring_up(h, false)) return false;
  const unsigned port = 1;
  PortSide& side = h.side(port);
  uint32_t ctrl = port_reg(port, KT_PORT_CTRL);
  auto status = [&] { return h.read(port_reg(port, KT_PORT_STATUS)); };
  auto state_of = [](uint32_t value) {
    return (value & KT_PORT_STATUS_VERIFY_STATE_MASK) >> KT_PORT_STATUS_VERIFY_STATE_SHIFT;
  };
  auto verdict_of = [](uint32_t value) {
    return (value & KT_PORT_STATUS_VERIFY_STATUS_MASK) >> KT_PORT_STATUS_VERIFY_STATUS_SHIFT;
  };
  auto attempts = [&] { return h.read(port_reg(port, KT_PORT_VERIFY_ATTEMPTS)); };
  auto verify_events = [&] {
    uint32_t events = h.read(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS);
    h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS, events);
    return (events >> KT_HOST_IRQ_PORT_SHIFT(port)) & KT_PORT_EVENT_VERIFY;
  };
  auto wait_verdict = [&](uint32_t verdict, uint64_t timeout_ns) {
    return h.run_until([&] { return verdict_of(status()) == verdict; }, timeout_ns);
  };
  auto partner_verifies = [&] { return side.partner.rx.counters().verify; };
  std::set<uint32_t> states_seen;
  auto watch = [&](uint64_t ns) {
    uint64_t end = h.now_ps() + ns * 1000;
    while (h.now_ps() < end && !h.stopped()) states_seen.insert(state_of(status()));
  };

  // Preemption off: held in INIT_VERIFICATION, initial
  uint32_t value = status();
  expect_value(h, "VERIFY_STATE, preemption off", state_of(value), KT_PORT_VERIFY_STATE_INIT);
  expect_value(h, "VERIFY_STATUS, preemption off", verdict_of(value), KT_PORT_VERIFY_STATUS_INITIAL);
  verify_events();

  // Verification disabled: active at once
  h.write(ctrl, KT_PORT_CTRL_PORT_ENABLE | KT_PORT_CTRL_PREEMPT_ENABLE | KT_PORT_CTRL_VERIFY_DISABLE);
  h.run_ns(200);
  value = status();
  expect_value(h, "VERIFY_STATUS, verify disabled", verdict_of(value), KT_PORT_VERIFY_STATUS_DISABLED);
  expect_value(h, "PREEMPT_ACTIVE, verify disabled", value & KT_PORT_STATUS_PREEMPT_ACTIVE,
               KT_PORT_STATUS_PREEMPT_ACTIVE);
  if (!verify_events()) h.error("no verify event when verification was disabled");

  // A silent partner: failed after the attempt limit
  side.partner.set_answer_verify(false);
  h.write(port_reg(port, KT_PORT_VERIFY_LIMIT), 3);
  uint64_t verifies = partner_verifies();
  uint64_t first_word = side.partner.rx.word_count();
  h.write(ctrl, KT_PORT_CTRL_PORT_ENABLE | KT_PORT_CTRL_PREEMPT_ENABLE);
  watch(1000);
  value = status();
  expect_value(h, "VERIFY_STATUS while verifying", verdict_of(value), KT_PORT_VERIFY_STATUS_VERIFYING);
  expect_value(h, "PREEMPT_ACTIVE while verifying", value & KT_PORT_STATUS_PREEMPT_ACTIVE, 0);
  if (!wait_verdict(KT_PORT_VERIFY_STATUS_FAILED, 30000)) h.error("verification did not fail");
  value = status();
  expect_value(h, "VERIFY_STATE after failing", state_of(value), KT_PORT_VERIFY_STATE_FAIL);
  expect_value(h, "VERIFY_ATTEMPTS after failing", attempts(), 3);
  h.run_ns(3000);
  expect_value(h, "verify mPackets at the partner", partner_verifies() - verifies, 3);
  expect_value(h, "PREEMPT_ACTIVE after failing", status() & KT_PORT_STATUS_PREEMPT_ACTIVE, 0);
  if (!verify_events()) h.error("no verify event for the failure");

  // One attempt lasts VERIFY_TIME ticks of TICK_PRESCALE + 1 core cycles and up to two
  // cycles more. The verify mPackets leave an idle port, so they keep that spacing to
  // within a transmit word.
  std::vector<uint64_t> verify_ps;
  for (const RxEvent& event : side.partner.rx.events()) {
    if (event.kind == RxEventKind::Verify && event.word >= first_word) {
      verify_ps.push_back(side.out_word_ps.at(event.word));
    }
  }
  const uint64_t attempt_ps = VERIFY_TIME * 36 * CORE_PERIOD_PS;
  for (size_t index = 1; index < verify_ps.size(); ++index) {
    uint64_t spacing = verify_ps[index] - verify_ps[index - 1];
    std::printf("verification: verify mPackets %.1f ns apart, %.1f ns expected\n",
                static_cast<double>(spacing) / 1000, static_cast<double>(attempt_ps) / 1000);
    if (spacing + XGMII_PERIOD_PS < attempt_ps ||
        spacing > attempt_ps + XGMII_PERIOD_PS + 2 * CORE_PERIOD_PS) {
      h.error("verify mPackets not one verify time apart");
    }
  }
  if (verify_ps.size() != 3) h.error("the partner did not see three verify mPackets");

  // A response after the failure is ignored
  side.partner.tx.request_response();
  h.run_ns(2000);
  expect_value(h, "VERIFY_STATUS after a late response", verdict_of(status()),
               KT_PORT_VERIFY_STATUS_FAILED);

  // A limit of 0 acts as 1
  h.write(port_reg(port, KT_PORT_VERIFY_LIMIT), 0);
  if (!wait_verdict(KT_PORT_VERIFY_STATUS_FAILED, 30000)) h.error("limit 0 did not fail");
  expect_value(h, "VERIFY_ATTEMPTS with limit 0", attempts(), 1);

  // A configuration change restarts it, and now the partner answers
  side.partner.set_answer_verify(true);
  h.write(port_reg(port, KT_PORT_VERIFY_LIMIT), 3);
  if (!wait_verdict(KT_PORT_VERIFY_STATUS_SUCCEEDED, 30000)) h.error("verification did not succeed");
  value = status();
  expect_value(h, "VERIFY_STATE verified", state_of(value), KT_PORT_VERIFY_STATE_VERIFIED);
  expect_value(h, "PREEMPT_ACTIVE verified", value & KT_PORT_STATUS_PREEMPT_ACTIVE,
               KT_PORT_STATUS_PREEMPT_ACTIVE);
  expect_value(h, "VERIFY_ATTEMPTS verified", attempts(), 1);
  verify_events();

  // Writing the same settings does not restart it
  verifies = partner_verifies();
  h.write(ctrl, KT_PORT_CTRL_PORT_ENABLE | KT_PORT_CTRL_PREEMPT_ENABLE);
  h.write(port_reg(port, KT_PORT_VERIFY_LIMIT), 3);
  h.run_ns(5000);
  expect_value(h, "VERIFY_STATUS after rewriting the same settings", verdict_of(status()),
               KT_PORT_VERIFY_STATUS_SUCCEEDED);
  expect_value(h, "verify mPackets after rewriting the same settings", partner_verifies() - verifies,
               0);

  // A new verify time restarts it
  verifies = partner_verifies();
  h.write(port_reg(port, KT_PORT_VERIFY_TIME), VERIFY_TIME + 10);
  watch(500);
  if (!wait_verdict(KT_PORT_VERIFY_STATUS_SUCCEEDED, 30000)) h.error("no success after a new time");
  if (partner_verifies() == verifies) h.error("a new verify time did not restart verification");

  // Link down restarts it, and it verifies again once the link is back
  side.partner.tx.set_link_fault(LinkFault::Local);
  h.run_ns(3000);
  value = status();
  expect_value(h, "VERIFY_STATE with the link down", state_of(value), KT_PORT_VERIFY_STATE_INIT);
  expect_value(h, "VERIFY_STATUS with the link down", verdict_of(value), KT_PORT_VERIFY_STATUS_INITIAL);
  expect_value(h, "PREEMPT_ACTIVE with the link down", value & KT_PORT_STATUS_PREEMPT_ACTIVE, 0);
  side.partner.tx.set_link_fault(LinkFault::None);
  if (!wait_verdict(KT_PORT_VERIFY_STATUS_SUCCEEDED, 30000)) h.error("no success after link down");

  // A disabled port sits in INIT_VERIFICATION
  h.write(ctrl, KT_PORT_CTRL_PREEMPT_ENABLE);
  h.run_ns(200);
  value = status();
  expect_value(h, "VERIFY_STATE of a disabled port", state_of(value), KT_PORT_VERIFY_STATE_INIT);
  expect_value(h, "PREEMPT_ACTIVE of a disabled port", value & KT_PORT_STATUS_PREEMPT_ACTIVE, 0);
  h.write(ctrl, KT_PORT_CTRL_PORT_ENABLE | KT_PORT_CTRL_PREEMPT_ENABLE);
  if (!wait_verdict(KT_PORT_VERIFY_STATUS_SUCCEEDED, 60000)) h.error("no success after re-enabling");

  std::string seen;
  for (uint32_t state : states_seen) seen += " " + std::to_string(state);
  std::printf("verification: states seen while polling:%s\n", seen.c_str());
  if (!states_seen.count(KT_PORT_VERIFY_STATE_WAIT)) h.error("WAIT_FOR_RESPONSE never seen");
  return h.errors() == 0;
}

// SWEEPS OF ONE CORE CYCLE

namespace {

// Runs to the next rising edge of the core clock, where a posted access is issued
void next_core_cycle(Harness& h) {
  uint64_t cycle = h.core_cycles();
  for (unsigned step = 0; step < 4 && h.core_cycles() == cycle; ++step) h.run_ns(1);
}

void run_to_cycle(Harness& h, uint64_t cycle) {
  while (h.core_cycles() < cycle) {
    uint64_t before = h.core_cycles();
    next_core_cycle(h);
    if (h.core_cycles() == before) return;
  }
}

AxilMaster::Access finish_access(Harness& h, const std::string& what) {
  for (unsigned cycle = 0; cycle < 4000 && !h.axil().front_done(); ++cycle) next_core_cycle(h);
  if (!h.axil().front_done()) {
    h.error(what + " never completed");
    h.axil().reset();
    return AxilMaster::Access{};
  }
  AxilMaster::Access access = h.axil().take();
  if (access.response != 0) h.error(what + " answered " + std::to_string(access.response));
  return access;
}

}  // namespace

// Port 1's link comes back from a local fault while a change of VERIFY_LIMIT is issued,
// one core cycle later at every restart, so that the restart meets the machine in
// INIT_VERIFICATION, VERIFICATION_IDLE, SEND_VERIFY and WAIT_FOR_RESPONSE in turn. The
// link event on irq marks the cycle at which the link came up, since it follows LINK_UP
// by a fixed number of cycles whatever the write does.
bool test_verify_restart_sweep(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  const unsigned port = 1;
  const unsigned express_src = 2;
  const unsigned far_port = 3;
  PortSide& side = h.side(port);
  CounterSnapshot before = snapshot(h);
  uint32_t status_address = port_reg(port, KT_PORT_STATUS);
  uint32_t limit_address = port_reg(port, KT_PORT_VERIFY_LIMIT);
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_ENABLE, 0);
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_ENABLE,
          KT_PORT_EVENT_LINK << KT_HOST_IRQ_PORT_SHIFT(port));
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);
  std::vector<uint8_t> express = with_pcp(h.load_cases("express128.pcap").at(0), EXPRESS_CLASS);
  uint32_t limit = 3;
  auto field = [](uint32_t value, uint32_t mask, unsigned shift) { return (value & mask) >> shift; };

  // One restart. The write is issued at offset cycles from the expected rise of irq, and
  // the result is the write's issue cycle less the cycle of the rise, with the verify
  // mPackets the partner saw.
  struct Outcome {
    uint64_t link_cycles = 0;  // from the end of the fault to irq
    int64_t offset = 0;
    uint64_t verifies = 0;
  };
  auto restart = [&](bool with_write, int64_t offset, uint64_t link_cycles) {
    Outcome outcome;
    side.partner.tx.set_link_fault(LinkFault::Local);
    h.model().set_link(port, false);
    h.run_ns(800);
    if (h.read(status_address) & KT_PORT_STATUS_LINK_UP) h.error("LINK_UP set during a local fault");
    h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS, 0xFFFFFFFFu);
    next_core_cycle(h);
    if (h.top()->irq) h.error("irq still high after its events were cleared");
    uint64_t verifies = side.partner.rx.counters().verify;

    side.partner.tx.set_link_fault(LinkFault::None);
    uint64_t cleared = h.core_cycles();
    int64_t post_cycle = static_cast<int64_t>(cleared + link_cycles) + offset - 1;
    uint64_t irq_cycle = 0;
    bool posted = false;
    uint32_t next_limit = limit == 3 ? 4 : 3;
    while (irq_cycle == 0 || (with_write && !posted)) {
      if (with_write && !posted && static_cast<int64_t>(h.core_cycles()) >= post_cycle) {
        h.axil().post(true, limit_address, next_limit);
        posted = true;
      }
      next_core_cycle(h);
      if (irq_cycle == 0 && h.top()->irq) irq_cycle = h.core_cycles();
      if (h.core_cycles() > cleared + 40000) {
        h.error("the link event never reached irq");
        return outcome;
      }
    }
    outcome.link_cycles = irq_cycle - cleared;
    if (with_write) {
      AxilMaster::Access access = finish_access(h, "VERIFY_LIMIT write");
      limit = next_limit;
      outcome.offset = static_cast<int64_t>(access.issue_cycle) - static_cast<int64_t>(irq_cycle);
    }

    // Whatever state the write met, verification starts again and succeeds at the first
    // attempt
    auto verdict = [&] {
      return field(h.read(status_address), KT_PORT_STATUS_VERIFY_STATUS_MASK,
                   KT_PORT_STATUS_VERIFY_STATUS_SHIFT);
    };
    if (!h.run_until([&] { return verdict() == KT_PORT_VERIFY_STATUS_SUCCEEDED; }, 30000)) {
      h.error("verification did not succeed after the restart");
    }
    uint32_t value = h.read(status_address);
    expect_value(h, "VERIFY_STATE after the restart",
                 field(value, KT_PORT_STATUS_VERIFY_STATE_MASK, KT_PORT_STATUS_VERIFY_STATE_SHIFT),
                 KT_PORT_VERIFY_STATE_VERIFIED);
    expect_value(h, "PREEMPT_ACTIVE after the restart", value & KT_PORT_STATUS_PREEMPT_ACTIVE,
                 KT_PORT_STATUS_PREEMPT_ACTIVE);
    expect_value(h, "VERIFY_ATTEMPTS after the restart",
                 h.read(port_reg(port, KT_PORT_VERIFY_ATTEMPTS)), 1);
    outcome.verifies = side.partner.rx.counters().verify - verifies;

    // Frames both ways through the port once it is back
    h.model().set_link(port, true);
    h.send(0, addressed(unicast, Harness::station(port), Harness::station(0)), false);
    h.send(express_src, addressed(express, Harness::station(port), Harness::station(express_src)),
           true);
    h.send(port, addressed(unicast, Harness::station(far_port), Harness::station(port)), false);
    if (!h.run_until([&] { return h.traffic_idle() && h.model().outstanding() == 0; }, 50000)) {
      h.error("frames through the restarted port did not arrive");
    }
    return outcome;
  };

  uint64_t link_cycles = restart(false, 0, 0).link_cycles;
  std::printf("verification sweep: irq rose %llu cycles after the fault ended\n",
              static_cast<unsigned long long>(link_cycles));

  // The link comes up a cycle or two early or late from one restart to the next, so an
  // offset that was missed is aimed at again
  const int64_t first = -18;
  const int64_t last = 4;
  std::map<int64_t, std::set<uint64_t>> verifies_at;
  unsigned restarts = 1;
  for (int64_t attempt = 0; attempt < 4 * (last - first + 1) && h.errors() < 20; ++attempt) {
    int64_t offset = first;
    while (offset <= last && verifies_at.count(offset)) ++offset;
    if (offset > last) break;
    Outcome outcome = restart(true, offset, link_cycles);
    ++restarts;
    verifies_at[outcome.offset].insert(outcome.verifies);
  }

  // The verify of an interrupted SEND_VERIFY still leaves, unless the next request comes
  // before it has gone out. A later write can only leave it more time, so the count
  // rises from one to two once across the window, and never falls.
  std::string counts;
  unsigned rises = 0;
  uint64_t previous = 1;
  for (int64_t offset = first; offset <= last; ++offset) {
    auto found = verifies_at.find(offset);
    if (found == verifies_at.end()) {
      h.error("write offset " + std::to_string(offset) + " never reached");
      counts += " -";
      continue;
    }
    const std::set<uint64_t>& seen = found->second;
    counts += " " + std::to_string(*seen.rbegin());
    if (seen.size() != 1 || *seen.begin() < 1 || *seen.rbegin() > 2) {
      h.error("offset " + std::to_string(offset) + ": verify mPackets differ from one or two");
    }
    if (*seen.begin() < previous) h.error("fewer verify mPackets for a later write");
    if (*seen.rbegin() > previous) ++rises;
    previous = *seen.rbegin();
  }
  std::printf("verification sweep: %u restarts, verify mPackets at offsets %lld to %lld:%s\n",
              restarts, static_cast<long long>(first), static_cast<long long>(last),
              counts.c_str());
  if (rises != 1 || previous != 2) {
    h.error("the verify count does not rise from one to two across the window");
  }

  h.drain(100000);
  compare_counters(h, before);
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// HOLD set at every core cycle of a window around the final fragment of a cut pMAC frame.
// The frames come from the CPU, so their path up to the transmit FIFO runs on the core
// clock and each write meets the controller at the same point in every step. An express
// frame cuts the pMAC frame with less than two minimum fragments left, so its continuation
// is its final fragment, and a second pMAC frame waits behind it.
bool test_hold_final_sweep(Harness& h) {
  if (!bring_up(h, true)) return false;
  prime(h);
  const unsigned dest = 1;
  PortSide& out = h.side(dest);
  CounterSnapshot before = snapshot(h);
  uint64_t hold_before = regs::mm_counts(h, dest).hold;
  uint32_t mm_ctl = KT_WINDOW_SCHED + KT_SCHED_MM_CTL(dest);
  CpuControl pmac;
  pmac.dest = static_cast<PortMask>(1u << dest);
  pmac.tclass = 0;
  CpuControl express = pmac;
  express.tclass = EXPRESS_CLASS;
  const uint64_t settle_ps = 400 * 1000;

  struct Step {
    bool started = false;
    unsigned cut_at = 0;         // data octets of the SMD-S mPacket
    unsigned mpackets = 0;       // of the cut frame
    bool ends_fcs = false;       // its last mPacket
    int64_t final_from = 0;      // its continuation at the pins, core cycles after injection
    int64_t final_to = 0;
  };
  unsigned hold_rises = 0;

  auto offer = [&](size_t stored, int64_t hold_at) {
    Step step;
    size_t records_from = out.pins.mpackets().size();
    next_core_cycle(h);
    uint64_t start_cycle = h.core_cycles();
    uint64_t start_ps = h.now_ps();
    h.inject(pmac, ethernet(Harness::station(dest), CPU_STATION, ETHERTYPE_TEST, stored));
    h.inject(express, ethernet(Harness::station(dest), CPU_STATION, ETHERTYPE_TEST, 60));
    h.inject(pmac, ethernet(Harness::station(dest), CPU_STATION, ETHERTYPE_TEST, 200));
    uint64_t held_ps = 0;
    uint64_t release_ps = 0;
    if (hold_at >= 0) {
      run_to_cycle(h, start_cycle + static_cast<uint64_t>(hold_at) - 1);
      h.axil().post(true, mm_ctl, KT_SCHED_MM_CTL_HOLD);
      finish_access(h, "HOLD write");
      held_ps = h.now_ps();
      ++hold_rises;
      h.run_ns(1200);
      release_ps = h.now_ps();
      h.write(mm_ctl, 0);
    }
    if (!h.run_until([&] { return h.model().outstanding(dest) == 0 && !out.pins.in_mpacket(); },
                     30000)) {
      h.error("frames from the CPU did not leave port " + std::to_string(dest));
    }

    // The first SMD-S after the injection is the cut frame, and its SMD-C mPackets follow
    // up to the one that ends with the FCS
    const auto& records = out.pins.mpackets();
    bool open = false;
    bool held_start = false;
    for (size_t index = records_from; index < records.size(); ++index) {
      const MpacketRecord& record = records[index];
      if (record.smd != SmdKind::S && record.smd != SmdKind::C) continue;
      uint64_t record_ps = out.out_word_ps.at(record.start_word);
      if (hold_at >= 0 && record_ps > held_ps + settle_ps && record_ps < release_ps) {
        held_start = true;
      }
      if (!step.started && record.smd == SmdKind::S) {
        step.started = true;
        step.cut_at = record.data_octets;
        step.mpackets = 1;
        step.ends_fcs = record.ends_fcs;
        open = !record.ends_fcs;
      } else if (open && record.smd == SmdKind::C) {
        ++step.mpackets;
        step.ends_fcs = record.ends_fcs;
        open = !record.ends_fcs;
        if (step.mpackets == 2) {
          step.final_from = static_cast<int64_t>((record_ps - start_ps) / CORE_PERIOD_PS);
          step.final_to = static_cast<int64_t>(
              (out.out_word_ps.at(record.end_word) - start_ps) / CORE_PERIOD_PS);
        }
      }
    }
    if (!step.started) h.error("the pMAC frame of a HOLD step never started");
    if (held_start) h.error("a pMAC mPacket started on port 1 while HOLD was set");
    if (!step.ends_fcs) h.error("the cut frame did not end with its FCS");
    return step;
  };

  // The cut point moves with the frame length, because a longer frame reaches the
  // controller later, so the length is found by trying
  size_t stored = 240;
  Step probe;
  for (unsigned attempt = 0; attempt < 4; ++attempt) {
    probe = offer(stored, -1);
    std::printf("hold sweep: %zu-octet frame cut after %u octets, %u mPackets\n", stored,
                probe.cut_at, probe.mpackets);
    if (probe.mpackets == 2 && stored - probe.cut_at >= 60 && stored - probe.cut_at < 120) break;
    stored = probe.mpackets >= 2 ? probe.cut_at + 90 : stored + 64;
  }
  if (probe.mpackets != 2 || stored - probe.cut_at >= 120) {
    h.error("no frame length gives a cut with a final fragment");
    return false;
  }

  // The controller runs ahead of the pins by the transmit FIFO and its pipeline, about 30
  // core cycles, and the write takes a few more to reach HOLD's register
  int64_t first = std::max<int64_t>(probe.final_from - 48, 1);
  int64_t last = probe.final_to + 4;
  std::printf("hold sweep: final fragment at the pins %lld to %lld cycles after injection, "
              "HOLD issued at %lld to %lld\n",
              static_cast<long long>(probe.final_from), static_cast<long long>(probe.final_to),
              static_cast<long long>(first), static_cast<long long>(last));
  unsigned whole = 0;
  unsigned cut_once = 0;
  unsigned cut_more = 0;
  for (int64_t hold_at = first; hold_at <= last && h.errors() < 20; ++hold_at) {
    Step step = offer(stored, hold_at);
    whole += step.mpackets == 1;
    cut_once += step.mpackets == 2;
    cut_more += step.mpackets > 2;

    // A frame cut within its last 120 octets has no legal boundary left, so HOLD can only
    // let its final fragment finish
    if (step.mpackets > 2 && stored - step.cut_at < 120) {
      h.error("HOLD issued at cycle " + std::to_string(hold_at) + " cut a final fragment");
    }
  }
  uint64_t hold_counted = regs::mm_counts(h, dest).hold - hold_before;
  std::printf("hold sweep: %u HOLD rises, %u frames cut once, %u sent whole, %u cut more "
              "than once, MM_HOLD counted %llu\n",
              hold_rises, cut_once, whole, cut_more, static_cast<unsigned long long>(hold_counted));
  if (hold_counted != hold_rises) h.error("MM_HOLD does not count every rise of HOLD");

  h.drain(100000);
  compare_counters(h, before, ~0u, 1u << 20);
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// PORT WINDOW

bool test_port_registers(Harness& h) {
  h.reset_all();
  if (!regs::wait_init(h, 200000)) h.error("buffer manager never reported INIT_DONE");
  unsigned ports = h.ports();

  // Reset values, read and write masks, strobes, read-only registers, undecoded offsets
  const uint32_t parked = KT_PORT_STATUS_RX_READY | KT_PORT_STATUS_TX_READY |
                          KT_PORT_STATUS_INIT_DONE |
                          (KT_PORT_VERIFY_STATUS_INITIAL << KT_PORT_STATUS_VERIFY_STATUS_SHIFT);
  struct Field {
    const char* name;
    uint32_t offset;
    uint32_t reset;
    uint32_t mask;
  };
  const Field fields[] = {{"PORT_CTRL", KT_PORT_CTRL, 0, 0x7},
                          {"VERIFY_TIME", KT_PORT_VERIFY_TIME, 10000, KT_PORT_VERIFY_TIME_MASK},
                          {"VERIFY_LIMIT", KT_PORT_VERIFY_LIMIT, 3, KT_PORT_VERIFY_LIMIT_MASK},
                          {"FRAG_SIZE", KT_PORT_FRAG_SIZE, 0, KT_PORT_FRAG_SIZE_MASK},
                          {"TICK_PRESCALE", KT_PORT_TICK_PRESCALE, 359, KT_PORT_TICK_PRESCALE_MASK}};
  const uint32_t undecoded[] = {0x001C, 0x0020, 0x00FC, 0x01A8, 0x01AC, 0x0200, 0xFFFC};
  for (unsigned port = 0; port < ports; ++port) {
    std::string name = "port " + std::to_string(port) + " ";
    for (const Field& field : fields) {
      uint32_t address = port_reg(port, field.offset);
      expect_value(h, name + field.name + " reset", h.read(address), field.reset);
      if (field.offset == KT_PORT_CTRL) continue;
      h.write(address, 0xFFFFFFFFu);
      expect_value(h, name + field.name + " all ones", h.read(address), field.mask);
      h.write(address, 0x5AA5C33Cu, 0x2);
      expect_value(h, name + field.name + " one octet", h.read(address),
                   ((field.mask & 0xFFFF00FFu) | (0x5AA5C33Cu & 0x0000FF00u)) & field.mask);
      h.write(address, field.reset);
      expect_value(h, name + field.name + " restored", h.read(address), field.reset);
    }
    h.write(port_reg(port, KT_PORT_CTRL), 0xFFFFFFF8u);
    expect_value(h, name + "PORT_CTRL reserved bits", h.read(port_reg(port, KT_PORT_CTRL)), 0);
    uint32_t status = port_reg(port, KT_PORT_STATUS);
    expect_value(h, name + "STATUS of a parked port", h.read(status), parked);
    h.write(status, 0xFFFFFFFFu);
    expect_value(h, name + "STATUS after a write", h.read(status), parked);
    h.write(port_reg(port, KT_PORT_VERIFY_ATTEMPTS), 0xFFu);
    expect_value(h, name + "VERIFY_ATTEMPTS", h.read(port_reg(port, KT_PORT_VERIFY_ATTEMPTS)), 0);
    for (unsigned index = 0; index < regs::PORT_COUNTERS; ++index) {
      uint32_t address = port_reg(port, KT_PORT_COUNTER(index));
      h.write(address, 0x1234u);
      expect_value(h, name + regs::port_counter_name(index), h.read64(address), 0);
    }
    for (uint32_t offset : undecoded) {
      unsigned response = 0;
      uint32_t data = h.read(port_reg(port, offset), &response);
      expect_value(h, name + "read response of an undecoded offset", response, KT_RESP_SLVERR);
      expect_value(h, name + "read data of an undecoded offset", data, 0);
      h.write(port_reg(port, offset), 0xFFFFFFFFu, 0xF, &response);
      expect_value(h, name + "write response of an undecoded offset", response, KT_RESP_SLVERR);
    }
  }
  // A write to an undecoded offset changed nothing
  for (const Field& field : fields) {
    expect_value(h, std::string("port 0 ") + field.name + " after the undecoded writes",
                 h.read(port_reg(0, field.offset)), field.reset);
  }

  // Enabling the ports raises a link event on each
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_ENABLE, 0xFFFFFFFFu);
  uint32_t all_ports = (ports * 4 >= 32) ? 0xFFFFFFFFu : ((1u << (4 * ports)) - 1);
  expect_value(h, "IRQ_PORT_ENABLE mask", h.read(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_ENABLE), all_ports);
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_ENABLE, 0);
  for (unsigned port = 0; port < ports; ++port) {
    regs::verify_time(h, port, VERIFY_TIME);
    regs::express_queues(h, port, EXPRESS_CLASSES);
    h.model().port(port).express_classes = EXPRESS_CLASSES;
  }
  regs::apply(h);
  for (unsigned port = 0; port < ports; ++port) {
    regs::port_enable(h, port, true);
    h.model().port(port).enabled = true;
  }
  if (!regs::wait_links(h, 100000)) h.error("links did not come up");
  for (unsigned port = 0; port < ports; ++port) h.model().set_link(port, true);
  uint32_t host_status = h.read(KT_WINDOW_HOST + KT_HOST_STATUS);
  uint32_t mask = (1u << ports) - 1;
  expect_value(h, "host STATUS PORT_ENABLED",
               (host_status & KT_HOST_STATUS_PORT_ENABLED_MASK) >> KT_HOST_STATUS_PORT_ENABLED_SHIFT,
               mask);
  uint32_t events = h.read(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS);
  for (unsigned port = 0; port < ports; ++port) {
    if (!((events >> KT_HOST_IRQ_PORT_SHIFT(port)) & KT_PORT_EVENT_LINK)) {
      h.error("no link event on port " + std::to_string(port));
    }
    uint32_t status = h.read(port_reg(port, KT_PORT_STATUS));
    uint32_t up = parked | KT_PORT_STATUS_LINK_UP | KT_PORT_STATUS_RX_CLOCK_OK | KT_PORT_STATUS_PORT_UP;
    expect_value(h, "STATUS of an enabled port " + std::to_string(port), status, up);
  }
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS, events);
  expect_value(h, "IRQ_PORT_STATUS after clearing", h.read(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS), 0);
  prime(h);

  // Frames that move every counter the tests can reach: good frames both ways and both
  // MACs, cuts, HOLD, and each receive error from raw frames on port 0
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS, 0xFFFFFFFFu);
  regs::preemption(h, 1, true, false, 0);
  h.model().port(1).preempt_enable = true;
  h.side(1).partner.tx.set_preempt_active(true);
  h.run_ns(2000);
  CounterSnapshot before = snapshot(h);
  std::vector<uint8_t> bulk = h.load_cases("bulk1522.pcap").at(0);
  std::vector<uint8_t> unicast = h.load_cases("unicast.pcap").at(0);
  for (unsigned index = 0; index < 4; ++index) {
    h.send(0, addressed(bulk, Harness::station(1), Harness::station(0)), false);
    h.send(1, addressed(bulk, Harness::station(2), Harness::station(1)), false);
  }
  express_between(h, 2, 1, 6, 900, 300);
  express_between(h, 1, 3, 6, 900, 300);
  h.drain(200000);
  h.write(KT_WINDOW_SCHED + KT_SCHED_MM_CTL(1), KT_SCHED_MM_CTL_HOLD);
  h.run_ns(500);
  h.write(KT_WINDOW_SCHED + KT_SCHED_MM_CTL(1), 0);
  std::vector<uint8_t> frame = addressed(unicast, Harness::station(2), Harness::station(0));
  h.raw_frame(0, frame, 12, 0, 0x1u);               // FCS error
  std::vector<uint8_t> runt(frame.begin(), frame.begin() + 40);
  h.raw_frame(0, runt, 12);                         // runt
  std::vector<uint8_t> oversize = frame;
  oversize.resize(1530, 0x11);
  h.raw_frame(0, oversize, 12);                     // oversize
  h.raw_frame(0, frame, 12, -1, 0, 30);             // /E/ inside
  h.raw_frame(0, frame, 12);                        // good
  h.raw_flush(0);
  h.drain(100000);
  compare_counters(h, before, ~0u, 1u << 20);
  CounterSnapshot after = snapshot(h);
  const unsigned moved[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 17, 18, 19};
  for (unsigned index : moved) {
    uint64_t sum = 0;
    for (unsigned port = 0; port < ports; ++port) {
      sum += after.switch_counts[port][index] - before.switch_counts[port][index];
    }
    if (sum == 0) h.error(std::string("no frame moved ") + regs::port_counter_name(index));
  }
  uint64_t hold = h.read64(port_reg(1, KT_PORT_MM_HOLD)) - before.switch_counts[1][20];
  expect_value(h, "MM_HOLD of port 1", hold, 1);
  events = h.read(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS);
  if (!((events >> KT_HOST_IRQ_PORT_SHIFT(0)) & KT_PORT_EVENT_ERROR)) {
    h.error("no error event on port 0");
  }
  if (!((events >> KT_HOST_IRQ_PORT_SHIFT(1)) & KT_PORT_EVENT_VERIFY)) {
    h.error("no verify event on port 1 when preemption became active");
  }
  if (h.top()->irq) h.error("irq high with no enable set");
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_ENABLE, KT_PORT_EVENT_ERROR << KT_HOST_IRQ_PORT_SHIFT(0));
  h.run_ns(20);
  if (!h.top()->irq) h.error("irq low with the error event of port 0 enabled and set");
  h.write(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS, KT_PORT_EVENT_ERROR << KT_HOST_IRQ_PORT_SHIFT(0));
  h.run_ns(20);
  if (h.top()->irq) h.error("irq high after the error event was cleared");
  uint32_t left = h.read(KT_WINDOW_HOST + KT_HOST_IRQ_PORT_STATUS);
  expect_value(h, "IRQ_PORT_STATUS after clearing one bit", left,
               events & ~(KT_PORT_EVENT_ERROR << KT_HOST_IRQ_PORT_SHIFT(0)));

  // The high word of a counter pair is the one latched by the last low word read
  uint64_t octets = h.read(port_reg(1, KT_PORT_RX_OCTETS_PMAC));
  h.read(port_reg(0, KT_PORT_RX_FRAMES_EXPRESS));
  expect_value(h, "high word after a low word read", h.read(port_reg(0, KT_PORT_RX_OCTETS_PMAC + 4)), 0);
  std::printf("port registers: %llu pMAC octets received on port 1, counters compared\n",
              static_cast<unsigned long long>(octets));
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// HOST WINDOW

bool test_host_registers(Harness& h) {
  h.reset_all();
  // A read and a write posted during the core reset complete in its first cycles after
  h.set_core_reset(true);
  h.run_ns(100);
  h.axil().post(false, KT_WINDOW_HOST + KT_HOST_ID);
  h.axil().post(true, port_reg(0, KT_PORT_VERIFY_LIMIT), 7);
  h.run_ns(100);
  h.set_core_reset(false);
  uint64_t release_cycle = h.core_cycles();
  if (!h.run_until([&] { return h.axil().front_done(); }, 2000)) h.error("no answer after reset");
  AxilMaster::Access first = h.axil().take();
  if (!h.run_until([&] { return h.axil().front_done(); }, 2000)) h.error("no answer after reset");
  AxilMaster::Access second = h.axil().take();
  std::printf("host registers: after the core reset the read was answered in cycle %llu and "
              "the write in cycle %llu\n",
              static_cast<unsigned long long>(first.done_cycle - release_cycle),
              static_cast<unsigned long long>(second.done_cycle - release_cycle));
  if (first.done_cycle - release_cycle > 12) h.error("the read waited after the core reset");
  expect_value(h, "ID read in the first cycle after reset", first.read_data, KT_HOST_ID_VALUE);
  expect_value(h, "its response", first.response, 0);
  expect_value(h, "write response in the first cycle after reset", second.response, 0);
  expect_value(h, "VERIFY_LIMIT written in the first cycle after reset",
               h.read(port_reg(0, KT_PORT_VERIFY_LIMIT)), 7);
  h.write(port_reg(0, KT_PORT_VERIFY_LIMIT), 3);

  if (!regs::wait_init(h, 200000)) h.error("buffer manager never reported INIT_DONE");
  unsigned ports = h.ports();
  const uint32_t host = KT_WINDOW_HOST;
  struct Fixed {
    const char* name;
    uint32_t offset;
    uint32_t value;
  };
  uint32_t config = (ports << KT_HOST_CONFIG_NUM_PORTS_SHIFT) |
                    ((h.options().num_cells & 0xFFFFu) << KT_HOST_CONFIG_NUM_CELLS_SHIFT);
  const Fixed fixed[] = {{"ID", KT_HOST_ID, KT_HOST_ID_VALUE},
                         {"VERSION", KT_HOST_VERSION, KT_HOST_VERSION_VALUE},
                         {"CONFIG", KT_HOST_CONFIG, config},
                         {"STATUS", KT_HOST_STATUS, KT_HOST_STATUS_INIT_DONE},
                         {"LATE_ANSWERS", KT_HOST_LATE_ANSWERS, 0},
                         {"CFG_APPLY", KT_HOST_CFG_APPLY, 0},
                         {"IRQ_ENABLE", KT_HOST_IRQ_ENABLE, 0},
                         {"IRQ_PORT_ENABLE", KT_HOST_IRQ_PORT_ENABLE, 0}};
  for (const Fixed& item : fixed) {
    expect_value(h, std::string(item.name) + " reset", h.read(host + item.offset), item.value);
    if (item.offset == KT_HOST_CFG_APPLY || item.offset >= KT_HOST_IRQ_STATUS) continue;
    h.write(host + item.offset, ~item.value);
    expect_value(h, std::string(item.name) + " after a write", h.read(host + item.offset), item.value);
  }
  const uint32_t counters[] = {KT_HOST_CPU_RX_FRAMES, KT_HOST_CPU_RX_OCTETS, KT_HOST_CPU_RX_ABORTS,
                               KT_HOST_CPU_TX_FRAMES, KT_HOST_CPU_TX_OCTETS, KT_HOST_CPU_TX_ERRORS};
  for (uint32_t offset : counters) {
    h.write(host + offset, 0xFFFFFFFFu);
    expect_value(h, "CPU counter at 0x" + std::to_string(offset), h.read64(host + offset), 0);
  }
  const uint32_t undecoded[] = {0x0018, 0x001C, 0x0040, 0x00FC, 0x0130, 0xFFFC};
  for (uint32_t offset : undecoded) {
    unsigned response = 0;
    char where[40];
    std::snprintf(where, sizeof where, " at host offset 0x%04x", offset);
    expect_value(h, std::string("read data") + where, h.read(host + offset, &response), 0);
    expect_value(h, std::string("read response") + where, response, KT_RESP_SLVERR);
    h.write(host + offset, 0xFFFFFFFFu, 0xF, &response);
    expect_value(h, std::string("write response") + where, response, KT_RESP_SLVERR);
  }

  // Enables: every listed bit is read-write, the rest read zero
  h.write(host + KT_HOST_IRQ_ENABLE, 0xFFFFFFFFu);
  expect_value(h, "IRQ_ENABLE mask", h.read(host + KT_HOST_IRQ_ENABLE), 0x00FFFFFFu);
  h.write(host + KT_HOST_IRQ_ENABLE, 0x12345678u, 0x1);
  expect_value(h, "IRQ_ENABLE one octet", h.read(host + KT_HOST_IRQ_ENABLE), 0x00FFFF78u);
  h.write(host + KT_HOST_IRQ_ENABLE, 0);

  // INIT_DONE is set once, write 1 clears it, and a write of 0 leaves it
  uint32_t status = regs::irq_status(h);
  expect_value(h, "IRQ_STATUS after reset", status, KT_HOST_IRQ_INIT_DONE);
  h.write(host + KT_HOST_IRQ_STATUS, 0);
  expect_value(h, "IRQ_STATUS after writing 0", regs::irq_status(h), KT_HOST_IRQ_INIT_DONE);
  regs::irq_enable(h, KT_HOST_IRQ_INIT_DONE);
  h.run_ns(20);
  if (!h.top()->irq) h.error("irq low with INIT_DONE enabled and set");
  regs::irq_enable(h, 0);
  h.run_ns(20);
  if (h.top()->irq) h.error("irq high with its enable cleared");
  h.write(host + KT_HOST_IRQ_STATUS, KT_HOST_IRQ_INIT_DONE);
  expect_value(h, "IRQ_STATUS after clearing", regs::irq_status(h), 0);

  // Ports up, then a shadowed register (PCP_MAP) takes effect only at CFG_APPLY, seen in
  // the class of a frame trapped to the CPU
  for (unsigned port = 0; port < ports; ++port) {
    regs::port_enable(h, port, true);
    h.model().port(port).enabled = true;
  }
  if (!regs::wait_links(h, 100000)) h.error("links did not come up");
  for (unsigned port = 0; port < ports; ++port) h.model().set_link(port, true);
  expect_value(h, "STATUS with the ports up", h.read(host + KT_HOST_STATUS),
               KT_HOST_STATUS_INIT_DONE | (((1u << ports) - 1) << KT_HOST_STATUS_PORT_UP_SHIFT) |
                   (((1u << ports) - 1) << KT_HOST_STATUS_PORT_ENABLED_SHIFT));
  prime(h);
  regs::CpuCounters cpu_before = regs::cpu_counters(h);
  CpuPortCounts model_cpu_before = h.model().cpu_counts();
  std::vector<uint8_t> lldp = h.load_cases("lldp.pcap").at(0);
  Harness::put_mac(lldp, 6, Harness::station(0));
  uint32_t map = 0x01234567u;
  h.write(KT_WINDOW_CLASSIFIER + KT_CLS_PCP_MAP(0), map);
  h.send(0, lldp, false);
  h.drain(50000);
  regs::apply(h);
  for (unsigned pcp = 0; pcp < 8; ++pcp) {
    h.model().port(0).pcp_class[pcp] = static_cast<uint8_t>((map >> (4 * pcp)) & 7u);
  }
  h.send(0, lldp, false);
  h.drain(50000);
  expect_value(h, "CFG_APPLY read", h.read(host + KT_HOST_CFG_APPLY), 0);
  h.write(KT_WINDOW_CLASSIFIER + KT_CLS_PCP_MAP(0), KT_CLS_PCP_MAP_RESET);
  regs::apply(h);
  for (unsigned pcp = 0; pcp < 8; ++pcp) {
    h.model().port(0).pcp_class[pcp] = static_cast<uint8_t>((KT_CLS_PCP_MAP_RESET >> (4 * pcp)) & 7u);
  }

  // CPU port events and counters: a frame to the CPU, a good and a bad frame from it
  std::vector<std::vector<uint8_t>> inject = h.load_cases("inject.pcap");
  CpuControl control;
  control.dest = static_cast<PortMask>(1u << 1);
  h.inject(control, addressed(inject.at(0), Harness::station(1), CPU_STATION));
  std::vector<uint8_t> runt(inject.at(1).begin(), inject.at(1).begin() + 12);
  h.inject(control, runt);
  h.drain(50000);
  compare_cpu_counters(h, cpu_before, model_cpu_before);
  status = regs::irq_status(h);
  expect_value(h, "IRQ_STATUS CPU bits",
               status & (KT_HOST_IRQ_CPU_RX | KT_HOST_IRQ_CPU_RX_ABORT | KT_HOST_IRQ_CPU_TX_ERROR),
               KT_HOST_IRQ_CPU_RX | KT_HOST_IRQ_CPU_TX_ERROR);

  // A buffer manager event: a port threshold of zero refuses a frame
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(2), 0);
  regs::apply(h);
  h.model().buffer().port_thresholds[2] = 0;
  h.write(host + KT_HOST_IRQ_STATUS, 0xFFFFFFFFu);
  h.send(0, addressed(h.load_cases("unicast.pcap").at(0), Harness::station(2), Harness::station(0)),
         false);
  h.drain(50000);
  status = regs::irq_status(h);
  expect_value(h, "IRQ_STATUS after a refusal", status,
               KT_BM_EVENT_NOT_ADMITTED << KT_HOST_IRQ_BM_SHIFT);
  regs::irq_enable(h, KT_BM_EVENT_NOT_ADMITTED << KT_HOST_IRQ_BM_SHIFT);
  h.run_ns(20);
  if (!h.top()->irq) h.error("irq low with the buffer manager event enabled and set");
  h.write(host + KT_HOST_IRQ_STATUS, status);
  h.run_ns(20);
  if (h.top()->irq) h.error("irq high after the buffer manager event was cleared");
  h.write(KT_WINDOW_BM + KT_BM_PORT_THRESHOLD(2), h.options().num_cells);
  regs::apply(h);
  h.model().buffer().port_thresholds.erase(2);
  std::printf("host registers: %llu frames at the CPU\n",
              static_cast<unsigned long long>(h.cpu_received()));
  if (h.skipped() != 0) h.error("frames lost");
  return h.errors() == 0;
}

// Refusals under load, in kt_load_tests.cpp
bool test_load_refusals(Harness& h);
bool test_load_aligned_starts(Harness& h);
bool test_load_shaped_backlog(Harness& h);
// Transmit underruns of a pMAC frame behind express frames (kt_underrun_tests.cpp)
bool test_underrun_gate_default(Harness& h);
bool test_underrun_gate_lists(Harness& h);
// HOLD bound and the time unit's two-step and step counts (kt_r2_bound_tests.cpp)
bool test_hold_bound(Harness& h);
bool test_hold_bound_zero(Harness& h);
bool test_hold_zero_ahead(Harness& h);
bool test_gate_zero_list(Harness& h);
bool test_time_two_step_full(Harness& h);
bool test_time_step_uncertain(Harness& h);

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"line_rate", [](Harness& h) { return test_line_rate(h, false); }},
      {"line_rate_preempt", [](Harness& h) { return test_line_rate(h, true); }},
      {"reassembly", test_reassembly},
      {"latency", test_latency},
      {"bad_repeater", test_bad_repeater},
      {"resets", test_resets},
      {"forwarding", test_forwarding},
      {"mode_changes", test_mode_changes},
      {"preempt_edges", test_preempt_edges},
      {"admission", test_admission},
      {"link_fault", test_link_fault},
      {"registers", test_registers},
      {"smoke", test_smoke},
      {"reset_bursts", test_reset_bursts},
      {"core_reset_bursts", test_core_reset_bursts},
      {"rx_clock_loss", test_rx_clock_loss},
      {"rx_clock_core_reset", test_rx_clock_core_reset},
      {"short_gaps", test_short_gaps},
      {"runt_burst", test_runt_burst},
      {"cpu_stream", test_cpu_stream},
      {"thresholds", test_thresholds},
      {"traps", test_traps},
      {"corners", test_corners},
      {"verification", test_verification},
      {"port_registers", test_port_registers},
      {"host_registers", test_host_registers},
      {"verify_restart_sweep", test_verify_restart_sweep},
      {"hold_final_sweep", test_hold_final_sweep},
      {"load_refusals", test_load_refusals},
      {"load_aligned_starts", test_load_aligned_starts},
      {"load_shaped_backlog", test_load_shaped_backlog},
      {"underrun_gate_default", test_underrun_gate_default},
      {"underrun_gate_lists", test_underrun_gate_lists},
      {"hold_bound", test_hold_bound},
      {"hold_bound_zero", test_hold_bound_zero},
      {"hold_zero_ahead", test_hold_zero_ahead},
      {"gate_zero_list", test_gate_zero_list},
      {"time_two_step_full", test_time_two_step_full},
      {"time_step_uncertain", test_time_step_uncertain},
      {"line_rate_full", [](Harness& h) { return test_line_rate(h, false); }},
      {"line_rate_preempt_full", [](Harness& h) { return test_line_rate(h, true); }},
  };
  return cases;
}

}  // namespace kt

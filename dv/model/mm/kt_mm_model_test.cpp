#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "kt_mm_model.h"

using namespace kt;

namespace {

int failures = 0;
int passes = 0;

void expect(bool condition, const std::string& what) {
  if (condition) {
    ++passes;
  } else {
    ++failures;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

struct Loop {
  MmTransmitter tx;
  MmLink link;
  MmReceiver rx;
  bool use_link = false;

  void run(uint64_t words) {
    for (uint64_t index = 0; index < words; ++index) {
      XgmiiWord word = tx.step();
      if (use_link) word = link.step(word);
      rx.step(word);
    }
  }
  void drain() {
    uint64_t guard = 0;
    while (tx.busy() && guard++ < 10000000) run(1);
    run(use_link ? 400 : 8);
  }
};

// Sent and received frames of one MAC are equal in order.
void compare_sent(Loop& loop, const std::vector<Frame>& express, const std::vector<Frame>& pmac,
                  const std::string& name) {
  std::vector<const RxFrame*> rx_express;
  std::vector<const RxFrame*> rx_pmac;
  for (const RxFrame& frame : loop.rx.frames()) (frame.express ? rx_express : rx_pmac).push_back(&frame);
  expect(rx_express.size() == express.size(), name + ": express count");
  expect(rx_pmac.size() == pmac.size(), name + ": pMAC count " + std::to_string(rx_pmac.size()) +
                                            " of " + std::to_string(pmac.size()));
  for (size_t index = 0; index < rx_express.size() && index < express.size(); ++index) {
    expect(rx_express[index]->status == RxStatus::Good && rx_express[index]->octets == express[index].octets,
           name + ": express frame " + std::to_string(index));
  }
  for (size_t index = 0; index < rx_pmac.size() && index < pmac.size(); ++index) {
    expect(rx_pmac[index]->status == RxStatus::Good && rx_pmac[index]->octets == pmac[index].octets,
           name + ": pMAC frame " + std::to_string(index) + " " + to_string(rx_pmac[index]->status));
  }
  for (const std::string& text : loop.rx.violations()) expect(false, name + ": " + text);
}

void test_back_to_back() {
  for (int preempt = 0; preempt < 2; ++preempt) {
    Loop loop;
    loop.tx.set_preempt_active(preempt);
    loop.rx.check_transmit_rules(true, 0);
    std::vector<Frame> pmac;
    for (unsigned size = 64; size <= 1522; ++size) {
      pmac.push_back(make_frame(size, size));
      loop.tx.push_preemptable(pmac.back());
    }
    loop.drain();
    // without preemption the pMAC sends SMD-E, so the receiver sees express frames
    if (preempt) {
      compare_sent(loop, {}, pmac, "back to back");
    } else {
      compare_sent(loop, pmac, {}, "back to back");
    }
    double sum = 0;
    for (unsigned gap : loop.rx.gaps()) sum += gap;
    double mean = sum / static_cast<double>(loop.rx.gaps().size());
    expect(mean > 11.9 && mean < 12.1, "mean gap " + std::to_string(mean));
  }
}

void test_preemption_random(unsigned seed) {
  std::mt19937 random(seed);
  for (unsigned add = 0; add < 4; ++add) {
    Loop loop;
    loop.tx.set_preempt_active(true);
    loop.tx.set_add_frag_size(add);
    loop.rx.check_transmit_rules(true, add);
    std::vector<Frame> express;
    std::vector<Frame> pmac;
    for (unsigned index = 0; index < 300; ++index) {
      pmac.push_back(make_frame(64 + random() % 1459, random()));
      loop.tx.push_preemptable(pmac.back());
    }
    for (unsigned step = 0; step < 60000; ++step) {
      if (random() % 40 == 0) {
        express.push_back(make_frame(64 + random() % 200, random()));
        express.back().ready_octet = loop.tx.octet_time() + random() % 8;
        loop.tx.push_express(express.back());
      }
      if (random() % 500 == 0) loop.tx.set_hold(true);
      if (random() % 200 == 0) loop.tx.set_hold(false);
      loop.run(1);
    }
    loop.tx.set_hold(false);
    loop.drain();
    compare_sent(loop, express, pmac, "preemption aFS " + std::to_string(add));
    expect(loop.rx.counters().assembly_ok > 20, "reassemblies " + std::to_string(loop.rx.counters().assembly_ok));
    expect(loop.rx.counters().assembly_errors == 0, "no assembly error");
  }
}

// An express frame ready on the octet where the fragment reaches its minimum cuts it there.
void test_exact_minimum() {
  for (unsigned add = 0; add < 4; ++add) {
    for (unsigned size = 120; size < 400; size += 7) {
      Loop loop;
      loop.tx.set_preempt_active(true);
      loop.tx.set_add_frag_size(add);
      loop.rx.check_transmit_rules(true, add);
      Frame pmac = make_frame(size, size);
      loop.tx.push_preemptable(pmac);
      while (loop.tx.mpackets().empty()) loop.run(1);
      uint64_t cut = loop.tx.first_cut_octet();
      Frame express = make_frame(64, 7);
      bool cuttable = size >= min_fragment_data(add) + 64;
      expect((cut != UINT64_MAX) == cuttable, "cut point exists for " + std::to_string(size));
      express.ready_octet = cuttable ? cut : 0;
      loop.tx.push_express(express);
      loop.drain();
      compare_sent(loop, {express}, {pmac}, "exact minimum");
      if (cuttable) {
        expect(loop.tx.mpackets()[0].data_octets == min_fragment_data(add), "fragment at the minimum");
        // one octet later is past the minimum
      } else {
        expect(loop.tx.mpackets()[0].final, "not cut");
      }
    }
  }
}

void test_faults() {
  struct Case {
    const char* name;
    MmFault fault;
    RxStatus status;
  };
  // frame of 600 octets cut three times by express frames at aFS 0
  auto build = [](Loop& loop, std::vector<Frame>& pmac) {
    loop.tx.set_preempt_active(true);
    for (unsigned index = 0; index < 3; ++index) {
      pmac.push_back(make_frame(600, 100 + index));
      loop.tx.push_preemptable(pmac.back());
    }
  };
  // mPacket order: S0, E, C0, E, C1, ... with express frames ready at once
  std::vector<std::pair<std::string, MmFault>> faults;
  MmFault fault;
  fault.kind = MmFault::Kind::FlipBits;
  fault.mpacket = 0;
  fault.octet = OCTET_SMD;
  faults.push_back({"smd flip", fault});
  fault.mpacket = 2;
  fault.octet = OCTET_FRAG_COUNT;
  faults.push_back({"fragment count flip", fault});
  fault.octet = 30;
  faults.push_back({"data flip", fault});
  fault.octet = -2;
  faults.push_back({"mcrc flip", fault});
  fault.kind = MmFault::Kind::DropMpackets;
  fault.octet = 0;
  for (unsigned count = 1; count <= 3; ++count) {
    fault.count = count;
    faults.push_back({"drop " + std::to_string(count), fault});
  }
  fault.kind = MmFault::Kind::Truncate;
  fault.octet = 40;
  faults.push_back({"truncate", fault});
  fault.kind = MmFault::Kind::InsertError;
  faults.push_back({"error char", fault});
  fault.kind = MmFault::Kind::DropFinalAndNextStart;
  fault.pmac_frame = 0;
  faults.push_back({"final and next start", fault});

  for (auto& item : faults) {
    Loop loop;
    loop.use_link = true;
    std::vector<Frame> pmac;
    build(loop, pmac);
    MmFault copy = item.second;
    if (copy.kind == MmFault::Kind::DropMpackets && copy.count > 1) copy.mpacket = 2;
    loop.link.add_fault(copy);
    // express frames ready from the start cut every fragment
    for (unsigned index = 0; index < 30; ++index) {
      Frame express = make_frame(64, 900 + index);
      express.ready_octet = 400 + 320 * index;
      loop.tx.push_express(express);
    }
    loop.drain();
    unsigned good = 0;
    unsigned bad = 0;
    for (const RxFrame& frame : loop.rx.frames()) {
      if (frame.express) continue;
      bool match = false;
      for (const Frame& sent : pmac) match |= sent.octets == frame.octets;
      if (frame.status == RxStatus::Good) {
        ++good;
        expect(match, item.first + ": good frame is a sent frame");
      } else {
        ++bad;
      }
    }
    expect(good < 3, item.first + ": a frame lost (" + std::to_string(good) + " good, " +
                         std::to_string(bad) + " bad, smd errors " +
                         std::to_string(loop.rx.counters().smd_errors) + ", assembly errors " +
                         std::to_string(loop.rx.counters().assembly_errors) + ")");
  }
}

void test_repeater() {
  MmPartner near;
  MmPartner far;
  MmLink repeater;
  repeater.set_repeater(true);
  near.start_verification(2000, 3);
  for (unsigned index = 0; index < 20000; ++index) {
    far.rx_step(repeater.step(near.tx_step()));
    near.rx_step(far.tx_step());
  }
  expect(near.verify_state() == VerifyState::Failed, "verification fails through the repeater");
  MmPartner a;
  MmPartner b;
  a.start_verification(2000, 3);
  for (unsigned index = 0; index < 20000; ++index) {
    b.rx_step(a.tx_step());
    a.rx_step(b.tx_step());
  }
  expect(a.verify_state() == VerifyState::Succeeded, "verification succeeds on a plain link");
}

// A receive reset inside an express mPacket aborts it and discards the reassembly open
// between fragments.
void test_receiver_reset() {
  Loop loop;
  loop.tx.set_preempt_active(true);
  Frame pmac = make_frame(1000, 1);
  loop.tx.push_preemptable(pmac);
  while (loop.tx.first_cut_octet() == UINT64_MAX) loop.run(1);
  Frame express = make_frame(1000, 2);
  express.ready_octet = loop.tx.first_cut_octet();
  loop.tx.push_express(express);
  while (!loop.rx.in_mpacket() || loop.rx.mpackets().size() < 1) loop.run(1);
  loop.run(20);
  loop.rx.reset();
  unsigned aborted = 0;
  unsigned discarded = 0;
  for (const RxFrame& frame : loop.rx.frames()) {
    aborted += frame.express && frame.status == RxStatus::Abort;
    discarded += !frame.express && frame.status == RxStatus::Assembly;
  }
  expect(aborted == 1 && discarded == 1, "reset aborts the express frame and discards the open reassembly");
}

// Boundaries of the cut rule for 8-octet words, for a few frames worked by hand.
void test_word_cut_points() {
  expect(word_cut_points(0, 119, 0).empty(), "123 octets: no boundary");
  expect(word_cut_points(0, 120, 0) == std::vector<unsigned>{60}, "124 octets: after octet 59 only");
  expect(word_cut_points(0, 126, 0) == std::vector<unsigned>({60, 64}), "130 octets: after octets 59 and 63");
  expect(word_cut_points(0, 126, 1).empty(), "130 octets, addFragSize 1: no boundary");
  std::vector<unsigned> continuation = word_cut_points(60, 300, 0);
  expect(!continuation.empty() && continuation.front() == 120 && continuation.back() == 240 &&
             continuation.size() == 16,
         "continuation from octet 60: 120 to 240 in steps of 8");
  expect(cut_legal(0, 996, 3, 252) && !cut_legal(0, 996, 3, 248) && !cut_legal(0, 996, 0, 940),
         "legal boundaries: the minimum and 64 octets left");
}

// With the lane shift on, a lane-0 start 4 octets after the /T/ of an mPacket that
// started in lane 4 loses that /T/, so the first mPacket ends with a code error.
void test_lane_shift() {
  for (int shift = 0; shift < 2; ++shift) {
    MmReceiver rx;
    rx.set_lane_shift(shift != 0);
    Frame first = make_frame(72, 1);
    Frame second = make_frame(80, 2);
    std::vector<uint8_t> octets(4, XGMII_IDLE);
    std::vector<bool> control(4, true);
    auto mpacket = [&](const Frame& frame) {
      std::vector<uint8_t> body = frame.octets;
      append_check(body, crc32_of(frame.octets));
      octets.push_back(XGMII_START);
      control.push_back(true);
      for (int index = 0; index < 6; ++index) {
        octets.push_back(PREAMBLE_OCTET);
        control.push_back(false);
      }
      octets.push_back(SMD_E);
      control.push_back(false);
      for (uint8_t value : body) {
        octets.push_back(value);
        control.push_back(false);
      }
      octets.push_back(XGMII_TERM);
      control.push_back(true);
    };
    mpacket(first);  // /S/ at 4, /T/ at 84
    for (int index = 0; index < 3; ++index) {
      octets.push_back(XGMII_IDLE);
      control.push_back(true);
    }
    mpacket(second);  // /S/ at 88, lane 0
    while (octets.size() % 8 || octets.size() < 256) {
      octets.push_back(XGMII_IDLE);
      control.push_back(true);
    }
    for (size_t base = 0; base < octets.size(); base += 8) {
      XgmiiWord word;
      for (unsigned lane = 0; lane < 8; ++lane) word.set(lane, octets[base + lane], control[base + lane]);
      rx.step(word);
    }
    const std::deque<RxFrame>& frames = rx.frames();
    bool as_expected = frames.size() == 2 && frames[0].status == (shift ? RxStatus::Code : RxStatus::Good) &&
                       frames[1].status == RxStatus::Good;
    expect(as_expected, shift ? "lane shift: /T/ lost before a lane-0 start" : "no lane shift: both frames good");
  }
}

}  // namespace

int main() {
  test_back_to_back();
  test_preemption_random(1);
  test_exact_minimum();
  test_faults();
  test_repeater();
  test_receiver_reset();
  test_word_cut_points();
  test_lane_shift();
  std::printf("%d passed, %d failed\n", passes, failures);
  return failures ? 1 : 0;
}

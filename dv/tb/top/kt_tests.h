#pragma once

#include <functional>
#include <string>
#include <vector>

#include "kt_harness.h"
#include "kt_regs.h"

namespace kt {

struct TestCase {
  std::string name;
  std::function<bool(Harness&)> run;
};

const std::vector<TestCase>& test_cases();

// Reset, enable every port and wait for the links, and with preempt verify every link
bool bring_up(Harness& h, bool preempt);

// MAC and MAC Merge counters of every port against the shadow receivers and pin monitors
struct CounterSnapshot {
  std::vector<regs::PortCounters> switch_counts;
  std::vector<MmCounters> shadow;
  std::vector<MmCounters> pins;
  std::vector<MacTally> tally;
};

CounterSnapshot snapshot(Harness& h);
// Every counter of the ports in port_mask, exact, but those in skip (bit n for counter n).
// TX_UNDERRUNS, TX_ABORTS and MM_HOLD are expected to stay at zero. Returns the sum of the
// error counters 8 to 16 that the model expected, so a test can see that its faults were
// counted.
uint64_t compare_counters(Harness& h, const CounterSnapshot& before, uint32_t port_mask = ~0u,
                          uint32_t skip = 0);
// CPU port counters of the host window against the frames the model queued for the CPU
// and took from it. Frames marked droppable only widen the receive bounds.
void compare_cpu_counters(Harness& h, const regs::CpuCounters& before,
                          const CpuPortCounts& model_before);
const std::vector<TestCase>& time_test_cases();    // the time unit
const std::vector<TestCase>& gate_test_cases();    // gate control lists and HOLD
const std::vector<TestCase>& shaper_test_cases();  // shapers and strict priority
const std::vector<TestCase>& commit_test_cases();  // commit at start
const std::vector<TestCase>& r2_test_cases();      // release-2 registers, lists and shapers
const std::vector<TestCase>& power_test_cases();   // flop toggles at full and light load
const std::vector<TestCase>& stream_test_cases();  // the stream path of release 3

// Every test, in the order above
inline std::vector<TestCase> all_test_cases() {
  std::vector<TestCase> cases = test_cases();
  for (const TestCase& test : time_test_cases()) cases.push_back(test);
  for (const TestCase& test : gate_test_cases()) cases.push_back(test);
  for (const TestCase& test : shaper_test_cases()) cases.push_back(test);
  for (const TestCase& test : commit_test_cases()) cases.push_back(test);
  for (const TestCase& test : r2_test_cases()) cases.push_back(test);
  for (const TestCase& test : power_test_cases()) cases.push_back(test);
  for (const TestCase& test : stream_test_cases()) cases.push_back(test);
  return cases;
}

}  // namespace kt

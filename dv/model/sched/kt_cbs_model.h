#pragma once

#include <cstdint>

namespace kt {

constexpr unsigned CBS_FRACTION_BITS = 12;
constexpr int64_t CBS_ONE_BIT = int64_t{1} << CBS_FRACTION_BITS;
constexpr unsigned CBS_WIRE_OVERHEAD = 24;  // preamble and SMD 8, FCS 4, IPG 12
constexpr double CBS_PORT_RATE_BPS = 10e9;

// Register values of one shaper, credits and slopes in bits with 12 fraction bits
struct CbsSettings {
  bool enable = false;
  unsigned tclass = 0;
  uint32_t idle_slope = 0;  // rise per core cycle
  uint32_t send_slope = 0;  // fall per octet sent
  int32_t hi_credit = 0;
  int32_t lo_credit = 0;
};

// SETTINGS FROM A RATE
// Rounded to the nearest register step, for rates in bits per second. The send slope is the
// whole port rate per octet, because the idle slope keeps rising while the class sends.
uint32_t cbs_idle_slope(double rate_bps, double core_period_ns);
uint32_t cbs_send_slope(double port_rate_bps, double octet_ns);
int32_t cbs_bits(double bits);

// Share of the wire's octets that a class with a frame always waiting and its gate open
// gets from these settings, when neither clamp is reached
double cbs_share(const CbsSettings& settings, double core_period_ns, double octet_ns);

// Octets a backlogged class may be ahead of or behind its share over any stretch of time,
// from the credit moving at most between the two limits
double cbs_octet_bound(const CbsSettings& settings, double core_period_ns, double octet_ns);

// CREDIT, CYCLE BY CYCLE
class CbsModel {
 public:
  explicit CbsModel(const CbsSettings& settings = CbsSettings());

  // New settings at an apply pulse. A disabled shaper keeps its credit at zero.
  void configure(const CbsSettings& settings);
  const CbsSettings& settings() const { return settings_; }

  // One core cycle. in_progress: an mPacket of the class is in progress; octets: octets of
  // the class sent in this cycle; queue_nonempty: the class's queue holds a frame not yet
  // started.
  void step(bool in_progress, unsigned octets, bool queue_nonempty, bool gate_open);

  // Cycles with nothing of the class sent, exactly as that many calls of step
  void idle(uint64_t cycles, bool queue_nonempty, bool gate_open);

  int64_t credit() const { return credit_; }
  double credit_bits() const { return static_cast<double>(credit_) / CBS_ONE_BIT; }
  bool eligible() const { return !settings_.enable || credit_ >= 0; }
  uint64_t cycles() const { return cycles_; }

  // Extremes since construction or the last clear
  int64_t lowest() const { return lowest_; }
  int64_t highest() const { return highest_; }
  void clear_extremes();

 private:
  CbsSettings settings_;
  int64_t credit_ = 0;
  uint64_t cycles_ = 0;
  int64_t lowest_ = 0;
  int64_t highest_ = 0;
};

}  // namespace kt

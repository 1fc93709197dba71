#include "kt_cbs_model.h"

#include <algorithm>
#include <cmath>

namespace kt {

// SETTINGS FROM A RATE

uint32_t cbs_idle_slope(double rate_bps, double core_period_ns) {
  return static_cast<uint32_t>(std::llround(rate_bps * core_period_ns * 1e-9 * CBS_ONE_BIT));
}

uint32_t cbs_send_slope(double port_rate_bps, double octet_ns) {
  return static_cast<uint32_t>(std::llround(port_rate_bps * octet_ns * 1e-9 * CBS_ONE_BIT));
}

int32_t cbs_bits(double bits) { return static_cast<int32_t>(std::llround(bits * CBS_ONE_BIT)); }

// Over a stretch with the class always waiting, the credit rises by idle_slope in every
// cycle, sending or not, and falls by send_slope for every octet sent. Rise and fall
// balance up to the change of credit, so the octets sent in time T are
// (idle_slope T / period - change) / send_slope.
double cbs_share(const CbsSettings& settings, double core_period_ns, double octet_ns) {
  double rise = static_cast<double>(settings.idle_slope) * octet_ns / core_period_ns;
  double fall = static_cast<double>(settings.send_slope);
  if (fall <= 0) return 0;
  return std::min(rise / fall, 1.0);
}

double cbs_octet_bound(const CbsSettings& settings, double, double) {
  double fall = static_cast<double>(settings.send_slope);
  double range = static_cast<double>(settings.hi_credit) - static_cast<double>(settings.lo_credit);
  if (fall <= 0) return 0;
  return range / fall;
}

// CREDIT

CbsModel::CbsModel(const CbsSettings& settings) { configure(settings); }

void CbsModel::configure(const CbsSettings& settings) {
  settings_ = settings;
  if (!settings_.enable) credit_ = 0;
}

void CbsModel::clear_extremes() {
  lowest_ = credit_;
  highest_ = credit_;
}

void CbsModel::step(bool in_progress, unsigned octets, bool queue_nonempty, bool gate_open) {
  ++cycles_;
  if (!settings_.enable) {
    credit_ = 0;
    return;
  }

  // Rise or reset, from the credit before this cycle
  int64_t next = credit_;
  if (in_progress) {
    next += settings_.idle_slope;
  } else if (gate_open && (queue_nonempty || credit_ < 0)) {
    next += settings_.idle_slope;
    if (!queue_nonempty) next = std::min<int64_t>(next, 0);
  } else if (gate_open) {
    next = std::min<int64_t>(next, 0);
  }

  // Octets sent, whatever the gate
  next -= static_cast<int64_t>(settings_.send_slope) * octets;
  credit_ = next;

  // Limits
  credit_ = std::min<int64_t>(credit_, settings_.hi_credit);
  credit_ = std::max<int64_t>(credit_, settings_.lo_credit);
  lowest_ = std::min(lowest_, credit_);
  highest_ = std::max(highest_, credit_);
}

void CbsModel::idle(uint64_t cycles, bool queue_nonempty, bool gate_open) {
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) step(false, 0, queue_nonempty, gate_open);
}

}  // namespace kt

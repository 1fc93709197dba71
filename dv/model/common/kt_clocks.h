#pragma once

#include <cstdint>
#include <vector>

namespace kt {

// Rising edges of several free-running clocks in time order. Clocks that rise at the
// same instant are returned one after the other, lowest index first. Times are kept in
// femtoseconds, so a period can be off its nominal value by a fraction of a picosecond.
class ClockScheduler {
 public:
  unsigned add(uint64_t period_ps, uint64_t first_rise_ps) {
    return add_fs(period_ps * 1000, first_rise_ps * 1000);
  }
  unsigned add_fs(uint64_t period_fs, uint64_t first_rise_fs) {
    clocks_.push_back({period_fs, first_rise_fs});
    return static_cast<unsigned>(clocks_.size() - 1);
  }

  // Advances to the next rising edge and returns the clock it belongs to.
  unsigned next() {
    unsigned best = 0;
    for (unsigned index = 1; index < clocks_.size(); ++index) {
      if (clocks_[index].next_rise < clocks_[best].next_rise) best = index;
    }
    now_ = clocks_[best].next_rise;
    clocks_[best].next_rise += clocks_[best].period;
    return best;
  }

  uint64_t now() const { return now_ / 1000; }
  uint64_t now_fs() const { return now_; }
  uint64_t period(unsigned clock) const { return clocks_[clock].period / 1000; }
  uint64_t period_fs(unsigned clock) const { return clocks_[clock].period; }

 private:
  struct Clock {
    uint64_t period;
    uint64_t next_rise;
  };
  std::vector<Clock> clocks_;
  uint64_t now_ = 0;
};

constexpr uint64_t CORE_PERIOD_PS = 2778;
constexpr uint64_t XGMII_PERIOD_PS = 6400;

// Period of a clock off its nominal value by ppm parts per million, to the femtosecond
inline uint64_t offset_period_fs(uint64_t nominal_ps, double ppm) {
  double period = static_cast<double>(nominal_ps) * 1000.0 * (1.0 + ppm * 1e-6);
  return static_cast<uint64_t>(period + 0.5);
}

}  // namespace kt

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "verilated.h"

namespace kt {

constexpr uint64_t FS_PER_PS = 1000;

// BIT FIELDS OF VERILATED PORTS
// Packed port arrays become CData, SData, IData, QData or VlWide depending on the port
// count, so every access goes through these functions.

template <typename T>
inline uint64_t get_bits(const T& signal, unsigned lsb, unsigned width) {
  uint64_t value = static_cast<uint64_t>(signal) >> lsb;
  return width >= 64 ? value : value & ((1ull << width) - 1);
}

template <typename T>
inline void set_bits(T& signal, unsigned lsb, unsigned width, uint64_t value) {
  uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  uint64_t merged = (static_cast<uint64_t>(signal) & ~mask) | ((value << lsb) & mask);
  signal = static_cast<T>(merged);
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& signal, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned index = lsb + bit;
    value |= static_cast<uint64_t>((signal[index / 32] >> (index % 32)) & 1u) << bit;
  }
  return value;
}

template <std::size_t N>
inline void set_bits(VlWide<N>& signal, unsigned lsb, unsigned width, uint64_t value) {
  // Word-aligned 32 and 64 bit fields are the common case
  if (lsb % 32 == 0 && (width == 64 || width == 32)) {
    signal[lsb / 32] = static_cast<EData>(value);
    if (width == 64) signal[lsb / 32 + 1] = static_cast<EData>(value >> 32);
    return;
  }
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned index = lsb + bit;
    EData mask = 1u << (index % 32);
    if ((value >> bit) & 1u) {
      signal[index / 32] |= mask;
    } else {
      signal[index / 32] &= ~mask;
    }
  }
}

// CLOCK SCHEDULER
// Rising edges are processed in time order, kept in femtoseconds so that a period can be
// off its nominal value by a fraction of a picosecond. Before an edge the domain samples the
// handshakes of the cycle that ends; after it the domain drives the inputs of the next
// cycle. Falling edges only clear the clock and are evaluated with the next edge of any
// clock, which halves the evaluations since no logic uses a falling edge.
class Scheduler {
 public:
  struct Clock {
    std::string name;
    uint64_t period_fs = 0;
    uint64_t next_rise_fs = 0;
    bool high = false;
    bool low_evaluated = true;
    std::function<void(bool)> set;   // drive the clock pin
    std::function<void()> before;    // sample, before the rising edge
    std::function<void()> after;     // drive, after the rising edge
    uint64_t cycles = 0;
    bool stopped = false;
  };

  explicit Scheduler(std::function<void()> eval) : eval_(std::move(eval)) {}

  size_t add(const std::string& name, uint64_t period_ps, uint64_t phase_ps,
             std::function<void(bool)> set) {
    Clock clock;
    clock.name = name;
    clock.period_fs = period_ps * FS_PER_PS;
    clock.next_rise_fs = phase_ps * FS_PER_PS;
    clock.set = std::move(set);
    clock.set(false);
    clocks_.push_back(std::move(clock));
    return clocks_.size() - 1;
  }

  Clock& clock(size_t index) { return clocks_[index]; }
  uint64_t now() const { return now_fs_ / FS_PER_PS; }
  uint64_t now_fs() const { return now_fs_; }

  // A period off its nominal value by parts per million, kept in femtoseconds. The next
  // rise keeps its time, so only later edges move.
  void set_period_fs(size_t index, uint64_t period_fs) { clocks_[index].period_fs = period_fs; }

  // Runs every edge up to and including time end_ps.
  void run_until(uint64_t end_ps) {
    uint64_t end_fs = end_ps * FS_PER_PS;
    while (true) {
      uint64_t next = UINT64_MAX;
      for (const Clock& clock : clocks_) {
        if (!clock.stopped && clock.next_rise_fs < next) next = clock.next_rise_fs;
      }
      if (next == UINT64_MAX || next > end_fs) break;
      now_fs_ = next;
      step_edges(next);
    }
    if (end_fs > now_fs_) now_fs_ = end_fs;
  }

 private:
  void step_edges(uint64_t time) {
    // Falls that happened since the last evaluation
    bool need_low_eval = false;
    for (Clock& clock : clocks_) {
      if (clock.high && time >= clock.next_rise_fs - clock.period_fs / 2) {
        clock.high = false;
        clock.set(false);
        clock.low_evaluated = false;
      }
      if (!clock.stopped && clock.next_rise_fs == time && !clock.low_evaluated) {
        need_low_eval = true;
      }
    }
    if (need_low_eval) eval_();
    for (Clock& clock : clocks_) clock.low_evaluated = true;

    edge_.clear();
    for (size_t index = 0; index < clocks_.size(); ++index) {
      if (!clocks_[index].stopped && clocks_[index].next_rise_fs == time) edge_.push_back(index);
    }
    for (size_t index : edge_) {
      if (clocks_[index].before) clocks_[index].before();
    }
    for (size_t index : edge_) {
      clocks_[index].high = true;
      clocks_[index].set(true);
    }
    eval_();
    for (size_t index : edge_) {
      Clock& clock = clocks_[index];
      ++clock.cycles;
      clock.next_rise_fs += clock.period_fs;
      if (clock.after) clock.after();
    }
  }

  std::function<void()> eval_;
  std::vector<Clock> clocks_;
  std::vector<size_t> edge_;
  uint64_t now_fs_ = 0;
};

}  // namespace kt

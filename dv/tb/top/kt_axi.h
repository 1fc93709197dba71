#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "Vkt_switch.h"

namespace kt {

// AXI4-LITE MASTER
// Accesses go out in order, one at a time. The address and data of a write are offered
// in the same cycle, and bready and rready are dropped at random to give back-pressure.
class AxilMaster {
 public:
  struct Access {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint8_t strobe = 0xF;
    // result
    bool done = false;
    uint32_t read_data = 0;
    unsigned response = 0;
    uint64_t issue_cycle = 0;
    uint64_t done_cycle = 0;
    // core edge at which the address (and data) handshake completed
    bool address_taken = false;
    bool data_taken = false;
    uint64_t handshake_cycle = 0;
    // expected read data, filled in by the done hook where a model knows it
    bool expected_known = false;
    uint32_t expected = 0;
    uint32_t expected_mask = 0xFFFFFFFFu;
  };

  // Called at the handshake edge, and as the response is taken
  using Hook = std::function<void(Access&)>;
  void on_handshake(Hook hook) { on_handshake_ = std::move(hook); }
  void on_done(Hook hook) { on_done_ = std::move(hook); }

  AxilMaster(Vkt_switch* top, uint32_t seed) : top_(top), random_(seed) { idle(); }

  void set_backpressure(unsigned percent) { backpressure_ = percent; }

  // The returned reference stays valid until the access is done and reaped.
  Access& post(bool write, uint32_t address, uint32_t data = 0, uint8_t strobe = 0xF) {
    Access access;
    access.write = write;
    access.address = address;
    access.data = data;
    access.strobe = strobe;
    queue_.push_back(access);
    return queue_.back();
  }
  bool busy() const { return !queue_.empty() && !queue_.front().done; }
  Access take() {
    Access access = queue_.front();
    queue_.pop_front();
    return access;
  }
  bool front_done() const { return !queue_.empty() && queue_.front().done; }

  void reset() {
    queue_.clear();
    active_ = false;
    idle();
  }

  void before_edge() {
    aw_fire_ = top_->s_axil_awvalid && top_->s_axil_awready;
    w_fire_ = top_->s_axil_wvalid && top_->s_axil_wready;
    b_fire_ = top_->s_axil_bvalid && top_->s_axil_bready;
    ar_fire_ = top_->s_axil_arvalid && top_->s_axil_arready;
    r_fire_ = top_->s_axil_rvalid && top_->s_axil_rready;
    b_data_ = top_->s_axil_bresp;
    r_data_ = top_->s_axil_rdata;
    r_resp_ = top_->s_axil_rresp;
  }

  void after_edge(uint64_t cycle) {
    if (active_) {
      Access& access = queue_.front();
      if (aw_fire_) top_->s_axil_awvalid = 0;
      if (w_fire_) top_->s_axil_wvalid = 0;
      if (ar_fire_) top_->s_axil_arvalid = 0;
      bool taken_before = access.address_taken && (access.data_taken || !access.write);
      if (aw_fire_ || ar_fire_) access.address_taken = true;
      if (w_fire_) access.data_taken = true;
      if (!taken_before && access.address_taken && (access.data_taken || !access.write)) {
        access.handshake_cycle = cycle;
        if (on_handshake_) on_handshake_(access);
      }
      if (access.write && b_fire_) {
        access.response = b_data_;
        finish(access, cycle);
      }
      if (!access.write && r_fire_) {
        access.read_data = r_data_;
        access.response = r_resp_;
        finish(access, cycle);
      }
    }
    if (!active_ && !queue_.empty() && !queue_.front().done) start(queue_.front(), cycle);
    std::uniform_int_distribution<unsigned> percent(0, 99);
    top_->s_axil_bready = percent(random_) >= backpressure_;
    top_->s_axil_rready = percent(random_) >= backpressure_;
  }

 private:
  void idle() {
    top_->s_axil_awvalid = 0;
    top_->s_axil_awaddr = 0;
    top_->s_axil_awprot = 0;
    top_->s_axil_wvalid = 0;
    top_->s_axil_wdata = 0;
    top_->s_axil_wstrb = 0;
    top_->s_axil_bready = 0;
    top_->s_axil_arvalid = 0;
    top_->s_axil_araddr = 0;
    top_->s_axil_arprot = 0;
    top_->s_axil_rready = 0;
  }

  void start(Access& access, uint64_t cycle) {
    active_ = true;
    access.issue_cycle = cycle;
    if (access.write) {
      top_->s_axil_awvalid = 1;
      top_->s_axil_awaddr = access.address;
      top_->s_axil_wvalid = 1;
      top_->s_axil_wdata = access.data;
      top_->s_axil_wstrb = access.strobe;
    } else {
      top_->s_axil_arvalid = 1;
      top_->s_axil_araddr = access.address;
    }
  }

  void finish(Access& access, uint64_t cycle) {
    access.done = true;
    access.done_cycle = cycle;
    active_ = false;
    if (on_done_) on_done_(access);
  }

  Vkt_switch* top_;
  std::mt19937 random_;
  unsigned backpressure_ = 0;
  std::deque<Access> queue_;
  Hook on_handshake_;
  Hook on_done_;
  bool active_ = false;
  bool aw_fire_ = false, w_fire_ = false, b_fire_ = false, ar_fire_ = false, r_fire_ = false;
  unsigned b_data_ = 0, r_resp_ = 0;
  uint32_t r_data_ = 0;
};

// AXI4-STREAM SOURCE, CPU INJECTION
// Each frame is a control beat and then the frame octets, eight per beat, with tkeep
// marking the valid octets of the last beat. tvalid can be dropped at random.
class AxisSource {
 public:
  AxisSource(Vkt_switch* top, uint32_t seed) : top_(top), random_(seed) { clear_pins(); }

  void set_gaps(unsigned percent) { gaps_ = percent; }
  void push(uint64_t control, const std::vector<uint8_t>& octets) {
    std::vector<Beat> beats;
    beats.push_back({control, 0xFF, false});
    for (size_t offset = 0; offset < octets.size(); offset += 8) {
      Beat beat{0, 0, false};
      for (size_t lane = 0; lane < 8 && offset + lane < octets.size(); ++lane) {
        beat.data |= static_cast<uint64_t>(octets[offset + lane]) << (8 * lane);
        beat.keep |= static_cast<uint8_t>(1u << lane);
      }
      beats.push_back(beat);
    }
    beats.back().last = true;
    for (const Beat& beat : beats) beats_.push_back(beat);
    ++frames_queued_;
  }
  bool idle() const { return beats_.empty() && !top_->s_axis_cpu_tvalid; }
  uint64_t frames_sent() const { return frames_sent_; }
  uint64_t frames_queued() const { return frames_queued_; }
  void reset() {
    beats_.clear();
    clear_pins();
  }

  void before_edge() { fire_ = top_->s_axis_cpu_tvalid && top_->s_axis_cpu_tready; }

  void after_edge() {
    if (fire_) {
      if (beats_.front().last) ++frames_sent_;
      beats_.pop_front();
      top_->s_axis_cpu_tvalid = 0;
    }
    std::uniform_int_distribution<unsigned> percent(0, 99);
    bool offer = !beats_.empty() && (top_->s_axis_cpu_tvalid || percent(random_) >= gaps_);
    if (offer) {
      top_->s_axis_cpu_tvalid = 1;
      top_->s_axis_cpu_tdata = beats_.front().data;
      top_->s_axis_cpu_tkeep = beats_.front().keep;
      top_->s_axis_cpu_tlast = beats_.front().last;
    } else {
      clear_pins();
    }
  }

 private:
  struct Beat {
    uint64_t data;
    uint8_t keep;
    bool last;
  };
  void clear_pins() {
    top_->s_axis_cpu_tvalid = 0;
    top_->s_axis_cpu_tdata = 0;
    top_->s_axis_cpu_tkeep = 0;
    top_->s_axis_cpu_tlast = 0;
  }

  Vkt_switch* top_;
  std::mt19937 random_;
  unsigned gaps_ = 0;
  std::deque<Beat> beats_;
  bool fire_ = false;
  uint64_t frames_sent_ = 0;
  uint64_t frames_queued_ = 0;
};

// AXI4-STREAM SINK, FRAMES TO THE CPU
class AxisSink {
 public:
  struct Received {
    uint64_t metadata = 0;
    uint64_t stamp = 0;  // second metadata beat
    std::vector<uint8_t> octets;
    bool keep_error = false;  // a beat other than the last was not full
    bool aborted = false;     // ended by a beat with tkeep zero
    uint64_t time_ps = 0;
  };

  AxisSink(Vkt_switch* top, uint32_t seed) : top_(top), random_(seed) { top_->m_axis_cpu_tready = 0; }

  void set_backpressure(unsigned percent) { backpressure_ = percent; }
  std::deque<Received>& frames() { return frames_; }
  void reset() {
    in_frame_ = false;
    top_->m_axis_cpu_tready = 0;
  }
  bool in_frame() const { return in_frame_; }
  // A core reset ends the frame on the stream without a last beat
  void drop_partial() { in_frame_ = false; }

  void before_edge(uint64_t now_ps) {
    if (!(top_->m_axis_cpu_tvalid && top_->m_axis_cpu_tready)) return;
    uint64_t data = top_->m_axis_cpu_tdata;
    uint8_t keep = top_->m_axis_cpu_tkeep;
    bool last = top_->m_axis_cpu_tlast;
    if (!in_frame_ || meta_beats_ < 2) {
      if (!in_frame_) {
        current_ = Received{};
        current_.metadata = data;
        meta_beats_ = 1;
      } else {
        current_.stamp = data;
        meta_beats_ = 2;
      }
      in_frame_ = !last;
      if (last) {
        current_.keep_error = true;
        current_.time_ps = now_ps;
        frames_.push_back(current_);
      }
      return;
    }
    if (!last && keep != 0xFF) current_.keep_error = true;
    if (last && keep == 0) current_.aborted = true;
    if (keep & static_cast<uint8_t>(keep + 1)) current_.keep_error = true;  // not from lane 0 up
    for (unsigned lane = 0; lane < 8; ++lane) {
      if ((keep >> lane) & 1u) current_.octets.push_back(static_cast<uint8_t>(data >> (8 * lane)));
    }
    if (last) {
      current_.time_ps = now_ps;
      frames_.push_back(current_);
      in_frame_ = false;
    }
  }

  void after_edge() {
    std::uniform_int_distribution<unsigned> percent(0, 99);
    top_->m_axis_cpu_tready = percent(random_) >= backpressure_;
  }

 private:
  Vkt_switch* top_;
  std::mt19937 random_;
  unsigned backpressure_ = 0;
  bool in_frame_ = false;
  unsigned meta_beats_ = 0;  // metadata beats taken of the current frame
  Received current_;
  std::deque<Received> frames_;
};

}  // namespace kt

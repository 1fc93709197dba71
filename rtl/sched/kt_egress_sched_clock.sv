// Schedule time in whole nanoseconds, converted from the PTP time bus.
module kt_egress_sched_clock
  import kt_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           kt_time_if.snk      time_bus,
    output sched_time_t        now_ns,    // floor of T(n) as sampled at edge n
    output logic               step       // with the first stepped now_ns
);

  // The product sec x 10^9 is summed from the signed digits of 10^9,
  // 2^30 - 2^26 - 2^23 + 2^21 - 2^18 - 2^16 - 2^14 + 2^11 + 2^9, one add per stage.
  // The output is LEAD increments ahead of the bus value it was built from: two for the
  // bus, five registers here and one because a consumer samples it an edge later.
  localparam int unsigned LEAD_SHIFT = 3;  // LEAD = 8
  localparam int unsigned LOW_NS_W = 9;  // 10^9 is a multiple of 2^9, so these bits never jump
  localparam int unsigned INC_W = LOW_NS_W + FRAC_W;
  localparam int unsigned ADVANCE_W = INC_W + LEAD_SHIFT;
  localparam int unsigned ADVANCE_NS_W = ADVANCE_W - FRAC_W;
  localparam logic [INC_W-1:0] DEFAULT_INC = {LOW_NS_W'(DEFAULT_INC_NS), DEFAULT_INC_FRAC};

  function automatic sched_time_t shifted(logic [SEC_W-1:0] sec, int unsigned amount);
    return SCHED_TIME_W'(sec) << amount;
  endfunction

  // BUS REGISTER
  logic [SEC_W-1:0] bus_sec_q;
  logic [ NS_W-1:0] bus_ns_q;
  logic [FRAC_W-1:0] bus_frac_q;
  logic bus_step_q;
  logic [INC_W-1:0] previous_low_q;  // low nanoseconds and fraction of the value before
  logic [1:0] primed_q;  // bus values seen since reset, up to two

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_sec_q      <= '0;
      bus_ns_q       <= '0;
      bus_frac_q     <= '0;
      bus_step_q     <= 1'b0;
      previous_low_q <= '0;
    end else begin
      bus_sec_q      <= time_bus.now.sec;
      bus_ns_q       <= time_bus.now.ns;
      bus_frac_q     <= time_bus.now.frac;
      bus_step_q     <= time_bus.step;
      previous_low_q <= {bus_ns_q[LOW_NS_W-1:0], bus_frac_q};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed_q <= '0;
    end else if (primed_q != 2'd2) begin
      primed_q <= primed_q + 2'd1;
    end
  end

  // INCREMENT
  // Measured between consecutive bus values. A stepped value is skipped, so the increment
  // of the cycles before the step stands in for it.
  logic [INC_W-1:0] increment_q;
  logic increment_load;

  assign increment_load = primed_q == 2'd2 && !bus_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment_q <= DEFAULT_INC;
    end else if (increment_load) begin
      increment_q <= {bus_ns_q[LOW_NS_W-1:0], bus_frac_q} - previous_low_q;
    end
  end

  // STAGE 1: PAIRS OF DIGITS
  sched_time_t part_a_q;
  sched_time_t part_b_q;
  sched_time_t part_c_q;
  sched_time_t part_d_q;
  sched_time_t part_e_q;
  logic [FRAC_W-1:0] frac_1_q;
  logic step_1_q;

  // Always enabled: every stage of the pipe moves at every edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_a_q <= '0;
      part_b_q <= '0;
      part_c_q <= '0;
      part_d_q <= '0;
      part_e_q <= '0;
      frac_1_q <= '0;
      step_1_q <= 1'b0;
    end else begin
      part_a_q <= shifted(bus_sec_q, 30) - shifted(bus_sec_q, 26);
      part_b_q <= shifted(bus_sec_q, 21) - shifted(bus_sec_q, 23);
      part_c_q <= shifted(bus_sec_q, 9) - shifted(bus_sec_q, 16);
      part_d_q <= shifted(bus_sec_q, 11) - shifted(bus_sec_q, 14);
      part_e_q <= SCHED_TIME_W'(bus_ns_q) - shifted(bus_sec_q, 18);
      frac_1_q <= bus_frac_q;
      step_1_q <= bus_step_q;
    end
  end

  // STAGE 2: QUADS AND ADVANCE
  sched_time_t sum_ab_q;
  sched_time_t sum_cd_q;
  sched_time_t part_e_2_q;
  logic [ADVANCE_NS_W-1:0] advance_q;  // whole nanoseconds of frac + LEAD x increment
  logic step_2_q;
  logic [ADVANCE_NS_W-1:0] advance;

  assign advance = ADVANCE_NS_W'(({increment_q, LEAD_SHIFT'(0)} + ADVANCE_W'(frac_1_q)) >> FRAC_W);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_ab_q   <= '0;
      sum_cd_q   <= '0;
      part_e_2_q <= '0;
      advance_q  <= '0;
      step_2_q   <= 1'b0;
    end else begin
      sum_ab_q   <= part_a_q + part_b_q;
      sum_cd_q   <= part_c_q + part_d_q;
      part_e_2_q <= part_e_q;
      advance_q  <= advance;
      step_2_q   <= step_1_q;
    end
  end

  // STAGE 3
  sched_time_t sum_abcd_q;
  sched_time_t sum_e_q;
  logic step_3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_abcd_q <= '0;
      sum_e_q    <= '0;
      step_3_q   <= 1'b0;
    end else begin
      sum_abcd_q <= sum_ab_q + sum_cd_q;
      sum_e_q    <= part_e_2_q + SCHED_TIME_W'(advance_q);
      step_3_q   <= step_2_q;
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_ns <= '0;
      step   <= 1'b0;
    end else begin
      now_ns <= sum_abcd_q + sum_e_q;
      step   <= step_3_q;
    end
  end

  logic unused_bus;
  assign unused_bus = ^{time_bus.mark_toggle, time_bus.mark};

endmodule

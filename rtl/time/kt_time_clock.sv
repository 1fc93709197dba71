// PTP clock of the core domain, with the time bus, the marks and the pps output.
module kt_time_clock
  import kt_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // COMMANDS
    input logic [INC_NS_W-1:0] inc_ns,      // register value, taken at apply_inc
    input logic [  FRAC_W-1:0] inc_frac,
    input logic                apply_inc,   // one cycle after the request edge
    input logic [        31:0] step_sec,    // signed
    input logic [    NS_W-1:0] step_ns,     // below NS_PER_SEC when apply_step is high
    input logic                apply_step,  // one cycle after the request edge, step accepted
    input logic [        31:0] pps_width,

    // TIME
    output ptp_time_t current,      // T(n) after edge n
    output ptp_time_t now,          // T(n - TIME_BUS_DELAY) after edge n
    output logic      now_step,
    output logic      mark_toggle,
    output ptp_time_t mark,
    output logic      pps,
    output logic      pps_rise
);

  // The clock is built as U + D. U runs from reset with the increment and is never stepped,
  // so its loop holds two short adds. D holds the nanoseconds of all steps and changes only
  // at a step. U is computed ahead of T: its fraction two cycles and its nanoseconds one
  // cycle, so that T(n) is registered at edge n and pps can rise at that same edge. The
  // seconds of U and D are never needed apart and are kept as one sum, in halves of 24
  // bits, so that no carry runs through all 48 bits in one cycle.
  localparam logic [FRAC_W:0] TWO_INC_FRAC = {1'b0, DEFAULT_INC_FRAC} + {1'b0, DEFAULT_INC_FRAC};
  localparam logic [NS_W+1:0] NS_OVER = {2'b10, NS_W'(0)} - (NS_W + 2)'(NS_PER_SEC);
  localparam int unsigned MARK_COUNT_W = $clog2(TIME_MARK_PERIOD);
  localparam logic [MARK_COUNT_W-1:0] MARK_LAST = MARK_COUNT_W'(TIME_MARK_PERIOD - 1);
  localparam int unsigned SEC_LOW_W = SEC_W / 2;
  localparam int unsigned SEC_HIGH_W = SEC_W - SEC_LOW_W;

  // INCREMENT
  logic [INC_NS_W-1:0] inc_ns_q;
  logic [  FRAC_W-1:0] inc_frac_q;
  logic [INC_NS_W-1:0] inc_ns_sel;
  logic [  FRAC_W-1:0] inc_frac_sel;

  assign inc_ns_sel   = apply_inc ? inc_ns : inc_ns_q;
  assign inc_frac_sel = apply_inc ? inc_frac : inc_frac_q;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      inc_ns_q   <= DEFAULT_INC_NS;
      inc_frac_q <= DEFAULT_INC_FRAC;
    end else if (apply_inc) begin
      inc_ns_q   <= inc_ns;
      inc_frac_q <= inc_frac;
    end
  end

  // FRACTION STAGE
  // After edge n: fraction of U(n + 2), its carry into the nanoseconds, and the whole
  // nanoseconds of that update.
  logic [  FRAC_W-1:0] frac_q;
  logic                carry_q;
  logic [INC_NS_W-1:0] add_ns_q;

  // Always enabled: the clock advances at every edge.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      frac_q   <= TWO_INC_FRAC[FRAC_W-1:0];
      carry_q  <= TWO_INC_FRAC[FRAC_W];
      add_ns_q <= DEFAULT_INC_NS;
    end else begin
      {carry_q, frac_q} <= {1'b0, frac_q} + {1'b0, inc_frac_sel};
      add_ns_q          <= inc_ns_sel;
    end
  end

  // STEP
  // A step is added over two cycles: the sums at the first edge, the normalisation at the
  // second, where D and the seconds of U + D take the step. The output stage uses them at
  // the third edge after apply_step.
  logic [      NS_W-1:0]                 d_ns_q;
  logic                                  step_sum_q;
  logic                                  step_load_q;
  logic [      NS_W-1:0]                 step_ns_sum_q;
  logic [      NS_W+1:0]                 step_ns_over_q;
  logic                                  step_carry;
  logic [   SEC_LOW_W:0]                 step_low_q;  // low half of the sum, with its carry
  logic [           2:0][SEC_HIGH_W-1:0] step_high_q;  // high half of the sum, plus 0, 1 and 2
  logic                                  step_roll_q;  // U rolled over at the first edge
  logic [SEC_HIGH_W-1:0]                 step_sec_high;

  // From the stages below
  logic [     SEC_W-1:0]                 ud_sec_q;
  logic                                  u_roll;

  assign step_carry    = step_ns_over_q[NS_W+1];
  assign step_sec_high = SEC_HIGH_W'(signed'(step_sec[31:SEC_LOW_W]));

  // The seconds are summed in halves, the high half once for each carry it can take from
  // the low half, so that the second edge only selects.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      step_ns_sum_q  <= '0;
      step_ns_over_q <= '0;
      step_low_q     <= '0;
      step_high_q    <= '0;
      step_roll_q    <= 1'b0;
    end else if (apply_step) begin
      step_ns_sum_q  <= d_ns_q + step_ns;
      step_ns_over_q <= (NS_W + 2)'(d_ns_q) + (NS_W + 2)'(step_ns) + NS_OVER;
      step_low_q     <= {1'b0, ud_sec_q[SEC_LOW_W-1:0]} + {1'b0, step_sec[SEC_LOW_W-1:0]};
      step_high_q[0] <= ud_sec_q[SEC_W-1:SEC_LOW_W] + step_sec_high;
      step_high_q[1] <= ud_sec_q[SEC_W-1:SEC_LOW_W] + step_sec_high + SEC_HIGH_W'(1);
      step_high_q[2] <= ud_sec_q[SEC_W-1:SEC_LOW_W] + step_sec_high + SEC_HIGH_W'(2);
      step_roll_q    <= u_roll;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      step_sum_q  <= 1'b0;
      step_load_q <= 1'b0;
    end else if (apply_step || step_sum_q || step_load_q) begin
      step_sum_q  <= apply_step;
      step_load_q <= step_sum_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      d_ns_q <= '0;
    end else if (step_sum_q) begin
      d_ns_q <= step_carry ? step_ns_over_q[NS_W-1:0] : step_ns_sum_q;
    end
  end

  // Seconds of U + D at the step's second edge. The registered sums still lack the
  // rollover at the first edge and the carry of the step's nanoseconds (step_base). Entry k
  // adds k more, for the rollover at the second edge and the plus one and plus two of the
  // seconds stage.
  logic [1:0]            step_base;
  logic [3:0][SEC_W-1:0] step_sec_sum;

  assign step_base = {1'b0, step_roll_q} + {1'b0, step_carry};

  for (genvar offset = 0; offset < 4; offset++) begin : gen_step_sec
    logic [SEC_LOW_W+1:0] low;

    assign low = (SEC_LOW_W + 2)'(step_low_q) + (SEC_LOW_W + 2)'(step_base)
        + (SEC_LOW_W + 2)'(offset);
    assign step_sec_sum[offset] = {
      low[SEC_LOW_W+1] ? step_high_q[2] : low[SEC_LOW_W] ? step_high_q[1] : step_high_q[0],
      low[SEC_LOW_W-1:0]
    };
  end

  // NANOSECOND STAGE
  // After edge n: U(n + 1). The nanoseconds left in U's second are kept beside its
  // nanoseconds, so the rollover is a short compare with the add of this cycle and every
  // wide add hangs off a register.
  logic [FRAC_W-1:0] u_frac_q;
  logic [  NS_W-1:0] u_ns_q;
  logic [  NS_W-1:0] u_left_q;  // nanoseconds left in the second, less one
  logic [INC_NS_W:0] u_add;

  assign u_add  = (INC_NS_W + 1)'(add_ns_q) + (INC_NS_W + 1)'(carry_q);
  assign u_roll = u_left_q < NS_W'(u_add);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      u_frac_q <= DEFAULT_INC_FRAC;
      u_ns_q   <= NS_W'(DEFAULT_INC_NS);
      u_left_q <= NS_PER_SEC - NS_W'(DEFAULT_INC_NS) - NS_W'(1);
    end else begin
      u_frac_q <= frac_q;
      u_ns_q   <= u_roll ? u_ns_q + NS_W'(u_add) - NS_PER_SEC : u_ns_q + NS_W'(u_add);
      u_left_q <= u_roll ? u_left_q - NS_W'(u_add) + NS_PER_SEC : u_left_q - NS_W'(u_add);
    end
  end

  // SECONDS STAGE
  // After edge n: seconds of U(n + 1) + D, the same plus one for the output stage's carry,
  // and plus two for the next rollover of U. A rollover moves each sum down by one. The
  // low half of the new top sum is incremented at once and its carry reaches the high
  // half at the next edge, which is safe because U rolls over at most once in 3.9 million
  // cycles and a step reloads all three sums.
  logic [  SEC_W-1:0] ud_sec_carry_q;
  logic [  SEC_W-1:0] ud_sec_two_q;
  logic               ud_two_carry_q;  // carry owed to the high half of ud_sec_two_q
  logic [SEC_LOW_W:0] ud_two_low_next;

  assign ud_two_low_next = (SEC_LOW_W + 1)'(ud_sec_two_q[SEC_LOW_W-1:0]) + (SEC_LOW_W + 1)'(1);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      ud_sec_q       <= '0;
      ud_sec_carry_q <= SEC_W'(1);
      ud_sec_two_q   <= SEC_W'(2);
      ud_two_carry_q <= 1'b0;
    end else if (step_sum_q || u_roll || ud_two_carry_q) begin
      if (step_sum_q) begin
        ud_sec_q       <= u_roll ? step_sec_sum[1] : step_sec_sum[0];
        ud_sec_carry_q <= u_roll ? step_sec_sum[2] : step_sec_sum[1];
        ud_sec_two_q   <= u_roll ? step_sec_sum[3] : step_sec_sum[2];
        ud_two_carry_q <= 1'b0;
      end else if (u_roll) begin
        ud_sec_q                    <= ud_sec_carry_q;
        ud_sec_carry_q              <= ud_sec_two_q;
        ud_sec_two_q[SEC_LOW_W-1:0] <= ud_two_low_next[SEC_LOW_W-1:0];
        ud_two_carry_q              <= ud_two_low_next[SEC_LOW_W];
      end else begin
        ud_sec_two_q[SEC_W-1:SEC_LOW_W] <= ud_sec_two_q[SEC_W-1:SEC_LOW_W] + SEC_HIGH_W'(1);
        ud_two_carry_q                  <= 1'b0;
      end
    end
  end

  // OUTPUT STAGE
  // T(n) = U(n) + D at edge n, with one normalisation.
  ptp_time_t            time_q;
  logic      [NS_W-1:0] t_sum;
  logic      [NS_W+1:0] t_over;
  logic                 t_wrap;
  logic                 second_change;

  assign t_sum         = u_ns_q + d_ns_q;
  assign t_over        = (NS_W + 2)'(u_ns_q) + (NS_W + 2)'(d_ns_q) + NS_OVER;
  assign t_wrap        = t_over[NS_W+1];

  // Both candidate seconds are compared with the last ones while the wrap is decided.
  assign second_change = t_wrap ? (ud_sec_carry_q != time_q.sec) : (ud_sec_q != time_q.sec);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      time_q <= '0;
    end else begin
      time_q.sec  <= t_wrap ? ud_sec_carry_q : ud_sec_q;
      time_q.ns   <= t_wrap ? t_over[NS_W-1:0] : t_sum;
      time_q.frac <= u_frac_q;
    end
  end

  // TIME BUS
  // The two registers below are the whole delay of the bus.
  if (TIME_BUS_DELAY != 2) begin : gen_bus_delay
    $error("kt_time_clock delays the time bus by two cycles, not %0d", TIME_BUS_DELAY);
  end

  ptp_time_t       late_q;
  ptp_time_t       now_q;
  logic      [2:0] step_pipe_q;  // step reached T, then the first and second delay stages

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      late_q <= '0;
      now_q  <= '0;
    end else begin
      late_q <= time_q;
      now_q  <= late_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      step_pipe_q <= '0;
    end else if (step_load_q || |step_pipe_q) begin
      step_pipe_q <= {step_pipe_q[1:0], step_load_q};
    end
  end

  // MARKS
  logic      [MARK_COUNT_W-1:0] mark_count_q;
  logic                         mark_toggle_q;
  ptp_time_t                    mark_q;
  logic                         mark_due;

  assign mark_due = mark_count_q == MARK_LAST;

  // Always enabled: the period counts every edge.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      mark_count_q <= '0;
    end else begin
      mark_count_q <= mark_due ? '0 : mark_count_q + MARK_COUNT_W'(1);
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      mark_toggle_q <= 1'b0;
      mark_q        <= '0;
    end else if (mark_due) begin
      mark_toggle_q <= !mark_toggle_q;
      mark_q        <= late_q;
    end
  end

  // PPS
  logic        pps_q;
  logic        pps_rise_q;
  logic [31:0] pps_left_q;  // cycles high after this one
  logic        pps_last;

  assign pps_last = pps_left_q == '0;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      pps_q      <= 1'b0;
      pps_left_q <= '0;
    end else if (second_change || pps_q) begin
      if (second_change) begin
        pps_q      <= pps_width != '0;
        pps_left_q <= pps_width - 32'd1;
      end else if (pps_last) begin
        pps_q <= 1'b0;
      end else begin
        pps_left_q <= pps_left_q - 32'd1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      pps_rise_q <= 1'b0;
    end else if (second_change || pps_rise_q) begin
      pps_rise_q <= second_change && !pps_q && (pps_width != '0);
    end
  end

  // OUTPUTS
  assign current     = time_q;
  assign now         = now_q;
  assign now_step    = step_pipe_q[2];
  assign mark_toggle = mark_toggle_q;
  assign mark        = mark_q;
  assign pps         = pps_q;
  assign pps_rise    = pps_rise_q;

endmodule

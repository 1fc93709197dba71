// Fit checks of one port's queues against its gate closes and express windows.
module kt_egress_sched_fit
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sched_time_t now_ns,
    input sched_time_t close_time[NUM_CLASSES],
    input sched_time_t window_start,
    input sched_time_t hold_time,
    input logic [NUM_CLASSES-1:0] preemptable,
    input logic [NUM_CLASSES-1:0][LEN_W-1:0] head_len,
    input logic preempt_active,
    input logic [1:0] add_frag_size,
    input logic [1:0][LEN_W:0] wait_octets,
    output logic [NUM_CLASSES-1:0] fits,  // at the pick
    output logic [NUM_CLASSES-1:0] fits_at_start  // wait taken as 0
);

  localparam int unsigned SLACK_W = 16;
  localparam int unsigned NEED_W = 14;

  // Three core cycles of 2.78 ns, rounded up, for the age of the values the checks use.
  localparam int unsigned MARGIN_NS = 9;
  localparam int unsigned LEAD_NS = TX_LEAD_NS + MARGIN_NS;

  typedef logic [SLACK_W-1:0] slack_t;
  typedef logic [NEED_W-1:0] need_t;

  // Time until a scheduled instant, 0 once it is reached and all ones when out of sight.
  function automatic slack_t slack_to(input sched_time_t target, input sched_time_t now);
    logic [SCHED_TIME_W:0] difference;
    difference = {1'b0, target} - {1'b0, now};
    if (difference[SCHED_TIME_W]) begin
      return '0;
    end else if (|difference[SCHED_TIME_W-1:SLACK_W]) begin
      return '1;
    end
    return difference[SLACK_W-1:0];
  endfunction

  // Octets on the wire in whole nanoseconds, as 205/256 ns per octet rounded up.
  function automatic need_t octet_ns(input logic [LEN_W+1:0] octets);
    logic [LEN_W+9:0] product;
    product = (LEN_W + 10)'(octets) * (LEN_W + 10)'(205) + (LEN_W + 10)'(255);
    return NEED_W'(product >> 8);
  endfunction

  // STAGE 1: SLACKS AND NEEDS
  slack_t close_slack_q[NUM_CLASSES];
  slack_t window_slack_q;
  slack_t hold_slack_q;
  need_t frame_need_q[NUM_CLASSES];  // lead, margin and the frame
  need_t cut_need_q;  // lead, margin and the first cut
  need_t [1:0] wait_need_q;
  logic [NUM_CLASSES-1:0] cuttable_q;
  logic [NUM_CLASSES-1:0] preemptable_q;
  logic active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_slack_q <= '0;
      hold_slack_q   <= '0;
      cut_need_q     <= '0;
      wait_need_q    <= '0;
      cuttable_q     <= '0;
      preemptable_q  <= '0;
      active_q       <= 1'b0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        close_slack_q[class_index] <= '0;
        frame_need_q[class_index]  <= '0;
      end
    end else begin
      window_slack_q <= slack_to(window_start, now_ns);
      hold_slack_q   <= slack_to(hold_time, now_ns);
      cut_need_q     <= NEED_W'(LEAD_NS) + octet_ns((LEN_W + 2)'(68 + 64 * int'(add_frag_size)));
      for (int stream = 0; stream < 2; stream++) begin
        wait_need_q[stream] <= octet_ns((LEN_W + 2)'(wait_octets[stream]));
      end
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        close_slack_q[class_index] <= slack_to(close_time[class_index], now_ns);
        frame_need_q[class_index] <= NEED_W'(LEAD_NS) + octet_ns(
            (LEN_W + 2)'(head_len[class_index]) + (LEN_W + 2)'(24)
        );
        cuttable_q[class_index] <= (LEN_W + 2)'(head_len[class_index]) >=
            (LEN_W + 2)'(120 + 64 * int'(add_frag_size));
      end
      preemptable_q <= preemptable;
      active_q      <= preempt_active;
    end
  end

  // STAGE 2: VERDICTS
  function automatic logic fits_before(input tclass_t class_index, input need_t wait_need);
    slack_t frame_end;
    slack_t cut_end;
    logic   before_close;
    logic   before_window;
    logic   before_hold;
    logic   cut_in_time;
    frame_end = SLACK_W'(frame_need_q[class_index]) + SLACK_W'(wait_need);
    cut_end = SLACK_W'(cut_need_q) + SLACK_W'(wait_need);
    before_close = frame_end <= close_slack_q[class_index];
    before_window = frame_end <= window_slack_q;
    before_hold = frame_end <= hold_slack_q;
    cut_in_time = (hold_slack_q < close_slack_q[class_index]) && cuttable_q[class_index] &&
        (cut_end <= hold_slack_q);
    if (!preemptable_q[class_index]) begin
      return before_close;
    end else if (!active_q) begin
      return before_close && before_window;
    end
    return (before_close && before_hold) || cut_in_time;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fits          <= '0;
      fits_at_start <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        fits[class_index] <= fits_before(
            CLASS_W'(class_index), wait_need_q[preemptable_q[class_index]]
        );
        fits_at_start[class_index] <= fits_before(CLASS_W'(class_index), '0);
      end
    end
  end

endmodule

// Walker of a port's gate control list: applies buffered entries when their time is reached.
module kt_egress_sched_walker
  import kt_pkg::*;
#(
    parameter  int unsigned GCL_DEPTH = 256,
    localparam int unsigned INDEX_W   = $clog2(GCL_DEPTH)
) (
    input logic                          clk,
    input logic                          rst_n,
    input sched_time_t                   now_ns,
    input logic                          stop,
    input logic        [NUM_CLASSES-1:0] gate_default,

    // HEAD OF THE BUFFER
    input  logic        [            1:0] head_valid,
    input  logic        [            1:0] head_reached,
    input  sched_time_t                   head_start  [2],
    input  logic        [NUM_CLASSES-1:0] head_gates  [2],
    input  logic        [            1:0] head_op     [2],
    input  logic        [            1:0] head_first,
    input  logic        [            1:0] head_keep,
    input  logic        [            1:0] head_bank,
    input  logic        [    INDEX_W-1:0] head_index  [2],
    output logic        [            1:0] pop,

    // NEXT WINDOW
    input logic        list_on,
    input logic        next_hold_valid,
    input sched_time_t next_hold_time,

    // STATE IN EFFECT
    output logic                          running,
    output logic        [NUM_CLASSES-1:0] gates,
    output logic                          hold,
    output logic                          in_window,
    output sched_time_t                   window_begin,
    output logic                          oper_bank,
    output logic        [    INDEX_W-1:0] entry,
    output logic                          switch_event
);

  // DUE ENTRIES
  // An entry takes effect at the first edge whose time reaches its start. When both head
  // entries are due, both are applied in order and only the second is seen.
  logic [1:0] due;

  assign due[0] = head_valid[0] && head_reached[0];
  assign due[1] = due[0] && head_valid[1] && head_reached[1];
  assign pop    = due[1] ? 2'd2 : due[0] ? 2'd1 : 2'd0;

  // APPLY
  logic                          running_q;
  logic        [NUM_CLASSES-1:0] gates_q;
  logic                          hold_q;
  logic                          window_q;
  sched_time_t                   window_begin_q;
  logic                          oper_bank_q;
  logic        [    INDEX_W-1:0] entry_q;
  logic                          switch_q;

  logic                          running_next;
  logic        [NUM_CLASSES-1:0] gates_next;
  logic                          window_next;
  logic                          bank_next;
  logic        [    INDEX_W-1:0] entry_next;
  logic                          switch_next;
  logic                          hold_next;

  // The gates after each head entry are chosen from registers alone, so the due compares
  // only steer the last select. A switchover of a list without an interval keeps them.
  logic        [NUM_CLASSES-1:0] head_result    [2];

  assign head_result[0] = head_keep[0] ? gates_q : head_gates[0];
  assign head_result[1] = head_keep[1] ? head_result[0] : head_gates[1];

  always_comb begin
    running_next = running_q;
    gates_next   = gates_q;
    window_next  = window_q;
    bank_next    = oper_bank_q;
    entry_next   = entry_q;
    switch_next  = 1'b0;
    for (int head = 0; head < 2; head++) begin
      if (due[head]) begin
        gates_next = head_result[head];
        entry_next = head_index[head];
        if (head_first[head]) begin
          running_next = 1'b1;
          switch_next  = 1'b1;
          bank_next    = head_bank[head];
          window_next  = 1'b0;
        end
        if (head_op[head] == 2'(GCL_SET_AND_HOLD)) begin
          window_next = 1'b1;
        end else if (head_op[head] == 2'(GCL_SET_AND_RELEASE)) begin
          window_next = 1'b0;
        end
      end
    end
  end

  // HOLD rises when the next window's HOLD time is reached and stays up through the
  // window. The next window's time lags the walker by two cycles, so HOLD can stay up one
  // cycle after a window that lasted a single cycle.
  assign hold_next = list_on && ((running_next && window_next) ||
      (next_hold_valid && (now_ns >= next_hold_time)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      window_q    <= 1'b0;
      hold_q      <= 1'b0;
      oper_bank_q <= 1'b0;
      entry_q     <= '0;
      switch_q    <= 1'b0;
    end else if (stop) begin
      running_q <= 1'b0;
      window_q  <= 1'b0;
      hold_q    <= 1'b0;
      entry_q   <= '0;
      switch_q  <= 1'b0;
    end else begin
      if (due[0]) begin
        running_q   <= running_next;
        window_q    <= window_next;
        oper_bank_q <= bank_next;
        entry_q     <= entry_next;
      end
      if (hold_q != hold_next) begin
        hold_q <= hold_next;
      end
      if (switch_q || switch_next) begin
        switch_q <= switch_next;
      end
    end
  end

  // WINDOW START
  // Which head entry opens a window is known from the registers, so the compare only
  // enables the load.
  logic [1:0] opens;
  logic       window_after_first;

  assign opens[0] = head_op[0] == 2'(GCL_SET_AND_HOLD) && (head_first[0] || !window_q);
  assign window_after_first = head_op[0] == 2'(GCL_SET_AND_HOLD) ||
      (head_op[0] != 2'(GCL_SET_AND_RELEASE) && !head_first[0] && window_q);
  assign opens[1] = head_op[1] == 2'(GCL_SET_AND_HOLD) && (head_first[1] || !window_after_first);

  always_ff @(posedge clk) begin
    if ((due[1] && opens[1]) || (due[0] && opens[0])) begin
      window_begin_q <= due[1] && opens[1] ? head_start[1] : head_start[0];
    end
  end


  // The default states follow GATE_DEFAULT while no list runs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gates_q <= '1;
    end else if (stop || !running_next) begin
      gates_q <= gate_default;
    end else if (due[0]) begin
      gates_q <= gates_next;
    end
  end

  assign running      = running_q;
  assign gates        = gates_q;
  assign hold         = hold_q;
  assign in_window    = window_q;
  assign window_begin = window_begin_q;
  assign oper_bank    = oper_bank_q;
  assign entry        = entry_q;
  assign switch_event = switch_q;

endmodule

// Formal harness of the clock-crossing FIFO with free clocks, free resets and numbered words.
/* verilator lint_off PROCASSINIT */  // formal harness, initial values are the start state
module kt_fv_async_fifo #(
    parameter int unsigned DEPTH = 8
) (
    input logic wr_clk,
    input logic wr_reset,
    input logic wr_request,
    input logic rd_clk,
    input logic rd_reset,
    input logic rd_request
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned SEQ_W = PTR_W + 1;  // wraps well past the FIFO depth

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [PTR_W-1:0] ptr_t;

`ifdef KT_FV_START_RELEASED
  localparam logic START_UP = 1'b1;
`else
  localparam logic START_UP = 1'b0;
`endif

  logic wr_rst_n = START_UP;
  logic rd_rst_n = START_UP;
  logic wr_valid;
  logic wr_full;
  logic wr_ready;
  logic rd_pop;
  logic rd_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the read side is checked through its internal clear
  logic rd_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t wr_data;
  seq_t rd_data;

  kt_async_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_data (wr_data),
      .wr_full (wr_full),
      .wr_ready(wr_ready),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_pop  (rd_pop),
      .rd_valid(rd_valid),
      .rd_data (rd_data),
      .rd_ready(rd_ready)
  );

  function automatic logic one_gray_step(input ptr_t old_gray, input ptr_t new_gray);
    ptr_t change;
    change = old_gray ^ new_gray;
    return (change & (change - 1'b1)) == '0;
  endfunction

  // STIMULUS
  assign wr_valid = wr_request && wr_ready && !wr_full;
  assign rd_pop   = rd_request && rd_valid;

  // RESETS
  // The harness alone relies on initial values. Each reset is a flop of its own clock domain,
  // asserted until the first edge (released from the start in the start and cover tasks) and
  // free after it, so a side can be reset at any edge.
  logic wr_started_q = 1'b0;
  logic rd_started_q = 1'b0;

  always_ff @(posedge wr_clk) begin
    wr_rst_n     <= !wr_reset;
    wr_started_q <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_rst_n     <= !rd_reset;
    rd_started_q <= 1'b1;
  end

  // The handshake synchronizers and acknowledges are not reset. A power-up reset longer
  // than one handshake flushes them, so the proof starts from them flushed. The requests
  // start anywhere.
  always_comb begin
    if (!wr_started_q && !rd_started_q) begin
      assume (u_fifo.wr_handshake_sync.stage_q == '0);
      assume (u_fifo.rd_handshake_sync.stage_q == '0);
      assume (!u_fifo.wr_ack_q && !u_fifo.rd_ack_q);
    end
  end

`ifdef KT_FV_RESET_AT_START
  always_comb begin
    assume (!wr_reset);
    assume (!rd_reset);
  end
`endif

`ifdef KT_FV_START_RELEASED
  // The start and cover tasks begin where the first handshake ends, with both sides
  // released and both pointers and every synchronizer at zero.
  always_comb begin
    if (!wr_started_q && !rd_started_q) begin
      assume (!u_fifo.wr_again_q && !u_fifo.wr_req_q && !u_fifo.wr_hold_q);
      assume (!u_fifo.rd_again_q && !u_fifo.rd_req_q && !u_fifo.rd_hold_q && u_fifo.rd_up_q);
      assume (u_fifo.wr_up_sync.stage_q == '1);
      assume (u_fifo.wr_bin_q == '0 && u_fifo.wr_gray_q == '0);
      assume (u_fifo.rd_bin_q == '0 && u_fifo.rd_gray_q == '0);
      assume (u_fifo.wr_pointer_sync.stage_q == '0);
      assume (u_fifo.rd_pointer_sync.stage_q == '0);
    end
  end
`endif

  // WRITE SCOREBOARD
  // Words are numbered in push order. A clear of the pointers may drop words, so the first word
  // read after the read side's clear must be the first one pushed after the write side's clear.
  seq_t wr_seq_q = '0;
  seq_t floor_q = '0;

  assign wr_data = wr_seq_q;

  always_ff @(posedge wr_clk) begin
    if (wr_valid) begin
      wr_seq_q <= wr_seq_q + 1'b1;
    end
    if (u_fifo.wr_clear) begin
      floor_q <= wr_seq_q;
    end
  end

  // READ SCOREBOARD
  seq_t rd_expect_q = '0;
  logic rd_resync_q = 1'b1;
  seq_t rd_expect;

  assign rd_expect = rd_resync_q ? floor_q : rd_expect_q;

  always_ff @(posedge rd_clk) begin
    if (u_fifo.rd_clear) begin
      rd_resync_q <= 1'b1;
    end else if (rd_pop) begin
      rd_resync_q <= 1'b0;
    end
    if (rd_pop) begin
      rd_expect_q <= rd_data + 1'b1;
    end
  end

  // PROPERTIES
  // order, no loss and no duplicate
  always_ff @(posedge rd_clk) begin
    if (rd_started_q && rd_pop) begin
      assert (rd_data == rd_expect);
    end
  end

  // Gray pointers move by one step while the far side samples them.
  ptr_t wr_gray_last_q;
  ptr_t rd_gray_last_q;
  logic rd_active_at_wr_q = 1'b0;
  logic wr_active_at_rd_q = 1'b0;

  always_ff @(posedge wr_clk) begin
    wr_gray_last_q    <= u_fifo.wr_gray_q;
    rd_active_at_wr_q <= u_fifo.rd_active;
    if (wr_started_q && rd_active_at_wr_q) begin
      assert (one_gray_step(wr_gray_last_q, u_fifo.wr_gray_q));
    end
  end

  always_ff @(posedge rd_clk) begin
    rd_gray_last_q    <= u_fifo.rd_gray_q;
    wr_active_at_rd_q <= u_fifo.wr_active;
    if (rd_started_q && wr_active_at_rd_q) begin
      assert (one_gray_step(rd_gray_last_q, u_fifo.rd_gray_q));
    end
  end

  // occupancy
  always_ff @(posedge wr_clk) begin
    if (wr_started_q && wr_ready) begin
      assert (u_fifo.wr_fill <= ptr_t'(DEPTH));
    end
  end

  // The read side is released first, each side with both pointers cleared and not moved since.
  logic wr_active_q = START_UP;
  logic rd_active_q = START_UP;

  always_ff @(posedge wr_clk) begin
    wr_active_q <= u_fifo.wr_active;
    if (wr_started_q && u_fifo.wr_active && !wr_active_q) begin
      assert (u_fifo.wr_bin_q == '0 && u_fifo.rd_bin_q == '0);
    end
  end

  always_ff @(posedge rd_clk) begin
    rd_active_q <= u_fifo.rd_active;
    if (rd_started_q && u_fifo.rd_active && !rd_active_q) begin
      assert (u_fifo.wr_bin_q == '0 && u_fifo.rd_bin_q == '0 && !u_fifo.wr_active);
    end
  end

  // A side holding its handshake freezes the far side within three far edges, so a port whose
  // far domain is in reset is down.
  logic [1:0] wr_hold_age_q = '0;  // read edges that sampled the write hold
  logic [1:0] rd_hold_age_q = '0;

  always_ff @(posedge rd_clk) begin
    if (!u_fifo.wr_hold_q) begin
      wr_hold_age_q <= '0;
    end else if (wr_hold_age_q != 2'd3) begin
      wr_hold_age_q <= wr_hold_age_q + 1'b1;
    end
    if (wr_hold_age_q == 2'd3) begin
      assert (!u_fifo.rd_active);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (!u_fifo.rd_hold_q) begin
      rd_hold_age_q <= '0;
    end else if (rd_hold_age_q != 2'd3) begin
      rd_hold_age_q <= rd_hold_age_q + 1'b1;
    end
    if (rd_hold_age_q == 2'd3) begin
      assert (!u_fifo.wr_active);
    end
  end

  // COVERAGE
  always_ff @(posedge rd_clk) begin
    cover (rd_started_q && rd_pop && !rd_resync_q && (rd_expect_q == seq_t'(DEPTH + 1)));
  end

  // a second reset while the request of the previous handshake is up, and while its
  // acknowledge has not yet fallen
  logic wr_was_up_q = 1'b0;
  logic rd_was_up_q = 1'b0;

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n) begin
      wr_was_up_q <= 1'b1;
    end
    cover (wr_was_up_q && !wr_rst_n && u_fifo.wr_req_q && !u_fifo.wr_again_q);
    cover (wr_was_up_q && !wr_rst_n && u_fifo.wr_hold_q && !u_fifo.wr_req_q &&
           !u_fifo.wr_again_q && u_fifo.wr_sees_ack);
  end

  always_ff @(posedge rd_clk) begin
    if (rd_rst_n) begin
      rd_was_up_q <= 1'b1;
    end
    cover (rd_was_up_q && !rd_rst_n && u_fifo.rd_req_q && !u_fifo.rd_again_q);
    cover (rd_was_up_q && !rd_rst_n && u_fifo.rd_hold_q && !u_fifo.rd_req_q &&
           !u_fifo.rd_again_q && u_fifo.rd_sees_ack);
  end

  always_ff @(posedge wr_clk) begin
    cover (wr_full);
  end

endmodule
/* verilator lint_on PROCASSINIT */

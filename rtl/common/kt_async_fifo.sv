// Clock-crossing FIFO with Gray pointers and a reset handshake between its two sides.
module kt_async_fifo #(
    parameter int unsigned WIDTH = 72,
    parameter int unsigned DEPTH = 16   // power of two, at least 8
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_full,
    output logic             wr_ready,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_pop,
    output logic             rd_valid,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_ready
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(input ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(input ptr_t gray);
    ptr_t bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int index = PTR_W - 2; index >= 0; index--) begin
      bin[index] = bin[index+1] ^ gray[index];
    end
    return bin;
  endfunction

  logic [WIDTH-1:0] mem[DEPTH];

  logic wr_again_q;  // reset since the last request, one more is due
  logic wr_req_q;  // asks the read side to clear its pointer
  logic wr_hold_q;  // read side must stay frozen
  logic wr_ack_q;  // read side's request seen
  logic wr_sees_rd_req;
  logic wr_sees_rd_hold;
  logic wr_sees_ack;
  logic wr_sees_rd_up;
  logic wr_raise;
  logic wr_own_clear;
  logic wr_active;
  logic wr_clear;
  logic rd_again_q;
  logic rd_req_q;
  logic rd_hold_q;
  logic rd_ack_q;
  logic rd_up_q;  // read side released
  logic rd_sees_wr_req;
  logic rd_sees_wr_hold;
  logic rd_sees_ack;
  logic rd_raise;
  logic rd_own_clear;
  logic rd_active;
  logic rd_clear;
  ptr_t wr_bin_q;
  ptr_t wr_gray_q;
  ptr_t rd_bin_q;
  ptr_t rd_gray_q;

  // WRITE SIDE HANDSHAKE
  // The requests, the acknowledges and the handshake synchronizers are not reset, so that
  // each acknowledge stays a delayed copy of the far request through a reset of either side.
  // A power-up reset of both sides that lasts one handshake flushes them.
  kt_sync #(
      .WIDTH(3)
  ) wr_handshake_sync (
      .clk(wr_clk),
      .rst_n(1'b1),
      .async_in({rd_req_q, rd_hold_q, rd_ack_q}),
      .sync_out({wr_sees_rd_req, wr_sees_rd_hold, wr_sees_ack})
  );

  kt_sync wr_up_sync (
      .clk(wr_clk),
      .rst_n(wr_rst_n),
      .async_in(rd_up_q),
      .sync_out(wr_sees_rd_up)
  );

  // A request is raised only out of reset and after the acknowledge of the previous one has
  // fallen, and is dropped only once acknowledged, so an acknowledge always answers the
  // request that is up. A reset asks for one more request after the current one.
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_again_q <= 1'b1;
    end else if (wr_raise) begin
      wr_again_q <= 1'b0;
    end
  end

  assign wr_raise = wr_rst_n && wr_again_q && !wr_req_q && !wr_sees_ack;
  assign wr_own_clear = wr_req_q && wr_sees_ack;

  // Not reset: a reset must never cut a request short.
  always_ff @(posedge wr_clk) begin
    if (wr_raise) begin
      wr_req_q <= 1'b1;
    end else if (wr_own_clear) begin
      wr_req_q <= 1'b0;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_hold_q <= 1'b1;
    end else if (!wr_again_q && !wr_req_q && !wr_sees_ack) begin
      wr_hold_q <= 1'b0;
    end
  end

  // Always enabled: a third stage of the synchronizer.
  always_ff @(posedge wr_clk) begin
    wr_ack_q <= wr_sees_rd_req;
  end

  // Released after the read side, so that each pointer synchronizer restarts from zero
  // before the far pointer moves.
  assign wr_active = wr_rst_n && !wr_again_q && !wr_req_q && !wr_hold_q && !wr_sees_rd_req &&
      !wr_sees_rd_hold && wr_sees_rd_up;

  // The pointer is cleared only while the read side is frozen with its synchronizer held,
  // as initiator (own request acknowledged) or as responder.
  assign wr_clear = wr_own_clear || wr_sees_rd_req;

  // READ SIDE HANDSHAKE
  kt_sync #(
      .WIDTH(3)
  ) rd_handshake_sync (
      .clk(rd_clk),
      .rst_n(1'b1),
      .async_in({wr_req_q, wr_hold_q, wr_ack_q}),
      .sync_out({rd_sees_wr_req, rd_sees_wr_hold, rd_sees_ack})
  );

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_again_q <= 1'b1;
    end else if (rd_raise) begin
      rd_again_q <= 1'b0;
    end
  end

  assign rd_raise = rd_rst_n && rd_again_q && !rd_req_q && !rd_sees_ack;
  assign rd_own_clear = rd_req_q && rd_sees_ack;

  // Not reset: a reset must never cut a request short.
  always_ff @(posedge rd_clk) begin
    if (rd_raise) begin
      rd_req_q <= 1'b1;
    end else if (rd_own_clear) begin
      rd_req_q <= 1'b0;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_hold_q <= 1'b1;
    end else if (!rd_again_q && !rd_req_q && !rd_sees_ack) begin
      rd_hold_q <= 1'b0;
    end
  end

  // Always enabled: a third stage of the synchronizer.
  always_ff @(posedge rd_clk) begin
    rd_ack_q <= rd_sees_wr_req;
  end

  assign rd_active = rd_rst_n && !rd_again_q && !rd_req_q && !rd_hold_q && !rd_sees_wr_req &&
      !rd_sees_wr_hold;
  assign rd_clear = rd_own_clear || rd_sees_wr_req;

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_up_q <= 1'b0;
    end else if (rd_up_q != rd_active) begin
      rd_up_q <= rd_active;
    end
  end

  // WRITE POINTER
  ptr_t wr_bin_next;
  ptr_t wr_sees_rd_gray;
  ptr_t wr_fill;
  logic wr_push;

  // Not reset by wr_rst_n: the pointer may only jump to zero once the read side is frozen.
  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_push) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= bin_to_gray(wr_bin_next);
    end
  end

  assign wr_bin_next = wr_bin_q + 1'b1;

  // Held at zero until this side is released, when the read pointer is known to be zero.
  kt_sync #(
      .WIDTH(PTR_W)
  ) wr_pointer_sync (
      .clk(wr_clk),
      .rst_n(wr_active),
      .async_in(rd_gray_q),
      .sync_out(wr_sees_rd_gray)
  );

  assign wr_fill  = wr_bin_q - gray_to_bin(wr_sees_rd_gray);
  assign wr_ready = wr_active;
  assign wr_full  = wr_active && (wr_fill == ptr_t'(DEPTH));
  assign wr_push  = wr_valid && wr_ready && !wr_full;

  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      mem[wr_bin_q[ADDR_W-1:0]] <= wr_data;
    end
  end

  // READ POINTER
  ptr_t rd_bin_next;
  ptr_t rd_sees_wr_gray;
  logic rd_take;

  always_ff @(posedge rd_clk) begin
    if (rd_clear) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_take) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= bin_to_gray(rd_bin_next);
    end
  end

  assign rd_bin_next = rd_bin_q + 1'b1;

  kt_sync #(
      .WIDTH(PTR_W)
  ) rd_pointer_sync (
      .clk(rd_clk),
      .rst_n(rd_active),
      .async_in(wr_gray_q),
      .sync_out(rd_sees_wr_gray)
  );

  assign rd_ready = rd_active;
  assign rd_valid = rd_active && (rd_gray_q != rd_sees_wr_gray);
  assign rd_take  = rd_pop && rd_valid;
  assign rd_data  = rd_valid ? mem[rd_bin_q[ADDR_W-1:0]] : '0;

endmodule

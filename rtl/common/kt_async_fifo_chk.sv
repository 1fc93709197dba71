// Assertions of the clock-crossing FIFO, bound to every kt_async_fifo.
module kt_async_fifo_chk #(
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic             wr_full,
    input logic             wr_ready,
    input logic             wr_active,
    input logic             wr_clear,
    input logic             wr_hold_q,
    input logic [PTR_W-1:0] wr_bin_q,
    input logic [PTR_W-1:0] wr_gray_q,
    input logic [PTR_W-1:0] wr_sees_rd_gray,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_pop,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic             rd_active,
    input logic             rd_clear,
    input logic             rd_hold_q,
    input logic [PTR_W-1:0] rd_bin_q,
    input logic [PTR_W-1:0] rd_gray_q,
    input logic [PTR_W-1:0] rd_sees_wr_gray
);

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t gray_to_bin(input ptr_t gray);
    ptr_t bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int index = PTR_W - 2; index >= 0; index--) begin
      bin[index] = bin[index+1] ^ gray[index];
    end
    return bin;
  endfunction

  function automatic logic one_gray_step(input ptr_t old_gray, input ptr_t new_gray);
    ptr_t bin_next;
    bin_next = gray_to_bin(old_gray) + 1'b1;
    return new_gray == (bin_next ^ (bin_next >> 1));
  endfunction

  // HANDSHAKES OF THE PORTS
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_valid |-> wr_ready && !wr_full)
  else $error("write while full or not ready");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop |-> rd_valid)
  else $error("pop while empty or not ready");

  assert property (@(posedge wr_clk) !wr_rst_n |-> !wr_ready && !wr_full)
  else $error("write side active in reset");

  assert property (@(posedge rd_clk) !rd_rst_n |-> !rd_ready && !rd_valid)
  else $error("read side active in reset");

  // GRAY POINTERS
  // A launched pointer moves by one Gray step while the far synchronizer samples it. Any
  // other change (the clear) is made at an edge where the far side is frozen with its
  // synchronizer held.
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) (wr_gray_q != $past(
      wr_gray_q
  )) && !one_gray_step(
      $past(wr_gray_q), wr_gray_q
  ) |-> !$past(
      rd_active
  ))
  else $error("write pointer jumped while the read side samples it");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) (rd_gray_q != $past(
      rd_gray_q
  )) && !one_gray_step(
      $past(rd_gray_q), rd_gray_q
  ) |-> !$past(
      wr_active
  ))
  else $error("read pointer jumped while the write side samples it");

  assert property (@(posedge wr_clk) wr_active |-> wr_gray_q == (wr_bin_q ^ (wr_bin_q >> 1)))
  else $error("write pointer copies differ");

  assert property (@(posedge rd_clk) rd_active |-> rd_gray_q == (rd_bin_q ^ (rd_bin_q >> 1)))
  else $error("read pointer copies differ");

  // A synchronized pointer only moves forward, to a value the far pointer really held,
  // never to a mixture of an old and a new value.
  ptr_t rd_seen_last_q;
  ptr_t wr_seen_last_q;
  ptr_t rd_seen_step;
  ptr_t rd_seen_limit;
  ptr_t wr_seen_step;
  ptr_t wr_seen_limit;

  always_ff @(posedge rd_clk) rd_seen_last_q <= gray_to_bin(rd_sees_wr_gray);
  always_ff @(posedge wr_clk) wr_seen_last_q <= gray_to_bin(wr_sees_rd_gray);

  assign rd_seen_step  = gray_to_bin(rd_sees_wr_gray) - rd_seen_last_q;
  assign rd_seen_limit = wr_bin_q - rd_seen_last_q;
  assign wr_seen_step  = gray_to_bin(wr_sees_rd_gray) - wr_seen_last_q;
  assign wr_seen_limit = rd_bin_q - wr_seen_last_q;

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_active && $past(
      rd_active
  ) |-> rd_seen_step <= rd_seen_limit)
  else $error("synchronized write pointer is not a value the write pointer held");

  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_active && $past(
      wr_active
  ) |-> wr_seen_step <= wr_seen_limit)
  else $error("synchronized read pointer is not a value the read pointer held");

  // OCCUPANCY
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_active |-> ptr_t'(gray_to_bin(
      rd_sees_wr_gray
  ) - rd_bin_q) <= ptr_t'(DEPTH))
  else $error("read side sees more than DEPTH words");

  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_active |-> ptr_t'(wr_bin_q - gray_to_bin(
      wr_sees_rd_gray
  )) <= ptr_t'(DEPTH))
  else $error("write side holds more than DEPTH words");

  // ORDER OF RELEASE
  // The read side is released first. Each side is released with both pointers cleared and
  // not moved since, so both pointer synchronizers restart from a zero that matches.
  assert property (@(posedge rd_clk) $rose(
      rd_active
  ) |-> rd_bin_q == '0 && wr_bin_q == '0 && !wr_active)
  else $error("read side released with a pointer from before the reset or after the write side");

  assert property (@(posedge wr_clk) $rose(wr_active) |-> wr_bin_q == '0 && rd_bin_q == '0)
  else $error("write side released with a pointer from before the reset");

  // A held handshake freezes the far side within three far edges.
  assert property (@(posedge rd_clk) $past(
      wr_hold_q, 2
  ) && $past(
      wr_hold_q
  ) && wr_hold_q |=> !rd_active)
  else $error("read side active three edges into a write side handshake");

  assert property (@(posedge wr_clk) $past(
      rd_hold_q, 2
  ) && $past(
      rd_hold_q
  ) && rd_hold_q |=> !wr_active)
  else $error("write side active three edges into a read side handshake");

  // WORD ORDER
  // Every pushed word gets a running tag, kept here beside the storage. The clear of the
  // pointers may drop words, so the first word popped after the read side's clear must be
  // the first one pushed after the write side's clear, and each later one the next tag.
  localparam int unsigned TAG_W = PTR_W + 1;

  typedef logic [TAG_W-1:0] tag_t;

  tag_t tag_q[DEPTH];
  tag_t wr_tag_q;
  tag_t floor_q;
  tag_t rd_expect_q;
  logic rd_resync_q;
  logic wr_push;
  logic rd_take;
  tag_t rd_tag;
  tag_t rd_expect;

  assign wr_push = wr_valid && wr_ready && !wr_full;
  assign rd_take = rd_pop && rd_valid;
  assign rd_tag = tag_q[rd_bin_q[ADDR_W-1:0]];
  assign rd_expect = rd_resync_q ? floor_q : rd_expect_q;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_tag_q <= '0;
    end else if (wr_push) begin
      wr_tag_q <= wr_tag_q + 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      tag_q[wr_bin_q[ADDR_W-1:0]] <= wr_tag_q;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      floor_q <= wr_tag_q;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n || rd_clear) begin
      rd_resync_q <= 1'b1;
    end else if (rd_take) begin
      rd_resync_q <= 1'b0;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_take) begin
      rd_expect_q <= rd_tag + 1'b1;
    end
  end

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_take |-> rd_tag == rd_expect)
  else $error("word popped out of order, lost, repeated or stale");

  // HANDSHAKE COVERAGE
  cover property (@(posedge rd_clk) $rose(rd_ready));
  cover property (@(posedge wr_clk) $rose(wr_ready));
  cover property (@(posedge wr_clk) wr_full);
  cover property (@(posedge wr_clk) $fell(wr_rst_n) && wr_hold_q);
  cover property (@(posedge rd_clk) $fell(rd_rst_n) && rd_hold_q);

endmodule

bind kt_async_fifo kt_async_fifo_chk #(
    .DEPTH(DEPTH)
) async_fifo_chk (
    .wr_clk(wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(wr_valid),
    .wr_full(wr_full),
    .wr_ready(wr_ready),
    .wr_active(wr_active),
    .wr_clear(wr_clear),
    .wr_hold_q(wr_hold_q),
    .wr_bin_q(wr_bin_q),
    .wr_gray_q(wr_gray_q),
    .wr_sees_rd_gray(wr_sees_rd_gray),
    .rd_clk(rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_pop(rd_pop),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_active(rd_active),
    .rd_clear(rd_clear),
    .rd_hold_q(rd_hold_q),
    .rd_bin_q(rd_bin_q),
    .rd_gray_q(rd_gray_q),
    .rd_sees_wr_gray(rd_sees_wr_gray)
);

// Checks of the runt filter: no overflow, and no frame under 60 stored octets passes.
module kt_rx_mm_runt_filter_chk
  import kt_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic [4:0]         count,
    input logic               fate_push,
    input logic               fate_pop,
    input logic [4:0]         fate_count,
    input logic               out_valid,
    input logic               out_sof,
    input logic               out_eof,
    input logic [BYTES_W-1:0] out_bytes
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned MIN_STORED_OCTETS = 60;

  logic [LEN_W-1:0] octets_q;
  logic [LEN_W-1:0] octets;

  assign octets = (out_sof ? '0 : octets_q) + LEN_W'(out_bytes);

  always_ff @(posedge clk) begin
    if (!rst_n) octets_q <= '0;
    else if (out_valid) octets_q <= octets;
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < 5'(DEPTH))
  else $error("runt filter word FIFO overflow");

  a_no_fate_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fate_push && !fate_pop |-> fate_count < 5'(DEPTH))
  else $error("runt filter fate FIFO overflow");

  a_no_runt_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_eof |-> octets >= LEN_W'(MIN_STORED_OCTETS))
  else $error("a frame of fewer than 60 stored octets passed the runt filter");

endmodule

bind kt_rx_mm_runt_filter kt_rx_mm_runt_filter_chk u_runt_filter_chk (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .push      (push),
    .pop       (pop),
    .count     (count_q),
    .fate_push (fate_push),
    .fate_pop  (fate_pop),
    .fate_count(fate_count_q),
    .out_valid (frame_out.valid),
    .out_sof   (frame_out.sof),
    .out_eof   (frame_out.eof),
    .out_bytes (frame_out.bytes)
);

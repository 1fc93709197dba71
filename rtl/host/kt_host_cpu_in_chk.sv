// Assertions on the AXI4-Stream from the CPU and the CPU injection context.
module kt_host_cpu_in_chk
  import kt_pkg::*;
(
    input logic                     core_clk,
    input logic                     core_rst_n,
    input logic                     bm_init_done,
    input logic                     s_axis_cpu_tready,
    input logic                     inject_valid,
    input logic                     inject_sof,
    input logic                     inject_eof,
    input logic       [BYTES_W-1:0] inject_bytes,
    input rx_status_e               inject_status
);

  localparam int unsigned PADDED_OCTETS = MIN_FRAME_OCTETS - 4;
  localparam int unsigned COUNT_W = LEN_W + 1;
  localparam int unsigned START_GAP = 4 * MAX_PORTS + 6;  // guaranteed start spacing, cycles
  localparam int unsigned SINCE_W = $clog2(START_GAP + 1);

  logic               open_q;
  logic [COUNT_W-1:0] octets_q;
  logic [COUNT_W-1:0] octets;

  assign octets = (inject_sof ? '0 : octets_q) + COUNT_W'(inject_bytes);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      open_q   <= 1'b0;
      octets_q <= '0;
    end else if (inject_valid) begin
      open_q   <= !inject_eof;
      octets_q <= octets;
    end
  end

  // START SPACING
  // Cycles since the last of the first three words of a frame, saturated at the gap.
  logic [        1:0] words_q;
  logic [SINCE_W-1:0] since_q;
  logic               header_word;

  assign header_word = inject_valid && (inject_sof || words_q != 2'd3);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      words_q <= '0;
      since_q <= SINCE_W'(START_GAP);
    end else begin
      if (header_word) begin
        words_q <= inject_sof ? 2'd1 : words_q + 2'd1;
      end
      if (header_word) begin
        since_q <= SINCE_W'(1);
      end else if (since_q != SINCE_W'(START_GAP)) begin
        since_q <= since_q + SINCE_W'(1);
      end
    end
  end

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      inject_valid && inject_sof |-> since_q >= SINCE_W'(START_GAP))
  else $error("CPU frame started within %0d cycles of the header of the frame before", START_GAP);

  // HANDSHAKE
  assert property (@(posedge core_clk) !(core_rst_n && bm_init_done) |-> !s_axis_cpu_tready)
  else $error("stream from the CPU ready in reset or before initialization");

  // FRAMING
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      inject_valid |-> inject_sof == !open_q)
  else $error("injected word out of frame order");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      inject_valid && !inject_eof |-> inject_bytes == BYTES_W'(WORD_BYTES))
  else $error("injected word before the end is not full");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      inject_valid && inject_eof |-> inject_bytes <= BYTES_W'(WORD_BYTES))
  else $error("injected last word carries more than a word");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      inject_valid && inject_eof && inject_bytes == '0 |-> inject_status != RX_GOOD)
  else $error("good frame ends on an empty word");

  // A good frame is padded to the minimum and never longer than the maximum.
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      inject_valid && inject_eof && inject_status == RX_GOOD |->
          octets >= COUNT_W'(PADDED_OCTETS) && octets <= COUNT_W'(MAX_STORED_OCTETS))
  else $error("good injected frame outside the padded minimum and the maximum");

endmodule

bind kt_host_cpu_in kt_host_cpu_in_chk u_chk (
    .core_clk         (core_clk),
    .core_rst_n       (core_rst_n),
    .bm_init_done     (bm_init_done),
    .s_axis_cpu_tready(s_axis_cpu_tready),
    .inject_valid     (inject_valid),
    .inject_sof       (inject_sof),
    .inject_eof       (inject_eof),
    .inject_bytes     (inject_bytes),
    .inject_status    (inject_status)
);

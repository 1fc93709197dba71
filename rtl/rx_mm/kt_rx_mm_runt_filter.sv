// Holds each received frame until it has 64 octets or has ended, and drops it if it ended short.
module kt_rx_mm_runt_filter
  import kt_pkg::*;
(
    input logic              core_clk,
    input logic              core_rst_n,
          kt_frame_if.snk    frame_in,
          kt_frame_if.src    frame_out
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned OCTETS_W = 7;
  localparam int unsigned MIN_STORED_OCTETS = 60;
  localparam int unsigned RELEASE_OCTETS = 64;

  typedef struct packed {
    logic               sof;
    logic               eof;
    logic [WORD_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;
    rx_status_e         status;
    logic [WORD_W-1:0]  meta;
  } entry_t;

  // WORD FIFO
  entry_t                   entries  [DEPTH];
  logic   [    INDEX_W-1:0] write_index_q;
  logic   [    INDEX_W-1:0] read_index_q;
  logic   [    COUNT_W-1:0] count_q;
  logic                     push;
  logic                     pop;
  entry_t                   head;

  assign push = frame_in.valid;
  assign head = entries[read_index_q];

  always_ff @(posedge core_clk) begin
    if (push) begin
      entries[write_index_q] <= '{
          sof: frame_in.sof,
          eof: frame_in.eof,
          data: frame_in.data,
          bytes: frame_in.bytes,
          status: frame_in.status,
          meta: frame_in.meta
      };
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
    end else if (push || pop) begin
      if (push) write_index_q <= write_index_q + 1'b1;
      if (pop) read_index_q <= read_index_q + 1'b1;
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // FATE OF THE NEWEST FRAME
  // A frame's fate is known once 64 octets have come in or it has ended. Fates are decided
  // in frame order, because a frame ends before the next one starts.
  logic [OCTETS_W-1:0] tail_octets_q;
  logic                tail_decided_q;
  logic [OCTETS_W-1:0] tail_octets;
  logic                fate_push;
  logic                fate_keep;

  assign tail_octets = (frame_in.sof ? '0 : tail_octets_q) + OCTETS_W'(frame_in.bytes);
  assign fate_push   = push && (frame_in.sof || !tail_decided_q) &&
      (frame_in.eof || (tail_octets >= OCTETS_W'(RELEASE_OCTETS)));
  assign fate_keep   = tail_octets >= OCTETS_W'(MIN_STORED_OCTETS);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      tail_octets_q  <= '0;
      tail_decided_q <= 1'b0;
    end else if (push) begin
      tail_octets_q  <= (tail_octets >= OCTETS_W'(RELEASE_OCTETS)) ?
          OCTETS_W'(RELEASE_OCTETS) : tail_octets;
      tail_decided_q <= (frame_in.sof || !tail_decided_q) ? fate_push : 1'b1;
    end
  end

  // FATE FIFO
  logic [DEPTH-1:0]   fates_q;
  logic [INDEX_W-1:0] fate_write_q;
  logic [INDEX_W-1:0] fate_read_q;
  logic [COUNT_W-1:0] fate_count_q;
  logic               fate_pop;

  always_ff @(posedge core_clk) begin
    if (fate_push) fates_q[fate_write_q] <= fate_keep;
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      fate_write_q <= '0;
      fate_read_q  <= '0;
      fate_count_q <= '0;
    end else if (fate_push || fate_pop) begin
      if (fate_push) fate_write_q <= fate_write_q + 1'b1;
      if (fate_pop) fate_read_q <= fate_read_q + 1'b1;
      fate_count_q <= fate_count_q + COUNT_W'(fate_push) - COUNT_W'(fate_pop);
    end
  end

  // HEAD FRAME
  // A word leaves once the fate of its frame is known. The fate is retired with the frame's
  // last word.
  logic head_ready;
  logic head_keep;

  assign head_ready = (count_q != '0) && (fate_count_q != '0);
  assign head_keep  = fates_q[fate_read_q];
  assign pop        = head_ready;
  assign fate_pop   = head_ready && head.eof;

  // OUTPUT REGISTER
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      frame_out.valid <= 1'b0;
    end else if (frame_out.valid || (pop && head_keep)) begin
      frame_out.valid <= pop && head_keep;
    end
  end

  always_ff @(posedge core_clk) begin
    if (pop && head_keep) begin
      frame_out.sof    <= head.sof;
      frame_out.eof    <= head.eof;
      frame_out.data   <= head.data;
      frame_out.bytes  <= head.bytes;
      frame_out.status <= head.status;
      frame_out.meta   <= head.meta;
    end
  end

endmodule

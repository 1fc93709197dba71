// Checker of cell ownership and of the stream protocol at the egress half's ports.
module kt_bm_eg_cells_chk #(
    parameter int unsigned NUM_CELLS   = 16384,
    parameter int unsigned NUM_STREAMS = 13
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         init_done,
    input logic                         append_valid,
    input logic [$clog2(NUM_CELLS)-1:0] append_head_cell,
    input logic                         rd_valid,
    input logic                         rd_data_en,
    input logic [$clog2(NUM_CELLS)-1:0] rd_cell,
    input logic                         link_valid,
    input logic [$clog2(NUM_CELLS)-1:0] rd_next,
    input logic                         free_valid,
    input logic [$clog2(NUM_CELLS)-1:0] free_cell,
    input logic [      NUM_STREAMS-1:0] out_valid,
    input logic [      NUM_STREAMS-1:0] out_abort,
    input logic                         out_first,
    input logic                         out_last,
    input logic [      NUM_STREAMS-1:0] credit
);

  localparam int unsigned CREDIT_W = 4;

  // CELL OWNERSHIP
  // A cell is held by the readers from its append as a head cell, or from the link read that
  // names it, until it is freed.
  bit held[NUM_CELLS];
  logic read_held;
  logic free_held;

  assign read_held = held[rd_cell];
  assign free_held = held[free_cell];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_CELLS; index++) held[index] <= 1'b0;
    end else begin
      if (free_valid) held[free_cell] <= 1'b0;
      if (append_valid) held[append_head_cell] <= 1'b1;
      if (link_valid) held[rd_next] <= 1'b1;
    end
  end

  a_no_read_of_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> read_held)
  else $error("read of cell %0d, which no frame holds", rd_cell);

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_held)
  else $error("cell %0d freed twice", free_cell);

  a_no_read_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !rd_valid && !append_valid);

  a_data_en_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_en |-> rd_valid);

  // STREAM PROTOCOL
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    logic [CREDIT_W-1:0] used_q;
    logic                in_frame_q;
    logic                cell_sent;

    assign cell_sent = out_valid[stream] && !out_abort[stream];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        used_q     <= '0;
        in_frame_q <= 1'b0;
      end else begin
        used_q <= used_q + CREDIT_W'(cell_sent) - CREDIT_W'(credit[stream]);
        if (out_valid[stream] && out_abort[stream]) begin
          in_frame_q <= 1'b0;
        end else if (cell_sent) begin
          in_frame_q <= !out_last;
        end
      end
    end

    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        used_q <= CREDIT_W'(kt_pkg::TX_CELL_CREDITS))
    else $error("stream %0d holds more cells than credits", stream);

    a_credit_return :
    assert property (@(posedge clk) disable iff (!rst_n) credit[stream] |-> (used_q != '0))
    else $error("stream %0d returned a credit for no cell", stream);

    a_first_at_start :
    assert property (@(posedge clk) disable iff (!rst_n) cell_sent |-> (out_first == !in_frame_q))
    else $error("stream %0d cell breaks the first/last sequence", stream);
  end

endmodule

bind kt_bm_egress kt_bm_eg_cells_chk #(
    .NUM_CELLS  (NUM_CELLS),
    .NUM_STREAMS(NUM_STREAMS)
) u_cells_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .append_valid    (append_valid),
    .append_head_cell(append_head_cell),
    .rd_valid        (rd_valid),
    .rd_data_en      (rd_data_en),
    .rd_cell         (rd_cell),
    .link_valid      (p3_valid_q && !p3_q.last),
    .rd_next         (rd_next),
    .free_valid      (free_valid),
    .free_cell       (free_cell),
    .out_valid       (out_valid_q),
    .out_abort       (out_abort_q),
    .out_first       (out_first_q),
    .out_last        (out_last_q),
    .credit          (reader_credit)
);

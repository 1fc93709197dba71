// Checker of the reference counts: no count past the fan-out, no read while clearing.
module kt_bm_eg_refcount_chk #(
    parameter int unsigned NUM_CELLS = 16384
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ready,
    input logic                         read_valid,
    input logic [$clog2(NUM_CELLS)-1:0] read_cell,
    input logic [                  3:0] read_fanout,
    input logic                         free_valid,
    input logic [$clog2(NUM_CELLS)-1:0] free_cell,
    input logic                         counting,
    input logic [                  3:0] old_count,
    input logic [                  3:0] new_count,
    input logic [                  3:0] fanout
);

  a_no_read_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> ready);

  a_fanout_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (read_fanout >= 4'd1) && (read_fanout <= 4'd9));

  a_count_within_fanout :
  assert property (@(posedge clk) disable iff (!rst_n) counting |-> (new_count <= fanout))
  else $error("cell read more often than its fan-out");

  // CELL MODEL
  // Every read of a cell carries its frame's fan-out, and the read that completes the
  // fan-out must free the cell two cycles later, exactly once.
  int unsigned                         reads        [NUM_CELLS];
  logic        [                  3:0] owner_fanout [NUM_CELLS];
  logic        [        NUM_CELLS-1:0] retiring;
  logic                                last_read;
  logic                                same_fanout;
  logic                                cell_open;
  logic        [                  1:0] expect_q;
  logic        [$clog2(NUM_CELLS)-1:0] expect_cell_q[        2];

  always_comb begin
    last_read   = read_valid && (reads[read_cell] + 1 == int'(read_fanout));
    same_fanout = (reads[read_cell] == 0) || (owner_fanout[read_cell] == read_fanout);
    cell_open   = !retiring[read_cell];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_q <= '0;
      retiring <= '0;
      for (int index = 0; index < NUM_CELLS; index++) reads[index] <= 0;
    end else begin
      if (read_valid) begin
        owner_fanout[read_cell] <= read_fanout;
        reads[read_cell]        <= last_read ? 0 : reads[read_cell] + 1;
      end
      if (free_valid) retiring[free_cell] <= 1'b0;
      if (last_read) retiring[read_cell] <= 1'b1;
      expect_q <= {expect_q[0], last_read};
    end
    expect_cell_q[0] <= read_cell;
    expect_cell_q[1] <= expect_cell_q[0];
  end

  // Only counted reads reach this unit, so the count a read finds is the number of reads of
  // its cell since the cell's last free.
  logic [3:0] stage_reads_q;

  always @(posedge clk) begin
    stage_reads_q <= 4'(reads[read_cell]);
  end

  a_count_is_reads :
  assert property (@(posedge clk) disable iff (!rst_n) counting |-> (old_count == stage_reads_q))
  else $error("count %0d found with %0d reads before", old_count, stage_reads_q);

  a_read_same_fanout :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> same_fanout)
  else
    $error(
        "cell %0d read with fan-out %0d and %0d", read_cell, owner_fanout[read_cell], read_fanout
    );

  a_no_read_retiring :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> cell_open)
  else $error("cell %0d read between its last read and its free", read_cell);

  a_free_on_last_read :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == expect_q[1])
  else $error("free %0s two cycles after a last read", free_valid ? "without" : "missing");

  a_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> (free_cell == expect_cell_q[1]) && retiring[free_cell])
  else $error("cell %0d freed, expected cell %0d", free_cell, expect_cell_q[1]);

endmodule

bind kt_bm_eg_refcount kt_bm_eg_refcount_chk #(
    .NUM_CELLS(NUM_CELLS)
) u_refcount_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ready      (ready),
    .read_valid (read_valid),
    .read_cell  (read_cell),
    .read_fanout(read_fanout),
    .free_valid (free_valid),
    .free_cell  (free_cell),
    .counting   (stage_valid_q && stage_shared_q),
    .old_count  (old_count),
    .new_count  (new_count),
    .fanout     (stage_fanout_q)
);

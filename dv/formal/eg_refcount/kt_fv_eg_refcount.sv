// Formal harness of the multicast reference counts, with a per-cell model of readers and frees.
module kt_fv_eg_refcount #(
    parameter int unsigned NUM_CELLS  = 4,
    parameter int unsigned MAX_FANOUT = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         read_request,
    input logic [$clog2(NUM_CELLS)-1:0] read_cell,
    input logic [                  3:0] read_fanout
);

  localparam int unsigned CELL_ID_W = $clog2(NUM_CELLS);

  typedef logic [3:0] count_t;
  typedef logic [CELL_ID_W-1:0] cell_t;

  logic  read_valid;
  logic  free_valid;
  cell_t free_cell;
  logic  ready;

  kt_bm_eg_refcount #(
      .NUM_CELLS(NUM_CELLS)
  ) u_refcount (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_valid (read_valid),
      .read_cell  (read_cell),
      .read_fanout(read_fanout),
      .free_valid (free_valid),
      .free_cell  (free_cell),
      .ready      (ready)
  );

  // CELL MODEL
  // A cell belongs to one frame from its first read until it is freed. Every reader of the
  // frame reads it once with the frame's fan-out, and the cell is not read again until freed.
  count_t fanout_q[NUM_CELLS];
  count_t reads_q[NUM_CELLS];
  logic [NUM_CELLS-1:0] retiring_q;
  logic last_read;
  logic expect1_q;
  cell_t expect1_cell_q;
  logic expect2_q;
  cell_t expect2_cell_q;

  assign read_valid = read_request && ready;
  assign last_read  = read_valid && (reads_q[read_cell] + 1'b1 == read_fanout);

  always_comb begin
    if (rst_n && read_request) begin
      assume final ((read_fanout != '0) && (read_fanout <= count_t'(MAX_FANOUT)));
      assume final (!retiring_q[read_cell]);
      if (reads_q[read_cell] != '0) begin
        assume final (read_fanout == fanout_q[read_cell]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retiring_q <= '0;
      expect1_q  <= 1'b0;
      expect2_q  <= 1'b0;
      for (int index = 0; index < NUM_CELLS; index++) begin
        reads_q[index] <= '0;
      end
    end else begin
      if (read_valid) begin
        fanout_q[read_cell] <= read_fanout;
        reads_q[read_cell]  <= last_read ? '0 : reads_q[read_cell] + 1'b1;
      end
      if (last_read) begin
        retiring_q[read_cell] <= 1'b1;
      end
      if (free_valid) begin
        retiring_q[free_cell] <= 1'b0;
      end
      expect1_q      <= last_read;
      expect1_cell_q <= read_cell;
      expect2_q      <= expect1_q;
      expect2_cell_q <= expect1_cell_q;
    end
  end

  // ENVIRONMENT
  // The harness alone relies on an initial value, to place reset in the first cycle. The
  // simulator holds reset over two edges, because a concurrent assertion is disabled by the
  // present reset value but samples the values from before the edge.
  /* verilator lint_off PROCASSINIT */  // formal harness, the initial value is the start state
`ifdef KT_FV_SIM
  logic [1:0] start_q = 2'b11;
`else
  logic [1:0] start_q = 2'b01;
`endif
  /* verilator lint_on PROCASSINIT */
  logic first_q;

  assign first_q = start_q[0];

  always_ff @(posedge clk) begin
    start_q <= start_q >> 1;
  end

  always_comb begin
    if (first_q) begin
      assume final (!rst_n);
    end else begin
      assume final (rst_n);
    end
  end

  // PROPERTIES
  // Exactly one free per frame, two cycles after its last read, and never another.
  always_comb begin
    if (!first_q) begin
      assert final (free_valid == expect2_q);
      if (free_valid) begin
        assert final (free_cell == expect2_cell_q);
        assert final (retiring_q[free_cell]);
      end
    end
  end

`ifdef KT_FV_SIM
  // SIMULATION TWINS
  // The properties above as concurrent assertions, which the simulator runs.
  a_free_when_expected :
  assert property (@(posedge clk) disable iff (first_q) free_valid == expect2_q);

  a_free_cell :
  assert property (@(posedge clk) disable iff (first_q)
      free_valid |-> free_cell == expect2_cell_q && retiring_q[free_cell]);
`endif

  // COVERAGE
  always_ff @(posedge clk) begin
    if (!first_q) begin
      cover (read_valid && u_refcount.stage_valid_q && (u_refcount.stage_cell_q == read_cell) &&
             (read_fanout == count_t'(MAX_FANOUT)));
      cover (free_valid && (fanout_q[free_cell] == count_t'(MAX_FANOUT)));
    end
  end

endmodule

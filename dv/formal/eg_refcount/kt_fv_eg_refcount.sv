// Formal harness of the multicast reference counts, with a per-cell model of readers and frees.
module kt_fv_eg_refcount #(
    parameter int unsigned NUM_CELLS  = 4,
    parameter int unsigned MAX_FANOUT = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         read_request,
    input logic [$clog2(NUM_CELLS)-1:0] read_cell,
    input logic [                  3:0] read_fanout,
    input logic [                  1:0] read_kind
);

  localparam int unsigned CELL_ID_W = $clog2(NUM_CELLS);

  typedef logic [3:0] count_t;
  typedef logic [CELL_ID_W-1:0] cell_t;

  // Kinds of read as the egress pipeline issues them. A tentative read belongs to a frame
  // that its sink has not started yet and may still refuse, so it never reaches the counts.
  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_COUNT_ONLY = 2'd1;
  localparam logic [1:0] KIND_TENTATIVE = 2'd2;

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
  // frame counts it once with the frame's fan-out, by a data read or, for a cell it read
  // while its frame was tentative, by a count-only read. The cell is not read again until
  // freed. Tentative reads come at any time before the last counted read and count nothing.
  count_t fanout_q[NUM_CELLS];
  count_t reads_q[NUM_CELLS];
  logic [NUM_CELLS-1:0] retiring_q;
  logic last_read;
  logic expect1_q;
  cell_t expect1_cell_q;
  logic expect2_q;
  cell_t expect2_cell_q;

  logic tentative_read;

  assign read_valid = read_request && ready && (read_kind != KIND_TENTATIVE);
  assign tentative_read = read_request && ready && (read_kind == KIND_TENTATIVE);
  assign last_read = read_valid && (reads_q[read_cell] + 1'b1 == read_fanout);

  always_comb begin
    if (rst_n && read_request) begin
      assume final ((read_fanout != '0) && (read_fanout <= count_t'(MAX_FANOUT)));
      assume final (!retiring_q[read_cell]);
      assume final (read_kind != 2'd3);
      if (reads_q[read_cell] != '0) begin
        assume final (read_fanout == fanout_q[read_cell]);
      end
      // a unicast held cell is freed by the reader, not counted
      if (read_kind == KIND_COUNT_ONLY) begin
        assume final (read_fanout != count_t'(1));
      end
    end
  end

  // The count that a counted read must find is the number of counted reads before it.
  logic   stage_q;
  count_t stage_reads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= read_valid && (read_fanout != count_t'(1));
    end
    stage_reads_q <= reads_q[read_cell];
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

  // A cell read while tentative, for the cover of its later free.
  logic [NUM_CELLS-1:0] seen_tentative_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_tentative_q <= '0;
    end else begin
      if (tentative_read && (reads_q[read_cell] != '0)) begin
        seen_tentative_q[read_cell] <= 1'b1;
      end
      if (free_valid) begin
        seen_tentative_q[free_cell] <= 1'b0;
      end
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
      if (stage_q) begin
        assert final (u_refcount.old_count == stage_reads_q);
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

  a_count_is_reads :
  assert property (@(posedge clk) disable iff (first_q)
      stage_q |-> u_refcount.old_count == stage_reads_q);
`endif

  // COVERAGE
  always_ff @(posedge clk) begin
    if (!first_q) begin
      cover (read_valid && u_refcount.stage_valid_q && (u_refcount.stage_cell_q == read_cell) &&
             (read_fanout == count_t'(MAX_FANOUT)));
      cover (free_valid && (fanout_q[free_cell] == count_t'(MAX_FANOUT)));
      cover (read_valid && (read_kind == KIND_COUNT_ONLY) && last_read);
      cover (free_valid && seen_tentative_q[free_cell] && (fanout_q[free_cell] != count_t'(1)));
    end
  end

endmodule

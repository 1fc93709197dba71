// Seeded random driver of the reference count harness, for the simulator.
module kt_fv_eg_refcount_sim;

  localparam int unsigned NUM_CELLS = 4;
  localparam int unsigned MAX_FANOUT = 3;

  logic                         clk;
  logic                         rst_n;
  logic                         read_request;
  logic [$clog2(NUM_CELLS)-1:0] read_cell;
  logic [                  3:0] read_fanout;
  logic [                  1:0] read_kind;

  kt_fv_eg_refcount #(
      .NUM_CELLS (NUM_CELLS),
      .MAX_FANOUT(MAX_FANOUT)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_request(read_request),
      .read_cell   (read_cell),
      .read_fanout (read_fanout),
      .read_kind   (read_kind)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Every draw is made in one process, so the seed alone fixes the run. The draws change with
  // the clock edge, and the read is made legal from the harness's own cell model at every
  // moment: a cell between its last read and its free is not read, and a cell already read
  // keeps its fan-out. A count-only read is made a data read for a cell of fan-out 1.
  logic                         draw_request;
  logic [$clog2(NUM_CELLS)-1:0] draw_cell;
  logic [                  3:0] draw_fanout;
  logic [                  1:0] draw_kind;

  assign read_cell = draw_cell;
  assign read_request = draw_request && !u_harness.retiring_q[draw_cell];
  assign read_fanout  = (u_harness.reads_q[draw_cell] != '0) ? u_harness.fanout_q[draw_cell] :
      draw_fanout;
  assign read_kind = ((draw_kind == 2'd1) && (read_fanout == 4'd1)) ? 2'd0 : draw_kind;

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned read_percent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    rst_n        = 1'b0;
    draw_request = 1'b0;
    draw_cell    = '0;
    draw_fanout  = 4'd1;
    draw_kind    = 2'd0;
    read_percent = 50;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 256 == 0) begin
        read_percent = $urandom_range(100, 20);
      end
      rst_n        <= cycle >= 1;
      draw_request <= $urandom_range(99, 0) < read_percent;
      draw_cell    <= $clog2(NUM_CELLS)'($urandom);
      draw_fanout  <= 4'($urandom_range(MAX_FANOUT, 1));
      draw_kind    <= 2'($urandom_range(2, 0));
    end
    $display("TEST PASSED seed %0d, %0d cycles", seed, cycles);
    $finish;
  end

endmodule

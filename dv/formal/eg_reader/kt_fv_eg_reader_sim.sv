// Seeded random driver of the stream reader harness, for the simulator.
module kt_fv_eg_reader_sim;

  localparam int unsigned CELL_ID_W = 2;

  logic                            clk;
  logic                            rst_n;
  logic                            load_request;
  logic            [CELL_ID_W-1:0] load_cell;
  logic            [          8:0] load_octets;
  logic            [          3:0] load_fanout;
  kt_pkg::tclass_t                 load_queue_class;
  logic                            start_request;
  logic                            refuse_request;
  logic                            grant_request;
  logic                            free_grant_request;
  logic                            pop_grant_request;
  logic                            credit_request;
  logic                            port_down;
  logic            [CELL_ID_W-1:0] link_cell;

  kt_fv_eg_reader #(
      .CELL_ID_W(CELL_ID_W)
  ) u_harness (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_request      (load_request),
      .load_cell         (load_cell),
      .load_octets       (load_octets),
      .load_fanout       (load_fanout),
      .load_queue_class  (load_queue_class),
      .start_request     (start_request),
      .refuse_request    (refuse_request),
      .grant_request     (grant_request),
      .free_grant_request(free_grant_request),
      .pop_grant_request (pop_grant_request),
      .credit_request    (credit_request),
      .port_down         (port_down),
      .link_cell         (link_cell)
  );

  // OUTCOMES
  int unsigned pops;
  int unsigned refusals;
  int unsigned releases;
  int unsigned link_drops;

  always @(posedge clk) begin
    if (!rst_n) begin
      pops       <= 0;
      refusals   <= 0;
      releases   <= 0;
      link_drops <= 0;
    end else begin
      pops       <= pops + int'(u_harness.pop_grant);
      refusals   <= refusals + int'(u_harness.refused);
      releases   <= releases + int'(u_harness.released);
      link_drops <= link_drops + int'(u_harness.link_drop);
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Every draw is made in this one process, so the seed alone fixes the run. The harness
  // keeps the input rules, so the draws are free. The rates change every 256 cycles, so
  // the sink runs from starting every frame at once to refusing most of them late. The link
  // drops about once in 500 cycles, for 2 to 200 cycles.
  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned decide_percent;
    int unsigned refuse_percent;
    int unsigned grant_percent;
    int unsigned credit_percent;
    int unsigned down_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    rst_n              = 1'b0;
    load_request       = 1'b0;
    load_cell          = '0;
    load_octets        = '0;
    load_fanout        = '0;
    load_queue_class   = '0;
    start_request      = 1'b0;
    refuse_request     = 1'b0;
    grant_request      = 1'b0;
    free_grant_request = 1'b0;
    pop_grant_request  = 1'b0;
    credit_request     = 1'b0;
    link_cell          = '0;
    port_down          = 1'b0;
    down_cycles        = 0;
    decide_percent     = 50;
    refuse_percent     = 30;
    grant_percent      = 50;
    credit_percent     = 50;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 256 == 0) begin
        decide_percent = $urandom_range(100, 5);
        refuse_percent = $urandom_range(80, 0);
        grant_percent  = $urandom_range(100, 20);
        credit_percent = $urandom_range(100, 10);
      end
      rst_n              <= cycle >= 1;
      load_request       <= $urandom_range(99, 0) < 70;
      load_cell          <= CELL_ID_W'($urandom);
      load_octets        <= 9'($urandom_range(256, 1));
      load_fanout        <= 4'($urandom_range(3, 1));
      load_queue_class   <= 3'($urandom);
      start_request      <= $urandom_range(99, 0) < decide_percent;
      refuse_request     <= $urandom_range(99, 0) < refuse_percent;
      grant_request      <= $urandom_range(99, 0) < grant_percent;
      free_grant_request <= $urandom_range(99, 0) < grant_percent;
      pop_grant_request  <= $urandom_range(99, 0) < 60;
      credit_request     <= $urandom_range(99, 0) < credit_percent;
      link_cell          <= CELL_ID_W'($urandom);
      if (down_cycles != 0) begin
        down_cycles = down_cycles - 1;
      end else if ($urandom_range(499, 0) == 0) begin
        down_cycles = $urandom_range(200, 2);
      end
      port_down <= down_cycles != 0;
    end
    $display("%0d pops, %0d refusals, %0d held cells released, %0d link drops", pops, refusals,
             releases, link_drops);
    $display("TEST PASSED seed %0d, %0d cycles", seed, cycles);
    $finish;
  end

endmodule

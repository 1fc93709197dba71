// Seeded random driver of the descriptor queue harness, for the simulator.
module kt_fv_eg_queues_sim;

  logic clk;
  logic rst_n;
  logic append_request;
  logic append_pick;
  logic deq_request;
  logic deq_pick;

  kt_fv_eg_queues u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .append_request(append_request),
      .append_pick   (append_pick),
      .deq_request   (deq_request),
      .deq_pick      (deq_pick)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Every draw is made in this one process, so the seed alone fixes the run. The rates
  // change every 256 cycles, so the pool runs both full and empty.
  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned append_percent;
    int unsigned deq_percent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    rst_n          = 1'b0;
    append_request = 1'b0;
    append_pick    = 1'b0;
    deq_request    = 1'b0;
    deq_pick       = 1'b0;
    append_percent = 50;
    deq_percent    = 50;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 256 == 0) begin
        append_percent = $urandom_range(90, 10);
        deq_percent    = $urandom_range(90, 10);
      end
      rst_n          <= cycle >= 1;
      append_request <= $urandom_range(99, 0) < append_percent;
      append_pick    <= 1'($urandom);
      deq_request    <= $urandom_range(99, 0) < deq_percent;
      deq_pick       <= 1'($urandom);
    end
    $display("TEST PASSED seed %0d, %0d cycles", seed, cycles);
    $finish;
  end

endmodule

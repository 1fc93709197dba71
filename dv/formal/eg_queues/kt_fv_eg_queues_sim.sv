// Seeded random driver of the descriptor queue harness, for the simulator.
module kt_fv_eg_queues_sim;

  logic clk;
  logic rst_n;
  logic append_request;
  logic append_pick;
  logic pick_request;
  logic pick_pick;
  logic refuse_request;
  logic refuse_pick;
  logic deq_request;
  logic deq_pick;

  kt_fv_eg_queues u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .append_request(append_request),
      .append_pick   (append_pick),
      .pick_request  (pick_request),
      .pick_pick     (pick_pick),
      .refuse_request(refuse_request),
      .refuse_pick   (refuse_pick),
      .deq_request   (deq_request),
      .deq_pick      (deq_pick)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Every draw is made in this one process, so the seed alone fixes the run. The rates
  // change every 256 cycles, so the pool runs both full and empty and refusals come both
  // rarely and in runs.
  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned append_percent;
    int unsigned pick_percent;
    int unsigned refuse_percent;
    int unsigned deq_percent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    rst_n          = 1'b0;
    append_request = 1'b0;
    append_pick    = 1'b0;
    pick_request   = 1'b0;
    pick_pick      = 1'b0;
    refuse_request = 1'b0;
    refuse_pick    = 1'b0;
    deq_request    = 1'b0;
    deq_pick       = 1'b0;
    append_percent = 50;
    pick_percent   = 50;
    refuse_percent = 20;
    deq_percent    = 50;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 256 == 0) begin
        append_percent = $urandom_range(90, 10);
        pick_percent   = $urandom_range(90, 10);
        refuse_percent = $urandom_range(60, 0);
        deq_percent    = $urandom_range(90, 10);
      end
      rst_n          <= cycle >= 1;
      append_request <= $urandom_range(99, 0) < append_percent;
      append_pick    <= 1'($urandom);
      pick_request   <= $urandom_range(99, 0) < pick_percent;
      pick_pick      <= 1'($urandom);
      refuse_request <= $urandom_range(99, 0) < refuse_percent;
      refuse_pick    <= 1'($urandom);
      deq_request    <= $urandom_range(99, 0) < deq_percent;
      deq_pick       <= 1'($urandom);
    end
    $display("TEST PASSED seed %0d, %0d cycles", seed, cycles);
    $finish;
  end

endmodule

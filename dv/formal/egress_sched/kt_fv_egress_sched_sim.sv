// Seeded random driver of the egress scheduler harness, for the simulator.
module kt_fv_egress_sched_sim;

  import kt_pkg::*;

  logic       clk;
  logic       rst_n;
  logic [1:0] nonempty_request;
  logic [2:0] want_request;
  logic [2:0] done_request;
  logic [2:0] start_request;
  logic [2:0] refuse_request;

  kt_fv_egress_sched u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .nonempty_request(nonempty_request),
      .want_request    (want_request),
      .done_request    (done_request),
      .start_request   (start_request),
      .refuse_request  (refuse_request)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MARKING
  // The proof cuts the marking free at every cycle. The simulation forces it instead, and
  // changes it in about one cycle in eight.
  logic [NUM_CLASSES-1:0] preemptable;

  initial begin
    force u_harness.u_sched.preemptable = preemptable;
  end

  // STIMULUS
  // Every draw is made in this one process, so the seed alone fixes the run. The proof takes
  // queue and want bits free at every cycle, and the simulation keeps the stricter rules of
  // the buffer manager and the transmit side, which the bound checker asserts: a queue reads
  // empty and a stream stops wanting only after a dequeue of its own.
  // The dequeue seen here is the one of the cycle that ends at this edge.
  function automatic logic dequeued(input int queue);
    return u_harness.sched.deq_valid && (int'(u_harness.sched.deq_queue) == queue);
  endfunction

  function automatic logic served(input int stream);
    return u_harness.sched.deq_valid && (int'(u_harness.sched.deq_stream) == stream);
  endfunction

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned done_percent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    void'($urandom(seed));
    rst_n            = 1'b0;
    nonempty_request = '0;
    want_request     = '0;
    done_request     = '0;
    start_request    = '0;
    refuse_request   = '0;
    preemptable      = '0;
    done_percent     = 30;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 256 == 0) begin
        done_percent = $urandom_range(60, 5);
      end
      rst_n <= cycle >= 1;
      for (int queue = 0; queue < 2; queue++) begin
        if (!nonempty_request[queue] || dequeued(queue)) begin
          nonempty_request[queue] <= 1'($urandom);
        end
      end
      for (int stream = 0; stream < 3; stream++) begin
        if (!want_request[stream] || served(stream)) begin
          want_request[stream] <= 1'($urandom);
        end
      end
      done_request[0] <= $urandom_range(99, 0) < done_percent;
      done_request[1] <= $urandom_range(99, 0) < done_percent;
      done_request[2] <= $urandom_range(99, 0) < done_percent;
      for (int stream = 0; stream < 3; stream++) begin
        start_request[stream]  <= $urandom_range(3, 0) == 0;
        refuse_request[stream] <= $urandom_range(5, 0) == 0;
      end
      if ($urandom_range(7, 0) == 0) begin
        preemptable <= NUM_CLASSES'($urandom);
      end
    end
    $display("TEST PASSED seed %0d, %0d cycles", seed, cycles);
    $finish;
  end

endmodule

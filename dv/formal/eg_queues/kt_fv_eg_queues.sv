// Formal harness of the descriptor queues, with two queues, picks that peek and pops at start.
module kt_fv_eg_queues #(
    parameter int unsigned NUM_DESC = 4
) (
    input logic clk,
    input logic rst_n,
    input logic append_request,
    input logic append_pick,
    input logic pick_request,
    input logic pick_pick,
    input logic refuse_request,
    input logic refuse_pick,
    input logic deq_request,
    input logic deq_pick
);

  localparam int unsigned NUM_PORTS = 0;
  localparam int unsigned NUM_TRACKED = 2;
  localparam int unsigned DESC_ID_W = $clog2(NUM_DESC);
  localparam int unsigned SEQ_W = DESC_ID_W + 2;  // wraps well past the outstanding count
  localparam int unsigned NUM_QUEUES = kt_pkg::NUM_CLASSES * (NUM_PORTS + 1);

  typedef logic [SEQ_W-1:0] seq_t;

  logic                                  append_valid;
  logic [kt_pkg::QUEUE_W-1:0]            append_queue;
  logic [          SEQ_W-1:0]            append_desc;
  logic                                  pick_valid;
  logic                                  refuse_valid;
  logic                                  deq_valid;
  logic [kt_pkg::QUEUE_W-1:0]            deq_queue;
  logic [          SEQ_W-1:0]            deq_desc;
  logic [     NUM_QUEUES-1:0]            queue_nonempty;
  logic [     NUM_QUEUES-1:0][SEQ_W-1:0] queue_head;
  logic [        DESC_ID_W:0]            desc_free_count;
  logic [    NUM_TRACKED-1:0]            tracked_nonempty;
  logic                                  desc_ready;

  // STIMULUS
  // Every queue has at most one picked frame, as the scheduler gives it. A pick peeks at a
  // queue that reads non-empty, and the picked frame is then either refused, which leaves
  // the queue alone, or started, which pops the queue at any later cycle. The pop is not
  // gated by queue_nonempty, because the queue must be able to take it.
  logic [    NUM_TRACKED-1:0]            picked_q;

  assign append_queue = kt_pkg::QUEUE_W'(append_pick);
  assign deq_queue = kt_pkg::QUEUE_W'(deq_pick);
  assign tracked_nonempty = queue_nonempty[NUM_TRACKED-1:0];
  assign append_valid = append_request && desc_ready && (desc_free_count != '0);
  assign pick_valid = pick_request && tracked_nonempty[pick_pick] && !picked_q[pick_pick];
  assign refuse_valid = refuse_request && picked_q[refuse_pick] &&
      !(deq_request && (deq_pick == refuse_pick));
  assign deq_valid = deq_request && picked_q[deq_pick];

  kt_bm_eg_queues #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESC (NUM_DESC),
      .DESC_W   (SEQ_W)
  ) u_queues (
      .clk            (clk),
      .rst_n          (rst_n),
      .append_valid   (append_valid),
      .append_queue   (append_queue),
      .append_desc    (append_desc),
      .deq_valid      (deq_valid),
      .deq_queue      (deq_queue),
      .deq_desc       (deq_desc),
      .queue_nonempty (queue_nonempty),
      .queue_head     (queue_head),
      .desc_free_count(desc_free_count),
      .desc_ready     (desc_ready)
  );

  // SCOREBOARD
  // Every queue numbers its appends. The data of a descriptor is its number, so a dequeue
  // must return exactly the oldest number not yet dequeued. A pick keeps the head it peeked,
  // and a refusal keeps it as the head the queue must still show.
  seq_t appended_q[NUM_TRACKED];
  seq_t dequeued_q[NUM_TRACKED];
  seq_t peeked_q[NUM_TRACKED];
  seq_t held[NUM_TRACKED];
  logic [NUM_TRACKED-1:0] refill_q;
  logic [NUM_TRACKED-1:0] kept_q;  // refused, and not picked since
  logic [NUM_TRACKED-1:0] again_q;  // picked again after a refusal

  assign append_desc = appended_q[append_pick];

  always_comb begin
    for (int queue = 0; queue < NUM_TRACKED; queue++) begin
      held[queue] = appended_q[queue] - dequeued_q[queue];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_q <= '0;
      picked_q <= '0;
      kept_q   <= '0;
      again_q  <= '0;
      for (int queue = 0; queue < NUM_TRACKED; queue++) begin
        appended_q[queue] <= '0;
        dequeued_q[queue] <= '0;
      end
    end else begin
      for (int queue = 0; queue < NUM_TRACKED; queue++) begin
        if (append_valid && (append_pick == queue[0])) begin
          appended_q[queue] <= appended_q[queue] + 1'b1;
        end
        if (deq_valid && (deq_pick == queue[0])) begin
          dequeued_q[queue] <= dequeued_q[queue] + 1'b1;
        end
        refill_q[queue] <= deq_valid && (deq_pick == queue[0]) && (held[queue] >= seq_t'(2));
        if (pick_valid && (pick_pick == queue[0])) begin
          picked_q[queue] <= 1'b1;
          kept_q[queue]   <= 1'b0;
          again_q[queue]  <= kept_q[queue];
          peeked_q[queue] <= queue_head[queue];
        end else if (deq_valid && (deq_pick == queue[0])) begin
          picked_q[queue] <= 1'b0;
        end else if (refuse_valid && (refuse_pick == queue[0])) begin
          picked_q[queue] <= 1'b0;
          kept_q[queue]   <= 1'b1;
        end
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

`ifdef KT_FV_ONE_QUEUE
  always_comb begin
    assume final (!append_pick);
    assume final (!pick_pick);
    assume final (!refuse_pick);
    assume final (!deq_pick);
  end
`endif

  always_comb begin
    if (first_q) begin
      assume final (!rst_n);
    end else begin
      assume final (rst_n);
    end
  end

  // PROPERTIES
  always_comb begin
    if (!first_q) begin
      // order, no loss and no duplicate
      if (deq_valid) begin
        assert final (deq_desc == dequeued_q[deq_pick]);
        assert final (deq_desc == peeked_q[deq_pick]);
      end

      // occupancy seen by the scheduler
      for (int queue = 0; queue < NUM_TRACKED; queue++) begin
        if (held[queue] == '0) begin
          assert final (!queue_nonempty[queue]);
        end else if (!refill_q[queue]) begin
          assert final (queue_nonempty[queue]);
          assert final (queue_head[queue] == dequeued_q[queue]);
        end
      end
      for (int queue = NUM_TRACKED; queue < NUM_QUEUES; queue++) begin
        assert final (!queue_nonempty[queue]);
      end

      // a picked or refused head stays the head until its pop
      for (int queue = 0; queue < NUM_TRACKED; queue++) begin
        if (picked_q[queue] || kept_q[queue]) begin
          assert final (queue_nonempty[queue]);
          assert final (queue_head[queue] == peeked_q[queue]);
        end
      end

      // no descriptor leaks
      assert final (held[0] <= seq_t'(NUM_DESC));
      assert final (held[1] <= seq_t'(NUM_DESC));
      if (desc_ready) begin
        assert final (desc_free_count == (DESC_ID_W + 1)'(seq_t'(NUM_DESC) - held[0] - held[1]));
      end
    end
  end

`ifdef KT_FV_SIM
  // SIMULATION TWINS
  // The properties above as concurrent assertions, which the simulator runs.
  a_deq_order :
  assert property (@(posedge clk) disable iff (first_q)
      deq_valid |-> deq_desc == dequeued_q[deq_pick]);

  a_pop_peeked :
  assert property (@(posedge clk) disable iff (first_q)
      deq_valid |-> deq_desc == peeked_q[deq_pick]);

  for (genvar queue = 0; queue < NUM_TRACKED; queue++) begin : g_tracked
    a_empty :
    assert property (@(posedge clk) disable iff (first_q)
        held[queue] == '0 |-> !queue_nonempty[queue]);

    a_nonempty :
    assert property (@(posedge clk) disable iff (first_q)
        held[queue] != '0 && !refill_q[queue] |-> queue_nonempty[queue]);

    a_head :
    assert property (@(posedge clk) disable iff (first_q)
        held[queue] != '0 && !refill_q[queue] |-> queue_head[queue] == dequeued_q[queue]);

    a_picked_head_kept :
    assert property (@(posedge clk) disable iff (first_q)
        picked_q[queue] || kept_q[queue] |->
        queue_nonempty[queue] && queue_head[queue] == peeked_q[queue]);

    a_held_range :
    assert property (@(posedge clk) disable iff (first_q) held[queue] <= seq_t'(NUM_DESC));
  end

  a_untracked_empty :
  assert property (@(posedge clk) disable iff (first_q)
      queue_nonempty[NUM_QUEUES-1:NUM_TRACKED] == '0);

  a_free_count :
  assert property (@(posedge clk) disable iff (first_q)
      desc_ready |-> desc_free_count == (DESC_ID_W + 1)'(seq_t'(NUM_DESC) - held[0] - held[1]));
`endif

  // COVERAGE
  always_ff @(posedge clk) begin
    if (!first_q) begin
      cover (deq_valid && append_valid && (deq_pick == append_pick) && (held[deq_pick] == 1));
      cover (deq_valid && append_valid && (deq_pick == append_pick) && (held[deq_pick] == 2));
      cover (desc_free_count == '0);
      cover (u_queues.u_free.ring_data_valid_q);
      cover (append_valid && (append_pick == 1'b0) && (appended_q[0] == seq_t'(2 * NUM_DESC)));
      cover (pick_valid && kept_q[pick_pick] && (held[pick_pick] == 1));
      cover (deq_valid && append_valid && (deq_pick == append_pick) && (held[deq_pick] == 1) &&
             again_q[deq_pick]);
      cover (refuse_valid && deq_valid && (refuse_pick != deq_pick));
    end
  end

endmodule

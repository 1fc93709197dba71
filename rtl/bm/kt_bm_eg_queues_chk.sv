// Checker of the descriptor queues: order, single dequeue and free-descriptor use.
module kt_bm_eg_queues_chk #(
    parameter int unsigned NUM_PORTS = 6,
    parameter int unsigned NUM_DESC = 16384,
    parameter int unsigned DESC_W = 40
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     append_valid,
    input logic [                  kt_pkg::QUEUE_W-1:0]             append_queue,
    input logic [                           DESC_W-1:0]             append_desc,
    input logic                                                     deq_valid,
    input logic [                  kt_pkg::QUEUE_W-1:0]             deq_queue,
    input logic [                           DESC_W-1:0]             deq_desc,
    input logic [                 $clog2(NUM_DESC)-1:0]             new_id,
    input logic [                 $clog2(NUM_DESC)-1:0]             deq_id,
    input logic [kt_pkg::NUM_CLASSES*(NUM_PORTS+1)-1:0]             queue_nonempty,
    input logic [kt_pkg::NUM_CLASSES*(NUM_PORTS+1)-1:0][DESC_W-1:0] queue_head,
    input logic [                   $clog2(NUM_DESC):0]             desc_free_count,
    input logic                                                     desc_ready
);

  localparam int unsigned NUM_QUEUES = kt_pkg::NUM_CLASSES * (NUM_PORTS + 1);
  localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES);

  // Queue numbers past NUM_QUEUES are flagged below, so the index keeps only the low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_INDEX_W-1:0] deq_index;
  logic [QUEUE_INDEX_W-1:0] append_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign deq_index    = deq_queue[QUEUE_INDEX_W-1:0];
  assign append_index = append_queue[QUEUE_INDEX_W-1:0];

  // REFERENCE MODEL
  // Each queue keeps the descriptor numbers and contents in append order.
  int unsigned              model_id    [NUM_QUEUES] [$];
  logic        [DESC_W-1:0] model_desc  [NUM_QUEUES] [$];
  bit                       live        [  NUM_DESC];
  int unsigned              model_size  [NUM_QUEUES];
  logic        [DESC_W-1:0] model_head  [NUM_QUEUES];
  logic                     order_ok;
  logic                     content_ok;
  logic                     id_live;
  logic                     new_id_free;

  always_comb begin
    order_ok    = 1'b1;
    content_ok  = 1'b1;
    id_live     = live[deq_id];
    new_id_free = !live[new_id];
    if (deq_valid && (deq_queue < kt_pkg::QUEUE_W'(NUM_QUEUES))) begin
      if (model_id[deq_index].size() == 0) begin
        order_ok = 1'b0;
      end else begin
        order_ok   = model_id[deq_index][0] == int'(deq_id);
        content_ok = model_desc[deq_index][0] == deq_desc;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        model_id[queue].delete();
        model_desc[queue].delete();
      end
      for (int id = 0; id < NUM_DESC; id++) live[id] <= 1'b0;
    end else begin
      if (deq_valid && model_id[deq_index].size() != 0) begin
        void'(model_id[deq_index].pop_front());
        void'(model_desc[deq_index].pop_front());
        live[deq_id] <= 1'b0;
      end
      if (append_valid) begin
        model_id[append_index].push_back(int'(new_id));
        model_desc[append_index].push_back(append_desc);
        live[new_id] <= 1'b1;
      end
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      model_size[queue] <= model_id[queue].size();
      model_head[queue] <= (model_desc[queue].size() != 0) ? model_desc[queue][0] : '0;
    end
  end

  // OCCUPANCY
  // A dequeue from a queue of two or more refills the head in the next cycle, and the queue
  // reads empty while it does. The model block copies the size and head of every queue into
  // plain arrays, because the simulator does not wake a combinational block when the
  // contents of a queue change.
  logic                            refill_q;
  logic        [QUEUE_INDEX_W-1:0] refill_index_q;
  int unsigned                     held_total;
  logic                            empty_ok;
  logic                            nonempty_ok;
  logic                            head_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      refill_q   <= 1'b0;
      held_total <= 0;
    end else begin
      refill_q   <= deq_valid && (model_size[deq_index] >= 2);
      held_total <= held_total + (append_valid ? 1 : 0) - (deq_valid ? 1 : 0);
    end
    refill_index_q <= deq_index;
  end

  always_comb begin
    empty_ok    = 1'b1;
    nonempty_ok = 1'b1;
    head_ok     = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (model_size[queue] == 0) begin
        empty_ok = empty_ok && !queue_nonempty[queue];
      end else if (!(refill_q && (refill_index_q == QUEUE_INDEX_W'(queue)))) begin
        nonempty_ok = nonempty_ok && queue_nonempty[queue];
        head_ok     = head_ok && (queue_head[queue] == model_head[queue]);
      end
    end
  end

  // PROPERTIES
  a_deq_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> queue_nonempty[deq_index])
  else $error("dequeue of an empty or refilling queue %0d", deq_queue);

  a_deq_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid |-> (deq_queue < kt_pkg::QUEUE_W'(NUM_QUEUES)));

  a_append_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> (append_queue < kt_pkg::QUEUE_W'(NUM_QUEUES)));

  a_deq_order :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> order_ok)
  else $error("queue %0d dequeued descriptor %0d out of append order", deq_queue, deq_id);

  a_deq_content :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> content_ok)
  else $error("queue %0d dequeued wrong descriptor contents", deq_queue);

  a_deq_once :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> id_live)
  else $error("descriptor %0d dequeued twice", deq_id);

  a_append_free_id :
  assert property (@(posedge clk) disable iff (!rst_n) append_valid |-> new_id_free)
  else $error("descriptor %0d handed out while in a queue", new_id);

  a_append_has_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> (desc_ready && (desc_free_count != '0)));

  a_free_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) desc_free_count <= ($clog2(
      NUM_DESC
  ) + 1)'(NUM_DESC));

  a_empty_reads_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty_ok)
  else $error("an empty queue reads non-empty");

  a_held_reads_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) nonempty_ok)
  else $error("a queue holding descriptors reads empty outside its refill cycle");

  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) head_ok)
  else $error("a queue head is not its oldest descriptor");

  // HEAD KEPT WITHOUT A POP
  // A pick only peeks, so the head it saw must stay until the pop at its start, and after a
  // refusal for the next pick. A queue is marked when it reads non-empty and is not popped.
  logic [NUM_QUEUES-1:0]             head_marked_q;
  logic [NUM_QUEUES-1:0][DESC_W-1:0] head_seen_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_marked_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        head_marked_q[queue] <= queue_nonempty[queue] &&
            !(deq_valid && (deq_index == QUEUE_INDEX_W'(queue)));
      end
    end
    head_seen_q <= queue_head;
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_head
    a_head_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_marked_q[queue] |-> queue_nonempty[queue] && (queue_head[queue] == head_seen_q[queue]))
    else $error("head of queue %0d changed without a pop", queue);
  end

  a_free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_ready |-> (int'(desc_free_count) == NUM_DESC - held_total))
  else $error("free count %0d with %0d descriptors queued", desc_free_count, held_total);

endmodule

bind kt_bm_eg_queues kt_bm_eg_queues_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESC (NUM_DESC),
    .DESC_W   (DESC_W)
) u_queues_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .append_valid   (append_valid),
    .append_queue   (append_queue),
    .append_desc    (append_desc),
    .deq_valid      (deq_valid),
    .deq_queue      (deq_queue),
    .deq_desc       (deq_desc),
    .new_id         (new_id),
    .deq_id         (head_id_q[deq_index]),
    .queue_nonempty (queue_nonempty),
    .queue_head     (queue_head),
    .desc_free_count(desc_free_count),
    .desc_ready     (desc_ready)
);

// Descriptor queues as linked lists, with the head descriptor of every queue in registers.
module kt_bm_eg_queues #(
    parameter  int unsigned NUM_PORTS     = 6,
    parameter  int unsigned NUM_DESC      = 16384,
    parameter  int unsigned DESC_W        = 40,
    localparam int unsigned DESC_ID_W     = $clog2(NUM_DESC),
    localparam int unsigned NUM_QUEUES    = kt_pkg::NUM_CLASSES * (NUM_PORTS + 1),
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   append_valid,
    input  logic [kt_pkg::QUEUE_W-1:0]             append_queue,
    input  logic [         DESC_W-1:0]             append_desc,
    input  logic                                   deq_valid,
    input  logic [kt_pkg::QUEUE_W-1:0]             deq_queue,
    output logic [         DESC_W-1:0]             deq_desc,
    output logic [     NUM_QUEUES-1:0]             queue_nonempty,
    output logic [     NUM_QUEUES-1:0][DESC_W-1:0] queue_head,
    output logic [        DESC_ID_W:0]             desc_free_count,
    output logic                                   desc_ready
);

  typedef logic [DESC_ID_W-1:0] desc_id_t;
  typedef logic [DESC_ID_W:0] desc_count_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;

  // Queue numbers are below NUM_QUEUES, so the top bits of the field carry nothing here.
  /* verilator lint_off UNUSEDSIGNAL */
  queue_index_t deq_index;
  queue_index_t append_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign deq_index    = deq_queue[QUEUE_INDEX_W-1:0];
  assign append_index = append_queue[QUEUE_INDEX_W-1:0];

  // QUEUE STATE
  // The second descriptor's number is kept beside the head, so a dequeue can start reading the
  // new head at once. Its own successor comes from the next RAM in the same access.
  desc_count_t                       count_q            [NUM_QUEUES];
  logic        [     NUM_QUEUES-1:0] nonempty_q;
  desc_id_t                          head_id_q          [NUM_QUEUES];
  desc_id_t                          second_id_q        [NUM_QUEUES];
  desc_id_t                          tail_id_q          [NUM_QUEUES];
  logic        [         DESC_W-1:0] head_desc_q        [NUM_QUEUES];

  // One head refill is in flight for the queue dequeued in the previous cycle.
  logic                              refill_q;
  logic        [kt_pkg::QUEUE_W-1:0] refill_queue_q;
  logic                              refill_take_next_q;

  logic                              new_id_take;
  desc_id_t                          new_id;
  desc_count_t                       deq_count;
  desc_count_t                       append_count;
  desc_count_t                       append_depth;
  logic                              same_queue;
  logic                              deq_refill;
  logic                              append_link;
  logic        [         DESC_W-1:0] ram_desc;
  desc_id_t                          ram_next;

  assign deq_count    = count_q[deq_index];
  assign append_count = count_q[append_index];
  assign same_queue   = deq_valid && append_valid && (deq_queue == append_queue);

  // APPEND DECISION
  // The depth seen by an append leaves out a dequeue of the same queue in this cycle.
  assign append_depth = append_count - desc_count_t'(same_queue);
  assign append_link  = append_valid && (append_depth != '0);
  assign deq_refill   = deq_valid && (deq_count >= desc_count_t'(2));

  // FREE DESCRIPTORS
  assign new_id_take = append_valid;

  kt_bm_eg_desc_free #(
      .NUM_DESC(NUM_DESC)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (new_id_take),
      .take_id   (new_id),
      .give      (deq_valid),
      .give_id   (head_id_q[deq_index]),
      .free_count(desc_free_count),
      .ready     (desc_ready)
  );

  // DESCRIPTOR AND NEXT RAMS
  kt_ram_1r1w #(
      .DEPTH(NUM_DESC),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk       (clk),
      .read      (deq_refill),
      .read_addr (second_id_q[deq_index]),
      .read_data (ram_desc),
      .write     (append_link),
      .write_addr(new_id),
      .write_data(append_desc)
  );

  kt_ram_1r1w #(
      .DEPTH(NUM_DESC),
      .WIDTH(DESC_ID_W)
  ) u_next_ram (
      .clk       (clk),
      .read      (deq_refill),
      .read_addr (second_id_q[deq_index]),
      .read_data (ram_next),
      .write     (append_link),
      .write_addr(tail_id_q[append_index]),
      .write_data(new_id)
  );

  // REFILL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_q <= 1'b0;
    end else if (refill_q || deq_refill) begin
      refill_q <= deq_refill;
    end
  end

  always_ff @(posedge clk) begin
    if (deq_refill) begin
      refill_queue_q     <= deq_queue;
      refill_take_next_q <= deq_count >= desc_count_t'(3);
    end
  end

  // PER-QUEUE UPDATE
  // Every queue finds the depth an append sees from its own count, because selecting the
  // count of the appended queue first is too slow for the head registers.
  always_ff @(posedge clk) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic appended;
      logic dequeued;
      logic refilled;
      logic append_head;
      logic append_second;
      logic deq_second;
      appended = append_valid && (append_queue == kt_pkg::QUEUE_W'(queue));
      dequeued = deq_valid && (deq_queue == kt_pkg::QUEUE_W'(queue));
      refilled = refill_q && (refill_queue_q == kt_pkg::QUEUE_W'(queue));
      append_head = !nonempty_q[queue] || (dequeued && (count_q[queue] == desc_count_t'(1)));
      append_second = dequeued ? (count_q[queue] == desc_count_t'(2)) :
          (count_q[queue] == desc_count_t'(1));
      deq_second = count_q[queue] >= desc_count_t'(2);

      if (!rst_n) begin
        count_q[queue]    <= '0;
        nonempty_q[queue] <= 1'b0;
      end else if (appended != dequeued) begin
        count_q[queue]    <= appended ? count_q[queue] + 1'b1 : count_q[queue] - 1'b1;
        nonempty_q[queue] <= appended || (count_q[queue] != desc_count_t'(1));
      end

      if (appended && append_head) begin
        head_desc_q[queue] <= append_desc;
      end else if (refilled) begin
        head_desc_q[queue] <= ram_desc;
      end

      if (appended && append_head) begin
        head_id_q[queue] <= new_id;
      end else if (dequeued && deq_second) begin
        head_id_q[queue] <= second_id_q[queue];
      end

      if (appended && append_second) begin
        second_id_q[queue] <= new_id;
      end else if (refilled && refill_take_next_q) begin
        second_id_q[queue] <= ram_next;
      end

      if (appended) begin
        tail_id_q[queue] <= new_id;
      end
    end
  end

  // OUTPUTS
  assign deq_desc = head_desc_q[deq_index];

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_nonempty[queue] = nonempty_q[queue] &&
          !(refill_q && (refill_queue_q == kt_pkg::QUEUE_W'(queue)));
      queue_head[queue] = head_desc_q[queue];
    end
  end

endmodule

// Egress scheduler: strict-priority queue selection per stream and MM_CTL HOLD per port.
module kt_egress_sched #(
    parameter int unsigned NUM_PORTS = 6
) (
    input logic                             core_clk,
    input logic                             core_rst_n,
          kt_sched_if.sched                 sched,
          kt_mm_if.sched                    mm        [NUM_PORTS],
          kt_reg_if.unit                    regs,
    input logic             [NUM_PORTS-1:0] port_up
);

  import kt_pkg::*;

  localparam int unsigned NUM_QUEUES = NUM_CLASSES * (NUM_PORTS + 1);
  localparam int unsigned NUM_STREAMS = 2 * NUM_PORTS + 1;
  localparam int unsigned CPU_STREAM = 2 * NUM_PORTS;
  localparam int unsigned STREAM_W = $clog2(NUM_STREAMS);
  localparam int unsigned FRAMES_DEPTH = 8;

  logic    [  NUM_PORTS-1:0][NUM_CLASSES-1:0] preemptable;
  logic    [  NUM_PORTS-1:0]                  hold;
  logic    [NUM_STREAMS-1:0][NUM_CLASSES-1:0] stream_pending;
  logic    [NUM_STREAMS-1:0]                  stream_full;
  logic    [ NUM_QUEUES-1:0]                  queue_waiting;
  tclass_t                                    picked_class_q          [NUM_STREAMS];
  logic    [    NUM_PORTS:0][NUM_CLASSES-1:0] started;  // port, class
  logic    [    NUM_PORTS:0][NUM_CLASSES-1:0] started_q;

  // REGISTERS
  kt_egress_sched_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_regs (
      .clk           (core_clk),
      .rst_n         (core_rst_n),
      .regs          (regs),
      .preemptable   (preemptable),
      .hold          (hold),
      .queue_nonempty(sched.queue_nonempty),
      .queue_head_len(sched.queue_head_len),
      .queue_waiting (queue_waiting),
      .port_up       (port_up)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_hold
    assign mm[port].hold = hold[port];
    assign mm[port].start_ok = 2'b11;
  end

  // ELIGIBLE QUEUES
  // A queue whose marking changed stays closed to its new stream while the other stream of
  // the port still has a frame of that class out, a cut frame included.
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] eligible;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (stream == CPU_STREAM) begin
          eligible[stream][class_index] = sched.queue_nonempty[NUM_CLASSES*NUM_PORTS+class_index];
        end else begin
          eligible[stream][class_index] =
              sched.queue_nonempty[NUM_CLASSES*(stream/2)+class_index] &&
              (preemptable[stream/2][class_index] == ((stream & 1) == 1)) &&
              !stream_pending[stream^1][class_index];
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        queue_waiting[NUM_CLASSES*port+class_index] = preemptable[port][class_index] ?
            stream_pending[2*port][class_index] : stream_pending[2*port+1][class_index];
      end
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      queue_waiting[NUM_CLASSES*NUM_PORTS+class_index] = 1'b0;
    end
  end

  // STAGE A: HIGHEST ELIGIBLE CLASS PER STREAM
  logic    [NUM_STREAMS-1:0] cand_valid;
  tclass_t                   cand_class   [NUM_STREAMS];
  logic    [NUM_STREAMS-1:0] cand_valid_q;
  tclass_t                   cand_class_q [NUM_STREAMS];

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      cand_valid[stream] = sched.stream_want[stream] && !stream_full[stream] && (|eligible[stream]);
      cand_class[stream] = '0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (eligible[stream][class_index]) begin
          cand_class[stream] = CLASS_W'(class_index);
        end
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      cand_valid_q <= '0;
    end else if ((|cand_valid) || (|cand_valid_q)) begin
      cand_valid_q <= cand_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (cand_valid[stream]) begin
        cand_class_q[stream] <= cand_class[stream];
      end
    end
  end

  // STAGE B: ONE DEQUEUE PER CYCLE
  // Stage A works on state up to two cycles old. The buffer manager shows the effect of a
  // pick on stream_want and of a start on the queue one cycle later, so a candidate for a
  // stream picked or a queue picked or started in either of the last two cycles is held back.
  logic                   deq_valid_q;
  logic [   STREAM_W-1:0] deq_stream_q;
  logic [    QUEUE_W-1:0] deq_queue_q;
  logic                   prev_valid_q;
  logic [   STREAM_W-1:0] prev_stream_q;
  logic [    QUEUE_W-1:0] prev_queue_q;
  logic [NUM_STREAMS-1:0] express_after_q;
  logic [NUM_STREAMS-1:0] other_after_q;

  logic [NUM_STREAMS-1:0] ready;
  logic [NUM_STREAMS-1:0] express_set;
  logic [NUM_STREAMS-1:0] group;
  logic [NUM_STREAMS-1:0] upper;
  logic                   pick_express;
  logic                   pick_valid;
  logic [   STREAM_W-1:0] pick_stream;
  logic [    QUEUE_W-1:0] pick_queue;
  logic [NUM_STREAMS-1:0] pick_after;

  function automatic logic [QUEUE_W-1:0] queue_of(input int stream, input tclass_t class_index);
    return QUEUE_W'(NUM_CLASSES * (stream / 2)) + QUEUE_W'(class_index);
  endfunction

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      logic [QUEUE_W-1:0] queue;
      logic               recent;
      queue = queue_of(stream, cand_class_q[stream]);
      recent = (deq_valid_q && ((deq_stream_q == STREAM_W'(stream)) || (deq_queue_q == queue))) ||
          (prev_valid_q && ((prev_stream_q == STREAM_W'(stream)) || (prev_queue_q == queue))) ||
          started[stream/2][cand_class_q[stream]] || started_q[stream/2][cand_class_q[stream]];
      ready[stream] = cand_valid_q[stream] && !recent;
      express_set[stream] = ((stream & 1) == 0) && (stream != CPU_STREAM);
    end
  end

  assign pick_express = |(ready & express_set);
  assign group        = ready & (pick_express ? express_set : ~express_set);
  assign upper        = group & (pick_express ? express_after_q : other_after_q);
  assign pick_valid   = |group;

  always_comb begin
    pick_stream = '0;
    for (int stream = NUM_STREAMS - 1; stream >= 0; stream--) begin
      if (group[stream]) pick_stream = STREAM_W'(stream);
    end
    if (|upper) begin
      for (int stream = NUM_STREAMS - 1; stream >= 0; stream--) begin
        if (upper[stream]) pick_stream = STREAM_W'(stream);
      end
    end
    pick_queue = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (pick_stream == STREAM_W'(stream)) begin
        pick_queue = queue_of(stream, cand_class_q[stream]);
      end
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      pick_after[stream] = STREAM_W'(stream) > pick_stream;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      deq_valid_q     <= 1'b0;
      prev_valid_q    <= 1'b0;
      express_after_q <= '1;
      other_after_q   <= '1;
    end else begin
      if (pick_valid || deq_valid_q || prev_valid_q) begin
        deq_valid_q  <= pick_valid;
        prev_valid_q <= deq_valid_q;
      end
      if (pick_valid && pick_express) begin
        express_after_q <= pick_after;
      end
      if (pick_valid && !pick_express) begin
        other_after_q <= pick_after;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (pick_valid) begin
      deq_stream_q <= pick_stream;
      deq_queue_q  <= pick_queue;
    end
    if (deq_valid_q) begin
      prev_stream_q <= deq_stream_q;
      prev_queue_q  <= deq_queue_q;
    end
  end

  assign sched.deq_valid  = deq_valid_q;
  assign sched.deq_stream = CTX_W'(deq_stream_q);
  assign sched.deq_queue  = deq_queue_q;

  // PICKED QUEUE PER STREAM
  always_ff @(posedge core_clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (deq_valid_q && (deq_stream_q == STREAM_W'(stream))) begin
        picked_class_q[stream] <= deq_queue_q[CLASS_W-1:0];
      end
    end
  end

  always_comb begin
    started = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (sched.frame_start[stream]) begin
        started[stream/2][picked_class_q[stream]] = 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      started_q <= '0;
    end else if ((|started) || (|started_q)) begin
      started_q <= started;
    end
  end

  // FRAMES OUT PER STREAM
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_frames
    kt_egress_sched_frames #(
        .DEPTH(FRAMES_DEPTH)
    ) u_frames (
        .clk       (core_clk),
        .rst_n     (core_rst_n),
        .push      (deq_valid_q && (deq_stream_q == STREAM_W'(stream))),
        .push_class(deq_queue_q[CLASS_W-1:0]),
        .pop       (sched.frame_done[stream] || sched.frame_refused[stream]),
        .pending   (stream_pending[stream]),
        .full      (stream_full[stream])
    );
  end

endmodule

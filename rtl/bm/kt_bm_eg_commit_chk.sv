// Checker of commit at start: peeked and popped heads, refusals and cells held while tentative.
module kt_bm_eg_commit_chk #(
    parameter int unsigned NUM_PORTS   = 6,
    parameter int unsigned NUM_CELLS   = 16384,
    parameter int unsigned NUM_STREAMS = 13,
    parameter int unsigned DESC_W      = 40
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     pick_valid,
    input logic [                    kt_pkg::CTX_W-1:0]             pick_stream,
    input logic [                  kt_pkg::QUEUE_W-1:0]             pick_queue,
    input logic [                           DESC_W-1:0]             peek_desc,
    input logic                                                     pop_valid,
    input logic [                  kt_pkg::QUEUE_W-1:0]             pop_queue,
    input logic [                           DESC_W-1:0]             pop_desc,
    input logic [                      NUM_STREAMS-1:0]             frame_start,
    input logic [                      NUM_STREAMS-1:0]             frame_refused,
    input logic [                      NUM_STREAMS-1:0]             sink_start,
    input logic [kt_pkg::NUM_CLASSES*(NUM_PORTS+1)-1:0][DESC_W-1:0] queue_head,
    input logic                                                     tentative_read,
    input logic                                                     count_only_read,
    input logic [              $clog2(NUM_STREAMS)-1:0]             read_stream,
    input logic [                $clog2(NUM_CELLS)-1:0]             read_cell,
    input logic                                                     merge_free,
    input logic [              $clog2(NUM_STREAMS)-1:0]             merge_stream,
    input logic [                $clog2(NUM_CELLS)-1:0]             merge_cell,
    input logic                                                     free_valid,
    input logic [                $clog2(NUM_CELLS)-1:0]             free_cell
);

  localparam int unsigned CELL_ID_W = $clog2(NUM_CELLS);
  localparam int unsigned QUEUE_INDEX_W = $clog2(kt_pkg::NUM_CLASSES * (NUM_PORTS + 1));

  // PICKED HEADS
  logic [         DESC_W-1:0] picked_desc   [NUM_STREAMS];
  logic [kt_pkg::QUEUE_W-1:0] picked_queue  [NUM_STREAMS];
  bit                         picked        [NUM_STREAMS];
  logic [    NUM_STREAMS-1:0] pop_ok;
  logic [    NUM_STREAMS-1:0] head_kept;

  // The sink started the picked frame, and a started frame's held cells are not all counted.
  logic [    NUM_STREAMS-1:0] sink_started;
  logic [    NUM_STREAMS-1:0] counting_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) picked[stream] <= 1'b0;
      sink_started <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (sink_start[stream] && picked[stream]) sink_started[stream] <= 1'b1;
      end
      if (pick_valid) sink_started[pick_stream] <= 1'b0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (frame_start[stream] || frame_refused[stream]) picked[stream] <= 1'b0;
      end
      if (pick_valid) begin
        picked[pick_stream]       <= 1'b1;
        picked_desc[pick_stream]  <= peek_desc;
        picked_queue[pick_stream] <= pick_queue;
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      pop_ok[stream] = picked[stream] && (pop_queue == picked_queue[stream]) &&
          (pop_desc == picked_desc[stream]);
      head_kept[stream] = picked[stream] &&
          (queue_head[picked_queue[stream][QUEUE_INDEX_W-1:0]] == picked_desc[stream]);
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    a_pop_is_peeked :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_start[stream] |-> pop_valid && pop_ok[stream])
    else $error("stream %0d popped a head other than the one it picked", stream);

    a_refused_head_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_refused[stream] |-> head_kept[stream])
    else $error("stream %0d gave back a frame whose queue head changed", stream);

    a_refused_not_started :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_refused[stream] |-> !sink_started[stream])
    else $error("stream %0d gave back a frame that its sink started", stream);

    a_no_pick_while_picked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pick_valid && (pick_stream == kt_pkg::CTX_W'(stream))) |->
        !picked[stream] || frame_start[stream] || frame_refused[stream])
    else $error("stream %0d picked again before its frame started", stream);
  end

  // A read is tentative only while its sink has not started the picked frame. A read in the
  // cycle of the start is still tentative.
  a_tentative_unstarted :
  assert property (@(posedge clk) disable iff (!rst_n)
      tentative_read |-> !sink_started[read_stream])
  else $error("stream %0d read a started frame as tentative", read_stream);

  // CELLS HELD WHILE TENTATIVE
  // Each stream keeps the cells it read for a tentative frame in read order. They are
  // counted one by one after the start or dropped with a refusal, and none is freed before.
  int unsigned                 held_count  [  NUM_CELLS];
  logic        [CELL_ID_W-1:0] held_list   [NUM_STREAMS]                                       [$];
  int unsigned                 held_started[NUM_STREAMS];  // oldest entries, of started frames

  // The checks run in the clocked block on the lists before their update, because the
  // simulator does not wake a combinational block when the contents of a queue change.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        held_list[stream].delete();
        held_started[stream] = 0;
      end
      for (int index = 0; index < NUM_CELLS; index++) held_count[index] = 0;
      counting_held <= '0;
    end else begin
      if (count_only_read) begin
        a_count_only_in_order :
        assert ((held_list[read_stream].size() != 0) && (held_list[read_stream][0] == read_cell))
        else $error("stream %0d counted cell %0d, not the oldest it holds", read_stream, read_cell);
      end
      if (merge_free) begin
        a_merge_free_in_order :
        assert ((held_list[merge_stream].size() != 0) && (held_list[merge_stream][0] == merge_cell))
        else $error("stream %0d freed cell %0d, not the oldest it holds", merge_stream, merge_cell);
      end
      if (free_valid) begin
        a_no_free_while_tentative :
        assert ((held_count[free_cell] == 0) ||
                (merge_free && (merge_cell == free_cell) && (held_count[free_cell] == 1)))
        else $error("cell %0d freed while a stream holds it for a tentative frame", free_cell);
      end

      if (count_only_read && held_list[read_stream].size() != 0) begin
        held_count[held_list[read_stream][0]]--;
        void'(held_list[read_stream].pop_front());
        if (held_started[read_stream] != 0) held_started[read_stream]--;
      end
      if (merge_free && held_list[merge_stream].size() != 0) begin
        held_count[held_list[merge_stream][0]]--;
        void'(held_list[merge_stream].pop_front());
        if (held_started[merge_stream] != 0) held_started[merge_stream]--;
      end

      // A refusal drops only the cells of the given-back frame, which follow those of a
      // started frame still being counted.
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (frame_refused[stream]) begin
          while (held_list[stream].size() > held_started[stream]) begin
            held_count[held_list[stream][$]]--;
            void'(held_list[stream].pop_back());
          end
        end
      end
      if (tentative_read) begin
        held_list[read_stream].push_back(read_cell);
        held_count[read_cell]++;
      end
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (sink_start[stream]) held_started[stream] = held_list[stream].size();
        counting_held[stream] <= held_started[stream] != 0;
      end
    end
  end

  // A tentative frame reads only once the held cells of the started frame before it are
  // counted, since both share the stream's list.
  a_tentative_after_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      tentative_read |-> !counting_held[read_stream])
  else $error("stream %0d read a tentative frame before its held cells were counted", read_stream);

endmodule

bind kt_bm_egress kt_bm_eg_commit_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CELLS  (NUM_CELLS),
    .NUM_STREAMS(NUM_STREAMS),
    .DESC_W     (DESC_W)
) u_commit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick_valid     (sched.deq_valid),
    .pick_stream    (sched.deq_stream),
    .pick_queue     (sched.deq_queue),
    .peek_desc      (peek_desc),
    .pop_valid      (pop_valid),
    .pop_queue      (pop_queue),
    .pop_desc       (pop_desc),
    .frame_start    (sched.frame_start),
    .frame_refused  (sched.frame_refused),
    .sink_start     (reader_start),
    .queue_head     (queue_head),
    .tentative_read (grant_valid && p0_read.tentative),
    .count_only_read(grant_valid && p0_read.count_only),
    .read_stream    (grant_index),
    .read_cell      (p0_cell),
    .merge_free     (free_merge),
    .merge_stream   (free_index),
    .merge_cell     (reader_free_cell[free_index]),
    .free_valid     (free_valid),
    .free_cell      (free_cell)
);

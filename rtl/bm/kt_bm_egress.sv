// Egress half of the buffer manager: descriptor queues, stream readers and cell frees.
module kt_bm_egress #(
    parameter int unsigned NUM_PORTS = 6,
    parameter int unsigned NUM_CELLS = 16384,
    parameter int unsigned NUM_DESC = 16384,
    localparam int unsigned CELL_ID_W = $clog2(NUM_CELLS),
    localparam int unsigned DESC_ID_W = $clog2(NUM_DESC),
    localparam int unsigned NUM_STREAMS = 2 * NUM_PORTS + 1,
    localparam int unsigned NUM_BANKS = kt_bm_pkg::NUM_BANKS
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // append
    input  logic                                  append_valid,
    input  logic            [kt_pkg::QUEUE_W-1:0] append_queue,
    input  logic            [      CELL_ID_W-1:0] append_head_cell,
    input  logic            [  kt_pkg::LEN_W-1:0] append_len,
    input  logic            [                3:0] append_fanout,
    input  logic            [ kt_pkg::PORT_W-1:0] append_src_port,
    input  kt_pkg::tclass_t                       append_tclass,
    input  kt_pkg::reason_e                       append_reason,
    output logic            [        DESC_ID_W:0] desc_free_count,
    // cell read
    output logic                                  rd_valid,
    output logic            [      CELL_ID_W-1:0] rd_cell,
    output logic                                  rd_data_en,
    output logic            [      NUM_BANKS-1:0] rd_bank_next,
    input  logic            [ kt_pkg::CELL_W-1:0] rd_data,
    input  logic            [      CELL_ID_W-1:0] rd_next,
    output logic                                  rd_meta_en,
    input  logic            [ kt_pkg::WORD_W-1:0] rd_meta,
    // free
    output logic                                  free_valid,
    output logic            [      CELL_ID_W-1:0] free_cell,
    // release
    output logic                                  release_valid,
    output logic            [ kt_pkg::PORT_W-1:0] release_port,
    output kt_pkg::tclass_t                       release_tclass,
    // streams and scheduler
           kt_cell_if.src                         stream_out      [NUM_STREAMS],
           kt_sched_if.bm                         sched,
    input  logic            [      NUM_PORTS-1:0] port_up,
    output logic            [        NUM_PORTS:0] egress_drop,
    output logic                                  init_done
);

  import kt_pkg::*;

  localparam int unsigned NUM_QUEUES = NUM_CLASSES * (NUM_PORTS + 1);
  localparam int unsigned STREAM_W = $clog2(NUM_STREAMS);
  localparam int unsigned PENDING_W = 3;

  typedef struct packed {
    logic [CELL_ID_W-1:0] head_cell;
    logic [LEN_W-1:0]     len;
    logic [3:0]           fanout;
    logic [PORT_W-1:0]    src_port;
    tclass_t              tclass;
    reason_e              reason;
  } desc_t;

  localparam int unsigned DESC_W = $bits(desc_t);

  // Everything a read carries down the pipeline.
  typedef struct packed {
    logic [STREAM_W-1:0]     stream;
    logic                    first;
    logic                    last;
    logic                    drain;
    logic                    drop_end;
    logic                    tentative;
    logic                    count_only;
    logic [CELL_BYTES_W-1:0] bytes;
    logic [LEN_W-1:0]        len;
    logic [PORT_W-1:0]       src_port;
    tclass_t                 tclass;
    reason_e                 reason;
    tclass_t                 queue_class;
  } read_t;

  function automatic logic [PORT_W-1:0] port_of(input logic [STREAM_W-1:0] stream);
    return PORT_W'(stream >> 1);
  endfunction

  // LINK STATE
  logic [NUM_PORTS-1:0] port_down_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_down_q <= '1;
    end else if (port_down_q != ~port_up) begin
      port_down_q <= ~port_up;
    end
  end

  // QUEUES
  // A pick only peeks at the head of its queue. The head is popped when the frame starts.
  desc_t                              append_desc;
  // The popped head is read only by the commit checker.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                              pop_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_t                              peek_desc;
  logic  [NUM_QUEUES-1:0][DESC_W-1:0] queue_head;
  logic                               desc_ready;
  logic                               count_ready;
  logic                               pop_valid;
  logic  [   QUEUE_W-1:0]             pop_queue;

  assign append_desc = '{
          head_cell: append_head_cell,
          len: append_len,
          fanout: append_fanout,
          src_port: append_src_port,
          tclass: append_tclass,
          reason: append_reason
      };

  kt_bm_eg_queues #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESC (NUM_DESC),
      .DESC_W   (DESC_W)
  ) u_queues (
      .clk            (clk),
      .rst_n          (rst_n),
      .append_valid   (append_valid),
      .append_queue   (append_queue),
      .append_desc    (append_desc),
      .deq_valid      (pop_valid),
      .deq_queue      (pop_queue),
      .deq_desc       (pop_desc),
      .queue_nonempty (sched.queue_nonempty),
      .queue_head     (queue_head),
      .desc_free_count(desc_free_count),
      .desc_ready     (desc_ready)
  );

  // Only the length of each head descriptor is shown to the scheduler.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t queue_head_desc[NUM_QUEUES];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_head_desc[queue]      = desc_t'(queue_head[queue]);
      sched.queue_head_len[queue] = queue_head_desc[queue].len;
    end
  end

  // Queue numbers are below NUM_QUEUES, so the top bits of a pick's queue carry nothing here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_W-1:0] pick_queue;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pick_queue = sched.deq_queue;
  assign peek_desc  = desc_t'(queue_head[pick_queue[$clog2(NUM_QUEUES)-1:0]]);

  // READERS
  logic    [NUM_STREAMS-1:0] reader_request;
  logic    [NUM_STREAMS-1:0] reader_urgent;
  logic    [NUM_STREAMS-1:0] reader_grant;
  logic    [NUM_STREAMS-1:0] reader_abort;
  logic    [NUM_STREAMS-1:0] reader_in_flight;
  logic    [NUM_STREAMS-1:0] reader_link;
  logic    [NUM_STREAMS-1:0] reader_credit;
  logic    [NUM_STREAMS-1:0] reader_done;
  logic    [NUM_STREAMS-1:0] reader_data;
  logic    [NUM_STREAMS-1:0] reader_refused;
  logic    [NUM_STREAMS-1:0] reader_pop;
  logic    [NUM_STREAMS-1:0] reader_pop_now;
  logic    [NUM_STREAMS-1:0] pop_grant;
  logic    [NUM_STREAMS-1:0] reader_free;
  logic    [NUM_STREAMS-1:0] free_grant;
  tclass_t                   reader_pop_class   [NUM_STREAMS];
  logic    [  CELL_ID_W-1:0] reader_free_cell   [NUM_STREAMS];
  tclass_t                   reader_free_class  [NUM_STREAMS];
  logic    [  CELL_ID_W-1:0] reader_request_cell[NUM_STREAMS];
  read_t                     reader_read        [NUM_STREAMS];
  logic    [  CELL_ID_W-1:0] reader_cell        [NUM_STREAMS];
  logic    [            3:0] reader_fanout      [NUM_STREAMS];
  logic    [  NUM_BANKS-1:0] reader_bank        [NUM_STREAMS];
  logic                      grant_valid;
  logic                      free_hold;
  logic    [   STREAM_W-1:0] grant_index;

  // The sink's start is read only by the commit checker at this level.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NUM_STREAMS-1:0] reader_start;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read pipeline: P0 issues the read, kt_bm accesses the RAMs in P1, the count is settled in
  // P2, and data and link return in P3.
  logic                      p1_valid_q;
  read_t                     p1_q;
  logic                      p2_valid_q;
  read_t                     p2_q;
  logic                      p3_valid_q;
  // The release and drop fields are used up at P2.
  /* verilator lint_off UNUSEDSIGNAL */
  read_t                     p3_q;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_reader
    localparam int unsigned PORT = stream / 2;
    logic                 load;
    logic                 read_first;
    logic                 read_last;
    logic                 read_drain;
    logic                 read_drop_end;
    logic                 read_tentative;
    logic                 read_count_only;
    logic    [ LEN_W-1:0] read_len;
    logic    [PORT_W-1:0] read_src_port;
    tclass_t              read_tclass;
    reason_e              read_reason;
    tclass_t              read_queue_class;
    logic                 port_down;

    assign load = sched.deq_valid && (sched.deq_stream == CTX_W'(stream));
    assign port_down = (stream < 2 * NUM_PORTS) ? port_down_q[PORT] : 1'b0;
    assign reader_in_flight[stream] = (p1_valid_q && (p1_q.stream == STREAM_W'(stream))) ||
        (p2_valid_q && (p2_q.stream == STREAM_W'(stream))) ||
        (p3_valid_q && (p3_q.stream == STREAM_W'(stream)));
    assign reader_link[stream] = p3_valid_q && !p3_q.last && !p3_q.count_only &&
        (p3_q.stream == STREAM_W'(stream));
    assign reader_credit[stream] = stream_out[stream].credit;
    assign reader_done[stream] = stream_out[stream].done;
    assign reader_start[stream] = stream_out[stream].start;
    assign reader_bank[stream] = reader_data[stream] ?
        NUM_BANKS'(1) << reader_request_cell[stream][kt_bm_pkg::BANK_W-1:0] : '0;

    kt_bm_eg_reader #(
        .CELL_ID_W(CELL_ID_W)
    ) u_reader (
        .clk             (clk),
        .rst_n           (rst_n),
        .load            (load),
        .load_cell       (peek_desc.head_cell),
        .load_len        (peek_desc.len),
        .load_fanout     (peek_desc.fanout),
        .load_src_port   (peek_desc.src_port),
        .load_tclass     (peek_desc.tclass),
        .load_reason     (peek_desc.reason),
        .load_queue_class(sched.deq_queue[CLASS_W-1:0]),
        .want            (sched.stream_want[stream]),
        .start           (stream_out[stream].start),
        .refuse          (stream_out[stream].refuse),
        .refused         (reader_refused[stream]),
        .pop_request     (reader_pop[stream]),
        .pop_now         (reader_pop_now[stream]),
        .pop_class       (reader_pop_class[stream]),
        .pop_grant       (pop_grant[stream]),
        .request         (reader_request[stream]),
        .request_data    (reader_data[stream]),
        .request_urgent  (reader_urgent[stream]),
        .request_cell    (reader_request_cell[stream]),
        .grant           (reader_grant[stream]),
        .read_cell       (reader_cell[stream]),
        .read_first      (read_first),
        .read_last       (read_last),
        .read_drain      (read_drain),
        .read_drop_end   (read_drop_end),
        .read_tentative  (read_tentative),
        .read_count_only (read_count_only),
        .read_fanout     (reader_fanout[stream]),
        .read_len        (read_len),
        .read_src_port   (read_src_port),
        .read_tclass     (read_tclass),
        .read_reason     (read_reason),
        .read_queue_class(read_queue_class),
        .free_request    (reader_free[stream]),
        .free_cell       (reader_free_cell[stream]),
        .free_class      (reader_free_class[stream]),
        .free_grant      (free_grant[stream]),
        .link_valid      (reader_link[stream]),
        .link_cell       (rd_next),
        .credit          (reader_credit[stream]),
        .port_down       (port_down),
        .in_flight       (reader_in_flight[stream]),
        .abort_beat      (reader_abort[stream])
    );

    always_comb begin
      reader_read[stream] = '{
          stream: STREAM_W'(stream),
          first: read_first,
          last: read_last,
          drain: read_drain,
          drop_end: read_drop_end,
          tentative: read_tentative,
          count_only: read_count_only,
          bytes:
          (
          read_last && (read_len[5:0] != '0)
          ) ?
          CELL_BYTES_W'(read_len[5:0])
          :
          CELL_BYTES_W
          '(
          CELL_BYTES
          ),
          len: read_len,
          src_port: read_src_port,
          tclass: read_tclass,
          reason: read_reason,
          queue_class: read_queue_class
      };
    end
  end

  // ARBITER
  kt_bm_eg_arbiter #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_BANKS  (NUM_BANKS)
  ) u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (reader_request),
      .request_urgent(reader_urgent),
      .request_bank  (reader_bank),
      .hold          (free_hold),
      .grant_valid   (grant_valid),
      .grant_index   (grant_index),
      .grant         (reader_grant),
      .next_bank     (rd_bank_next)
  );

  // P0 ISSUE
  // A tentative read is neither counted nor freed, and a count-only read reaches no RAM of
  // kt_bm.
  read_t                 p0_read;
  logic  [CELL_ID_W-1:0] p0_cell;
  logic                  count_read;
  logic                  count_free;
  logic  [CELL_ID_W-1:0] count_free_cell;

  assign p0_read    = reader_read[grant_index];
  assign p0_cell    = reader_cell[grant_index];
  assign count_read = grant_valid && !p0_read.tentative;
  assign rd_valid   = grant_valid && !p0_read.count_only;
  assign rd_cell    = p0_cell;
  assign rd_data_en = rd_valid && !p0_read.drain;
  assign rd_meta_en = rd_data_en && p0_read.first;

  kt_bm_eg_refcount #(
      .NUM_CELLS(NUM_CELLS)
  ) u_refcount (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_valid (count_read),
      .read_cell  (p0_cell),
      .read_fanout(reader_fanout[grant_index]),
      .free_valid (count_free),
      .free_cell  (count_free_cell),
      .ready      (count_ready)
  );

  // P1 TO P3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      if (grant_valid || p1_valid_q) begin
        p1_valid_q <= grant_valid;
      end
      if (p1_valid_q || p2_valid_q) begin
        p2_valid_q <= p1_valid_q;
      end
      if (p2_valid_q || p3_valid_q) begin
        p3_valid_q <= p2_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      p1_q <= p0_read;
    end
    if (p1_valid_q) begin
      p2_q <= p1_q;
    end
    if (p2_valid_q) begin
      p3_q <= p2_q;
    end
  end

  // FREES AND RELEASES OF HELD CELLS
  // A unicast cell read while its frame was tentative is freed and released in a cycle when
  // no counted read is in P2, which leaves both outputs idle. When P1 and P2 both hold
  // counted reads and P0 holds a read, the arbiter grants only an urgent read, so that a gap
  // comes unless one waits. P0 is not asked whether its read is counted, to keep the read
  // mux off the arbiter's path.
  logic                   p2_counted;
  logic                   free_slot;
  logic                   free_merge;
  logic [   STREAM_W-1:0] free_index;
  logic [NUM_STREAMS-1:0] free_first;

  assign p2_counted = p2_valid_q && !p2_q.tentative;
  assign free_slot  = !p2_counted;
  assign free_first = reader_free & ~(reader_free - NUM_STREAMS'(1));
  assign free_merge = free_slot && (|reader_free);
  assign free_grant = free_slot ? free_first : '0;
  assign free_hold  = (|reader_free) && !free_slot && p1_valid_q && !p1_q.tentative && grant_valid;

  always_comb begin
    free_index = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (free_first[stream]) free_index |= STREAM_W'(stream);
    end
  end

  assign free_valid = count_free || free_merge;
  assign free_cell = count_free ? count_free_cell : reader_free_cell[free_index];

  // RELEASE AND DROPS
  assign release_valid = p2_counted || free_merge;
  assign release_port = port_of(p2_counted ? p2_q.stream : free_index);
  assign release_tclass = p2_counted ? p2_q.queue_class : reader_free_class[free_index];

  always_comb begin
    for (int port = 0; port <= NUM_PORTS; port++) begin
      egress_drop[port] = p2_valid_q && p2_q.drop_end && (port_of(p2_q.stream) == PORT_W'(port));
    end
  end

  // STREAM OUTPUT
  // Cell data and first-cell fields are shared by all streams, since one cell leaves per cycle.
  logic                       cell_out;
  logic    [ NUM_STREAMS-1:0] out_valid_q;
  logic    [ NUM_STREAMS-1:0] out_abort_q;
  logic    [ NUM_STREAMS-1:0] out_cell;
  logic                       out_first_q;
  logic                       out_last_q;
  logic    [CELL_BYTES_W-1:0] out_bytes_q;
  logic    [       LEN_W-1:0] out_len_q;
  logic    [      PORT_W-1:0] out_src_port_q;
  tclass_t                    out_tclass_q;
  reason_e                    out_reason_q;
  logic    [      CELL_W-1:0] out_data_q;
  logic    [      WORD_W-1:0] out_meta_q;

  assign cell_out = p3_valid_q && !p3_q.drain;

  always_comb begin
    out_cell = '0;
    if (cell_out) begin
      out_cell[p3_q.stream] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      out_abort_q <= '0;
    end else if (cell_out || (|reader_abort) || (|out_valid_q)) begin
      out_valid_q <= out_cell | reader_abort;
      out_abort_q <= reader_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_out) begin
      out_first_q    <= p3_q.first;
      out_last_q     <= p3_q.last;
      out_bytes_q    <= p3_q.bytes;
      out_len_q      <= p3_q.len;
      out_src_port_q <= p3_q.src_port;
      out_tclass_q   <= p3_q.tclass;
      out_reason_q   <= p3_q.reason;
      out_data_q     <= rd_data;
    end
  end

  // The meta RAM answers in P2, a cycle before the cell RAM, so its word waits a cycle.
  logic [WORD_W-1:0] p3_meta_q;

  always_ff @(posedge clk) begin
    if (p2_valid_q && !p2_q.drain && p2_q.first) begin
      p3_meta_q <= rd_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_out && p3_q.first) begin
      out_meta_q <= p3_meta_q;
    end
  end

  // FRAME DONE
  // A frame drained from its first cell never reaches the sink, so its done comes from here.
  // It waits in a small count when the sink reports a done in the same cycle.
  logic [NUM_STREAMS-1:0] done_q;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    logic                 drop_done;
    logic [PENDING_W-1:0] pending_q;

    assign drop_done = p2_valid_q && p2_q.drop_end && (p2_q.stream == STREAM_W'(stream));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q      <= '0;
        done_q[stream] <= 1'b0;
      end else if (drop_done || reader_done[stream] || (pending_q != '0) || done_q[stream]) begin
        done_q[stream] <= reader_done[stream] || drop_done || (pending_q != '0);
        if (reader_done[stream] && drop_done) begin
          pending_q <= pending_q + 1'b1;
        end else if (!reader_done[stream] && !drop_done && (pending_q != '0)) begin
          pending_q <= pending_q - 1'b1;
        end
      end
    end

    assign stream_out[stream].valid     = out_valid_q[stream];
    assign stream_out[stream].abort     = out_abort_q[stream];
    assign stream_out[stream].first     = out_first_q;
    assign stream_out[stream].last      = out_last_q;
    assign stream_out[stream].bytes     = out_bytes_q;
    assign stream_out[stream].frame_len = out_len_q;
    assign stream_out[stream].src_port  = out_src_port_q;
    assign stream_out[stream].tclass    = out_tclass_q;
    assign stream_out[stream].reason    = out_reason_q;
    assign stream_out[stream].meta      = out_meta_q;
    assign stream_out[stream].data      = out_data_q;

    assign stream_out[stream].edit       = EDIT_NONE;
    assign stream_out[stream].rtag_seq   = '0;
    assign stream_out[stream].tag_offset = 1'b0;
  end

  // POPS
  // Several streams can start in one cycle, and the queues take one pop per cycle, so each
  // reader keeps its pop pending until it is served, lowest stream first. A start takes part
  // in the choice of its own cycle, which saves a cycle of the loop from a start to the next
  // frame's cells. The choice is registered so that the queues see the pop from flops, and
  // a reader's pending pop clears only with its issue, so its stream_want stays low until
  // then.
  logic [NUM_STREAMS-1:0] pop_open;
  logic [NUM_STREAMS-1:0] pop_pick;
  logic [   STREAM_W-1:0] pop_index;
  logic [NUM_STREAMS-1:0] pop_issue_q;
  logic                   pop_valid_q;
  logic [    QUEUE_W-1:0] pop_queue_q;

  assign pop_open = (reader_pop | reader_pop_now) & ~pop_issue_q;
  assign pop_pick = pop_open & ~(pop_open - NUM_STREAMS'(1));

  always_comb begin
    pop_index = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (pop_pick[stream]) pop_index |= STREAM_W'(stream);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_valid_q <= 1'b0;
      pop_issue_q <= '0;
    end else if ((|pop_open) || pop_valid_q) begin
      pop_valid_q <= |pop_open;
      pop_issue_q <= pop_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (|pop_open) begin
      pop_queue_q <= QUEUE_W'({port_of(pop_index), reader_pop_class[pop_index]});
    end
  end

  assign pop_valid           = pop_valid_q;
  assign pop_queue           = pop_queue_q;
  assign pop_grant           = pop_issue_q;

  assign sched.frame_done    = done_q;
  assign sched.frame_start   = pop_issue_q;
  assign sched.frame_refused = reader_refused;
  assign init_done           = desc_ready && count_ready;

endmodule

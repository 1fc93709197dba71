// Cell reader of one egress stream, which commits a frame only when its sink starts it.
module kt_bm_eg_reader #(
    parameter int unsigned CELL_ID_W = 14
) (
    input logic clk,
    input logic rst_n,
    // picked head descriptor
    input logic load,
    input logic [CELL_ID_W-1:0] load_cell,
    input logic [kt_pkg::LEN_W-1:0] load_len,
    input logic [3:0] load_fanout,
    input logic [kt_pkg::PORT_W-1:0] load_src_port,
    input kt_pkg::tclass_t load_tclass,
    input kt_pkg::reason_e load_reason,
    input kt_pkg::tclass_t load_queue_class,
    output logic want,
    // sink decisions on the head frame
    input logic start,
    input logic refuse,
    output logic refused,  // frame given back, in the cycle after its abort beat
    // pop of the started frame's queue
    output logic pop_request,
    output logic pop_now,  // the sink starts the frame in this cycle
    output kt_pkg::tclass_t pop_class,
    input logic pop_grant,
    // read request and grant
    output logic request,
    output logic request_data,  // the request is a data read
    output logic request_urgent,  // the request is for a started frame short of cells
    output logic [CELL_ID_W-1:0] request_cell,
    input logic grant,
    output logic [CELL_ID_W-1:0] read_cell,
    output logic read_first,
    output logic read_last,
    output logic read_drain,
    output logic read_drop_end,  // last read of a frame drained whole
    output logic read_tentative,  // data read of a frame not started, neither counted nor freed
    output logic read_count_only,  // count of a cell read while tentative, no data and no link
    output logic [3:0] read_fanout,
    output logic [kt_pkg::LEN_W-1:0] read_len,
    output logic [kt_pkg::PORT_W-1:0] read_src_port,
    output kt_pkg::tclass_t read_tclass,
    output kt_pkg::reason_e read_reason,
    output kt_pkg::tclass_t read_queue_class,
    // free of a unicast cell read while tentative
    output logic free_request,
    output logic [CELL_ID_W-1:0] free_cell,
    output kt_pkg::tclass_t free_class,
    input logic free_grant,
    // link of the last read
    input logic link_valid,
    input logic [CELL_ID_W-1:0] link_cell,
    // stream flow control and link state
    input logic credit,
    input logic port_down,
    input logic in_flight,  // a read of this stream past issue
    output logic abort_beat
);

  import kt_pkg::*;

  localparam int unsigned LEFT_W = $clog2(MAX_FRAME_CELLS + 1);
  localparam int unsigned CREDIT_W = $clog2(TX_CELL_CREDITS + 1);
  localparam int unsigned HELD_W = $clog2(TX_CELL_CREDITS + 1);
  localparam int unsigned SHORT_CELLS = 2;  // cells at the sink that make a started frame urgent

  typedef struct packed {
    logic [CELL_ID_W-1:0] cell_id;
    logic [LEN_W-1:0]     len;
    logic [3:0]           fanout;
    logic [PORT_W-1:0]    src_port;
    tclass_t              tclass;
    reason_e              reason;
    tclass_t              queue_class;
  } frame_t;

  // CURRENT AND NEXT FRAME
  frame_t cur_q;
  logic cur_valid_q;
  logic cur_started_q;
  logic [LEFT_W-1:0] cur_left_q;  // reads not yet issued
  logic cur_first_q;
  logic cur_link_wait_q;
  logic cur_drop_q;  // first cell was drained, so the reader owns the frame's end
  frame_t next_q;
  logic next_valid_q;
  logic next_started_q;
  logic tentative_q;  // a frame picked and neither started nor given back
  tclass_t tentative_class_q;

  // CELLS READ WHILE TENTATIVE
  logic [CELL_ID_W-1:0] held_cell_q[TX_CELL_CREDITS];
  logic [HELD_W-1:0] held_count_q;
  logic held_release_q;  // frame started, the held cells are being counted
  logic [3:0] held_fanout_q;
  tclass_t held_class_q;

  // FLOW CONTROL AND MODE
  logic [CREDIT_W-1:0] credits_q;
  logic drain_q;
  logic abort_pending_q;
  logic abort_drain_q;  // the abort comes from a link drop
  logic abort_sent_q;  // the abort beat is at the sink
  logic down_seen_q;
  logic pop_pending_q;
  tclass_t pop_class_q;
  logic refused_q;
  logic release_turn_q;  // kind of the request made last cycle

  frame_t load_frame;
  frame_t start_frame;
  logic last_read;
  logic start_new;
  logic take_load;
  logic load_started;
  logic confirm;
  logic give_back;
  logic request_read;
  logic request_release;
  logic release_grant;
  logic data_grant;
  logic held_pop;
  logic held_push;
  logic abort_now;
  logic drain_exit;
  logic drain_next;
  logic [LEFT_W-1:0] start_left;

  function automatic logic [LEFT_W-1:0] cells_of(input logic [LEN_W-1:0] len);
    return LEFT_W'(len[LEN_W-1:6]) + LEFT_W'(len[5:0] != '0);
  endfunction

  assign load_frame = '{
          cell_id: load_cell,
          len: load_len,
          fanout: load_fanout,
          src_port: load_src_port,
          tclass: load_tclass,
          reason: load_reason,
          queue_class: load_queue_class
      };

  // TENTATIVE FRAME
  // A stream has at most one tentative frame, because a pick needs the one before started.
  // It stays tentative after its last read until the sink decides. The sink may still start
  // it in the cycle the abort beat reaches it, so the frame is given back only after that.
  assign confirm = start && tentative_q;
  assign give_back = abort_sent_q && tentative_q && !start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tentative_q <= 1'b0;
    end else if ((load && !load_started) || confirm || give_back) begin
      tentative_q <= load && !load_started;
    end
  end

  always_ff @(posedge clk) begin
    if (load && !load_started) begin
      tentative_class_q <= load_queue_class;
    end
  end

  // REQUEST
  // A tentative frame reads only once the cells held for the frame before are counted, since
  // both use one list.
  assign request_release = held_release_q && (held_count_q != '0) &&
      (held_fanout_q != 4'd1) && !abort_pending_q;
  assign request_read = cur_valid_q && !cur_link_wait_q && !abort_pending_q && !abort_sent_q &&
      (drain_q || ((credits_q != '0) &&
      (cur_started_q || (!held_release_q && (held_count_q != HELD_W'(TX_CELL_CREDITS))))));
  assign request = request_release || request_read;

  // A started frame's data read is urgent while the sink holds SHORT_CELLS cells or fewer,
  // and the count-only reads of its held cells always are, because they go first. The terms
  // of request_read are repeated flat to keep the arbiter's path short.
  assign request_urgent = !drain_q && (request_release || (cur_valid_q && cur_started_q &&
      !cur_link_wait_q && !abort_pending_q && !abort_sent_q &&
      (credits_q >= CREDIT_W'(TX_CELL_CREDITS - SHORT_CELLS))));
  assign request_data = !request_release && request_read && !drain_q;
  assign request_cell = request_release ? held_cell_q[0] : cur_q.cell_id;

  assign want = !next_valid_q && !tentative_q && !pop_pending_q &&
      (!cur_valid_q || (cur_left_q <= LEFT_W'(2)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_turn_q <= 1'b0;
    end else if (request) begin
      release_turn_q <= request_release;
    end
  end

  // READ DETAILS
  // A grant answers the request of the cycle before, so the read takes that request's kind.
  assign release_grant = grant && release_turn_q;
  assign data_grant = grant && !release_turn_q;
  assign last_read = cur_left_q == LEFT_W'(1);
  assign read_count_only = release_turn_q;
  assign read_cell = release_turn_q ? held_cell_q[0] : cur_q.cell_id;
  assign read_first = !release_turn_q && cur_first_q;
  assign read_last = !release_turn_q && last_read;
  assign read_drain = release_turn_q || drain_q;
  assign read_drop_end = !release_turn_q && last_read && drain_q && (cur_first_q || cur_drop_q);
  assign read_tentative = !release_turn_q && !cur_started_q;
  assign read_fanout = release_turn_q ? held_fanout_q : cur_q.fanout;
  assign read_len = cur_q.len;
  assign read_src_port = cur_q.src_port;
  assign read_tclass = cur_q.tclass;
  assign read_reason = cur_q.reason;
  assign read_queue_class = release_turn_q ? held_class_q : cur_q.queue_class;

  // FRAME SEQUENCE
  // A pick goes straight to the current frame when the reader is idle or issues the last
  // read of its current frame in the same cycle. A pick in drain mode is the frame's start.
  assign start_new = !cur_valid_q || (data_grant && last_read) ||
      (give_back && cur_valid_q && !cur_started_q);
  assign take_load = load && start_new;
  assign start_frame = take_load ? load_frame : next_q;
  assign start_left = cells_of(start_frame.len);
  assign load_started = drain_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q     <= 1'b0;
      cur_started_q   <= 1'b0;
      cur_link_wait_q <= 1'b0;
      cur_first_q     <= 1'b0;
      cur_drop_q      <= 1'b0;
      cur_left_q      <= '0;
    end else if (start_new && (take_load || next_valid_q || cur_valid_q)) begin
      cur_valid_q     <= take_load || (next_valid_q && !(give_back && !next_started_q));
      cur_started_q   <= take_load ? load_started : next_started_q;
      cur_link_wait_q <= 1'b0;
      cur_first_q     <= 1'b1;
      cur_drop_q      <= 1'b0;
      cur_left_q      <= start_left;
    end else begin
      if (confirm && cur_valid_q) begin
        cur_started_q <= 1'b1;
      end
      if (data_grant) begin
        cur_link_wait_q <= 1'b1;
        cur_first_q     <= 1'b0;
        cur_drop_q      <= cur_first_q ? drain_q : cur_drop_q;
        cur_left_q      <= cur_left_q - 1'b1;
      end else if (link_valid) begin
        cur_link_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_new && (take_load || next_valid_q)) begin
      cur_q <= start_frame;
    end else if (link_valid) begin
      cur_q.cell_id <= link_cell;
    end
  end

  // A tentative next frame can only be given back by a link drop, before any read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid_q   <= 1'b0;
      next_started_q <= 1'b0;
    end else if (load && !start_new) begin
      next_valid_q   <= 1'b1;
      next_started_q <= load_started;
    end else if ((start_new && next_valid_q) || (give_back && next_valid_q && !next_started_q)) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load && !start_new) begin
      next_q <= load_frame;
    end
  end

  // POP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_pending_q <= 1'b0;
    end else if (confirm || (load && load_started)) begin
      pop_pending_q <= 1'b1;
    end else if (pop_grant) begin
      pop_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (confirm) begin
      pop_class_q <= tentative_class_q;
    end else if (load && load_started) begin
      pop_class_q <= load_queue_class;
    end
  end

  assign pop_request = pop_pending_q;
  assign pop_now = confirm;
  assign pop_class = pop_pending_q ? pop_class_q : tentative_class_q;

  // HELD CELLS
  // Cells read while the frame was tentative are counted once it starts: a unicast cell is
  // freed in a spare slot of the free output, a shared cell takes a count-only read.
  assign held_push = data_grant && !cur_started_q;
  assign held_pop = release_grant || free_grant;
  assign free_request = held_release_q && (held_count_q != '0) && (held_fanout_q == 4'd1);
  assign free_cell = held_cell_q[0];
  assign free_class = held_class_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count_q   <= '0;
      held_release_q <= 1'b0;
    end else if (held_push || held_pop || confirm || give_back || held_release_q) begin
      // While the cells of the frame before are counted, the list is not the given-back
      // frame's, because that frame has not read yet.
      if (give_back && !held_release_q) begin
        held_count_q <= '0;
      end else if (held_push) begin
        held_count_q <= held_count_q + 1'b1;
      end else if (held_pop) begin
        held_count_q <= held_count_q - 1'b1;
      end
      if (confirm) begin
        held_release_q <= 1'b1;
      end else if (held_release_q && (held_count_q == HELD_W'(held_pop))) begin
        held_release_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_push) begin
      held_cell_q[held_count_q[HELD_W-2:0]] <= cur_q.cell_id;
      held_fanout_q <= cur_q.fanout;
      held_class_q <= cur_q.queue_class;
    end else if (held_pop) begin
      for (int index = 0; index < TX_CELL_CREDITS - 1; index++) begin
        held_cell_q[index] <= held_cell_q[index+1];
      end
    end
  end

  // CREDITS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(TX_CELL_CREDITS);
    end else if (credit != (data_grant && !drain_q)) begin
      credits_q <= credit ? credits_q + 1'b1 : credits_q - 1'b1;
    end
  end

  // REFUSAL AND LINK DOWN
  // The abort beat waits until every read already issued for this stream has reached the
  // sink, so the sink drops those cells with the rest. A refusal gives the tentative frame
  // back and leaves its queue and cells alone. A link drop gives back a tentative frame the
  // same way and drains the rest. A port that comes back up leaves drain mode only with no
  // frame in the reader, because a frame picked in drain mode has already left its queue.
  // Streams leave reset in drain mode as if their port had been down, which sends no abort
  // beat to an empty sink.
  assign abort_now = abort_pending_q && !grant && !in_flight;
  assign drain_exit = drain_q && !abort_pending_q && !abort_sent_q && !port_down && !grant &&
      !cur_valid_q && !next_valid_q;
  assign drain_next = (abort_now && abort_drain_q) || (drain_q && !drain_exit);
  assign abort_beat = abort_now;
  assign refused = refused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_seen_q     <= 1'b1;
      abort_pending_q <= 1'b0;
      abort_drain_q   <= 1'b0;
      drain_q         <= 1'b1;
      refused_q       <= 1'b0;
      abort_sent_q    <= 1'b0;
    end else begin
      if (abort_now || abort_sent_q) begin
        abort_sent_q <= abort_now;
      end
      if (port_down != down_seen_q) begin
        down_seen_q <= port_down;
      end
      if ((port_down && !down_seen_q) || (refuse && tentative_q)) begin
        abort_pending_q <= 1'b1;
      end else if (abort_now) begin
        abort_pending_q <= 1'b0;
      end
      if (port_down && !down_seen_q) begin
        abort_drain_q <= 1'b1;
      end else if (abort_now) begin
        abort_drain_q <= 1'b0;
      end
      if (drain_q != drain_next) begin
        drain_q <= drain_next;
      end
      if (give_back || refused_q) begin
        refused_q <= give_back;
      end
    end
  end

endmodule

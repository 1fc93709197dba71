// Formal harness of one stream reader, with a deciding sink and a model of held cells.
module kt_fv_eg_reader #(
    parameter int unsigned CELL_ID_W  = 2,
    parameter int unsigned MAX_CELLS  = 4,
    parameter int unsigned MAX_FANOUT = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            load_request,
    input logic            [CELL_ID_W-1:0] load_cell,
    input logic            [          8:0] load_octets,
    input logic            [          3:0] load_fanout,
    input kt_pkg::tclass_t                 load_queue_class,
    input logic                            start_request,
    input logic                            refuse_request,
    input logic                            grant_request,
    input logic                            free_grant_request,
    input logic                            pop_grant_request,
    input logic                            credit_request,
    input logic                            port_down,
    input logic            [CELL_ID_W-1:0] link_cell
);

  import kt_pkg::*;

  localparam int unsigned HELD = TX_CELL_CREDITS;
  localparam int unsigned LEFT_W = $clog2(MAX_FRAME_CELLS + 1);
  localparam int unsigned SINK_W = 4;

  typedef logic [CELL_ID_W-1:0] cell_t;
  typedef logic [LEFT_W-1:0] left_t;

  function automatic left_t cells_of(input logic [LEN_W-1:0] len);
    return LEFT_W'(len[LEN_W-1:6]) + LEFT_W'(len[5:0] != '0);
  endfunction

  // READER
  logic                 load;
  logic                 want;
  logic                 start;
  logic                 refuse;
  logic                 refused;
  logic                 pop_request;
  logic                 pop_now;
  tclass_t              pop_class;
  logic                 pop_grant;
  logic                 request;
  logic                 request_data;
  logic                 request_urgent;
  cell_t                request_cell;
  logic                 grant;
  cell_t                read_cell;
  logic                 read_first;
  logic                 read_last;
  logic                 read_drain;
  logic                 read_drop_end;
  logic                 read_tentative;
  logic                 read_count_only;
  logic    [       3:0] read_fanout;
  logic    [ LEN_W-1:0] read_len;
  logic    [PORT_W-1:0] read_src_port;
  tclass_t              read_tclass;
  reason_e              read_reason;
  tclass_t              read_queue_class;
  logic                 free_request;
  cell_t                free_cell;
  tclass_t              free_class;
  logic                 free_grant;
  logic                 link_valid;
  logic                 credit;
  logic                 in_flight;
  logic                 abort_beat;
  logic    [ LEN_W-1:0] load_len;

  assign load_len = LEN_W'(load_octets);

  kt_bm_eg_reader #(
      .CELL_ID_W(CELL_ID_W)
  ) u_reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (load),
      .load_cell       (load_cell),
      .load_len        (load_len),
      .load_fanout     (load_fanout),
      .load_src_port   ('0),
      .load_tclass     ('0),
      .load_reason     (RSN_FORWARD),
      .load_queue_class(load_queue_class),
      .want            (want),
      .start           (start),
      .refuse          (refuse),
      .refused         (refused),
      .pop_request     (pop_request),
      .pop_now         (pop_now),
      .pop_class       (pop_class),
      .pop_grant       (pop_grant),
      .request         (request),
      .request_data    (request_data),
      .request_urgent  (request_urgent),
      .request_cell    (request_cell),
      .grant           (grant),
      .read_cell       (read_cell),
      .read_first      (read_first),
      .read_last       (read_last),
      .read_drain      (read_drain),
      .read_drop_end   (read_drop_end),
      .read_tentative  (read_tentative),
      .read_count_only (read_count_only),
      .read_fanout     (read_fanout),
      .read_len        (read_len),
      .read_src_port   (read_src_port),
      .read_tclass     (read_tclass),
      .read_reason     (read_reason),
      .read_queue_class(read_queue_class),
      .free_request    (free_request),
      .free_cell       (free_cell),
      .free_class      (free_class),
      .free_grant      (free_grant),
      .link_valid      (link_valid),
      .link_cell       (link_cell),
      .credit          (credit),
      .port_down       (port_down),
      .in_flight       (in_flight),
      .abort_beat      (abort_beat)
  );

  // NEIGHBOURS
  // The scheduler picks only while the reader wants, the arbiter grants a request of the
  // cycle before and never the same stream twice in a row, the free merge and the pop
  // register answer as in kt_bm_egress (a pop as early as the cycle after its start), and
  // links return three cycles after a data read that is not the frame's last. The sink
  // returns a credit only for a cell it holds, and decides once on each frame whose first
  // cell was read, at any time from the cycle after.
  logic              request_q;
  logic              grant_q;
  logic              pop_request_q;
  logic              pop_now_q;
  logic              pop_grant_q;
  logic [       2:0] flight_q;
  logic [       2:0] link_q;
  logic [       3:0] arrive_q;
  logic [SINK_W-1:0] sink_cells_q;
  logic              data_grant;

  assign data_grant = grant && !read_count_only;
  assign load = load_request && want && (load_octets != '0) && (cells_of(
      load_len
  ) <= left_t'(MAX_CELLS)) && (load_fanout != '0) && (load_fanout <= 4'(MAX_FANOUT));
  assign grant = grant_request && request_q && !grant_q;
  assign free_grant = free_grant_request && free_request;
  assign pop_grant = pop_grant_request && (pop_request_q || pop_now_q) && !pop_grant_q;
  assign credit = credit_request && (sink_cells_q != '0);
  assign in_flight = |flight_q;
  assign link_valid = link_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q     <= 1'b0;
      grant_q       <= 1'b0;
      pop_request_q <= 1'b0;
      pop_now_q     <= 1'b0;
      pop_grant_q   <= 1'b0;
      flight_q      <= '0;
      link_q        <= '0;
      arrive_q      <= '0;
      sink_cells_q  <= '0;
    end else begin
      request_q     <= request;
      grant_q       <= grant;
      pop_request_q <= pop_request;
      pop_now_q     <= pop_now;
      pop_grant_q   <= pop_grant;
      flight_q      <= {flight_q[1:0], grant};
      link_q        <= {link_q[1:0], data_grant && !read_last};
      arrive_q      <= {arrive_q[2:0], data_grant && !read_drain};
      sink_cells_q  <= sink_cells_q + SINK_W'(arrive_q[3]) - SINK_W'(credit);
    end
  end

  // LINK STATE
  logic          down_seen_q;
  logic          link_drop;
  logic          link_due_q;
  logic          refuse_due_q;
  logic          beat_q;  // the abort beat is at the sink
  logic          sink_dropped_q;
  logic          drain_q;
  logic          drain_now;
  logic          drain_exit;
  logic          holds_frame;

  // FRAME MODEL
  // The open frame is the one picked last and not given back. The frame before it was
  // popped and may still have reads left, which come first. It stays when the open frame
  // is given back, which a link drop can do before its reads. The reader drops a refused
  // frame a cycle before it reports it, so a pick can come with the report. Cells read
  // while the open frame is not started are kept in read order, and those of a started
  // frame are released. A frame picked in drain mode counts as started at its pick.
  logic          open_q;  // picked and not given back
  logic          open_popped_q;
  logic          refuse_q;
  logic          open_read_q;  // first cell read, the sink may decide
  logic          open_start_q;  // the sink started it
  logic          open_refuse_q;  // the sink refused it
  logic          open_drained_q;  // picked in drain mode
  logic          open_link_back_q;  // a link-drop abort beat came while it was tentative
  left_t         open_left_q;
  logic    [3:0] open_fanout_q;
  tclass_t       open_class_q;
  left_t         prior_left_q;  // reads left of the frame before, already popped
  logic          prior_fresh_q;  // the frame before has had no read, picked in drain mode
  logic    [3:0] prior_fanout_q;
  tclass_t       prior_class_q;
  cell_t         held_q                                                                   [HELD];
  logic    [2:0] held_count_q;
  logic    [2:0] release_count_q;  // oldest held cells, of a started frame
  logic    [3:0] release_fanout_q;
  tclass_t       release_class_q;
  logic          decide;
  logic          prior_read;
  logic          open_read;
  logic          release_read;
  logic          release_free;
  logic          released;
  logic          held_push;
  left_t         owner_left;
  logic    [3:0] owner_fanout;
  tclass_t       owner_class;

  assign decide       = open_q && !open_popped_q && open_read_q && !open_start_q &&
      !open_refuse_q && !sink_dropped_q;
  assign start = start_request && decide;
  assign refuse = refuse_request && !start_request && decide;
  assign prior_read = data_grant && (prior_left_q != '0);
  assign open_read = data_grant && (prior_left_q == '0);
  assign release_read = grant && read_count_only;
  assign release_free = free_grant;
  assign released = release_read || release_free;
  assign held_push = open_read && !open_start_q;
  assign owner_left = prior_read ? prior_left_q : open_left_q;
  assign owner_fanout = prior_read ? prior_fanout_q : open_fanout_q;
  assign owner_class = prior_read ? prior_class_q : open_class_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q           <= 1'b0;
      open_popped_q    <= 1'b0;
      refuse_q         <= 1'b0;
      open_read_q      <= 1'b0;
      open_start_q     <= 1'b0;
      open_refuse_q    <= 1'b0;
      open_drained_q   <= 1'b0;
      open_link_back_q <= 1'b0;
      open_left_q      <= '0;
      prior_left_q     <= '0;
      prior_fresh_q    <= 1'b0;
      held_count_q     <= '0;
      release_count_q  <= '0;
    end else begin
      // reads
      if (prior_read) begin
        prior_left_q  <= prior_left_q - 1'b1;
        prior_fresh_q <= 1'b0;
      end
      if (open_read) begin
        open_left_q <= open_left_q - 1'b1;
        open_read_q <= 1'b1;
      end

      // held cells, popped at the front and pushed at the back
      if (held_push && released) begin
        for (int index = 0; index < HELD - 1; index++) begin
          held_q[index] <= held_q[index+1];
        end
        held_q[held_count_q-3'd1] <= read_cell;
      end else if (released) begin
        for (int index = 0; index < HELD - 1; index++) begin
          held_q[index] <= held_q[index+1];
        end
        held_count_q <= held_count_q - 1'b1;
      end else if (held_push) begin
        held_q[held_count_q[1:0]] <= read_cell;
        held_count_q <= held_count_q + 1'b1;
      end
      if (start) begin
        release_count_q  <= held_count_q + 3'(held_push) - 3'(released);
        release_fanout_q <= open_fanout_q;
        release_class_q  <= open_class_q;
      end else if (released) begin
        release_count_q <= release_count_q - 1'b1;
      end

      // decisions and outcomes
      if (start) begin
        open_start_q <= 1'b1;
      end
      refuse_q <= refuse;
      if (refuse) begin
        open_refuse_q <= 1'b1;
      end
      if (pop_grant) begin
        open_popped_q <= 1'b1;
      end
      if (abort_beat && link_due_q && open_q && !open_start_q) begin
        open_link_back_q <= 1'b1;
      end
      if (refused) begin
        open_q       <= 1'b0;
        open_left_q  <= '0;
        held_count_q <= release_count_q - 3'(released);
      end

      // a pick moves the popped frame before it to the prior slot
      if (load) begin
        open_q           <= 1'b1;
        open_popped_q    <= 1'b0;
        open_read_q      <= 1'b0;
        open_start_q     <= drain_now;
        open_refuse_q    <= 1'b0;
        open_drained_q   <= drain_now;
        open_link_back_q <= 1'b0;
        open_left_q      <= cells_of(load_len);
        open_fanout_q    <= load_fanout;
        open_class_q     <= load_queue_class;
        if (open_q && !refused) begin
          prior_left_q   <= open_left_q - left_t'(open_read);
          prior_fanout_q <= open_fanout_q;
          prior_fresh_q  <= !open_read_q && !open_read;
          prior_class_q  <= open_class_q;
        end
      end
    end
  end

  // LINK MODEL
  // The reader sees the port go down once, owes an abort beat for a link drop or a
  // refusal, and drains from the abort beat of a link drop until the port is up and it
  // holds no frame, and a frame given back is gone in the cycle it is reported. The sink
  // drops the frame at the beat and decides nothing after it.
  assign link_drop = port_down && !down_seen_q;
  assign holds_frame = (prior_left_q != '0) || (open_q && (open_left_q != '0) && !refused);
  assign drain_exit  = drain_q && !link_due_q && !refuse_due_q && !beat_q && !port_down &&
      !grant && !holds_frame;
  assign drain_now = (abort_beat && link_due_q) || (drain_q && !drain_exit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_seen_q    <= 1'b1;
      link_due_q     <= 1'b0;
      refuse_due_q   <= 1'b0;
      beat_q         <= 1'b0;
      sink_dropped_q <= 1'b0;
      drain_q        <= 1'b1;
    end else begin
      down_seen_q <= port_down;
      if (link_drop) begin
        link_due_q <= 1'b1;
      end else if (abort_beat) begin
        link_due_q <= 1'b0;
      end
      if (refuse) begin
        refuse_due_q <= 1'b1;
      end else if (abort_beat) begin
        refuse_due_q <= 1'b0;
      end
      beat_q <= abort_beat;
      if (load) begin
        sink_dropped_q <= 1'b0;
      end else if (beat_q) begin
        sink_dropped_q <= 1'b1;
      end
      drain_q <= drain_now;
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

  // The link stays up in the proof without link drops. The simulation drops it too.
`ifndef KT_FV_SIM
`ifndef KT_FV_LINK
  always_comb begin
    assume final (!port_down);
  end
`endif
`endif

  always_comb begin
    if (first_q) begin
      assume final (!rst_n);
    end else begin
      assume final (rst_n);
    end
  end

  // PROPERTIES
  logic release_ok;

  assign release_ok = (release_count_q != '0) && (held_count_q != '0) &&
      (release_fanout_q == 4'd1 ? release_free : release_read);

  always_comb begin
    if (!first_q) begin
      // one outcome per pick, the one the sink chose
      if (load) begin
        assert final (!open_q || open_popped_q || refused);
        assert final ((prior_left_q == '0) || !open_q || refused);
      end
      if (pop_grant) begin
        assert final (open_q && !open_popped_q && open_start_q);
        assert final (pop_class == open_class_q);
      end
      if (refused) begin
        assert final (open_q && !open_popped_q && !open_start_q);
        assert final (open_refuse_q || open_link_back_q);
      end
      if (abort_beat) begin
        assert final (link_due_q || refuse_due_q);
      end

      // reads stay inside their frame, and only reads of an unstarted frame are tentative
      if (data_grant) begin
        assert final (read_drain == drain_q);
        assert final (owner_left != '0);
        assert final (prior_read || open_q);
        assert final (prior_read || !open_refuse_q || refuse_q);
        assert final (read_tentative == (open_read && !open_start_q));
        assert final (read_first == (open_read ? !open_read_q : prior_fresh_q));
        assert final (read_last == (owner_left == left_t'(1)));
        assert final (read_fanout == owner_fanout);
        assert final (read_queue_class == owner_class);
      end

      // held cells are released once each, in read order, after their frame's start
      if (released) begin
        assert final (release_ok);
        assert final (!(release_read && release_free));
      end
      if (release_read) begin
        assert final (read_cell == held_q[0]);
        assert final (read_drain);
        assert final (read_fanout == release_fanout_q);
        assert final (read_queue_class == release_class_q);
      end
      if (release_free) begin
        assert final (free_cell == held_q[0]);
        assert final (free_class == release_class_q);
      end
      if (held_push) begin
        assert final (release_count_q == '0);
      end
      assert final (held_count_q <= 3'(HELD));
      assert final (release_count_q <= held_count_q);

      // an urgent request is one of the reader's requests, and never a drain
      if (request_urgent) begin
        assert final (request);
        assert final (!drain_q);
      end
    end
  end

`ifdef KT_FV_SIM
  // SIMULATION TWINS
  // The properties above as concurrent assertions, which the simulator runs.
  a_pick_after_outcome :
  assert property (@(posedge clk) disable iff (first_q)
      load |-> (!open_q || open_popped_q || refused) &&
      ((prior_left_q == '0) || !open_q || refused));

  a_pop_started :
  assert property (@(posedge clk) disable iff (first_q)
      pop_grant |-> open_q && !open_popped_q && open_start_q && (pop_class == open_class_q));

  a_refused_refuse :
  assert property (@(posedge clk) disable iff (first_q)
      refused |-> open_q && !open_popped_q && !open_start_q &&
      (open_refuse_q || open_link_back_q));

  a_abort_owed :
  assert property (@(posedge clk) disable iff (first_q) abort_beat |-> link_due_q || refuse_due_q);

  a_read_in_frame :
  assert property (@(posedge clk) disable iff (first_q)
      data_grant |-> (read_drain == drain_q) && (owner_left != '0) && (prior_read || open_q) &&
      (prior_read || !open_refuse_q || refuse_q));

  a_read_tentative :
  assert property (@(posedge clk) disable iff (first_q)
      data_grant |-> read_tentative == (open_read && !open_start_q));

  a_read_fields :
  assert property (@(posedge clk) disable iff (first_q)
      data_grant |-> (read_first == (open_read ? !open_read_q : prior_fresh_q)) &&
      (read_last == (owner_left == left_t'(1))) &&
      (read_fanout == owner_fanout) && (read_queue_class == owner_class));

  a_release_order :
  assert property (@(posedge clk) disable iff (first_q)
      released |-> release_ok && !(release_read && release_free));

  a_release_read :
  assert property (@(posedge clk) disable iff (first_q)
      release_read |-> (read_cell == held_q[0]) && read_drain &&
      (read_fanout == release_fanout_q) && (read_queue_class == release_class_q));

  a_release_free :
  assert property (@(posedge clk) disable iff (first_q)
      release_free |-> (free_cell == held_q[0]) && (free_class == release_class_q));

  a_tentative_after_release :
  assert property (@(posedge clk) disable iff (first_q) held_push |-> release_count_q == '0);

  a_held_range :
  assert property (@(posedge clk) disable iff (first_q)
      (held_count_q <= 3'(HELD)) && (release_count_q <= held_count_q));

  a_urgent_request :
  assert property (@(posedge clk) disable iff (first_q) request_urgent |-> request && !drain_q);
`endif

  // COVERAGE
  // The start and the refusal meet when a frame is picked while the held cells of the
  // started frame before it are still counted, and is then refused.
  logic overlap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overlap_q <= 1'b0;
    end else if (load) begin
      overlap_q <= release_count_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!first_q) begin
      cover (pop_grant);
      cover (refused);
      cover (release_read);
      cover (release_free);
      cover (start && held_push);
      cover (load && (prior_left_q != '0 || open_left_q != '0));
      cover (refused && overlap_q);
      cover (held_count_q == 3'(HELD));
`ifdef KT_FV_LINK
      cover (refused && open_link_back_q && !open_refuse_q);
      cover (start && beat_q && link_due_q == 1'b0 && open_link_back_q);
      cover (pop_grant && open_drained_q);
      cover (data_grant && read_drain && prior_read);
      cover (released && drain_q);
      cover (load && !drain_now && (drain_q || link_due_q));
`endif
    end
  end

endmodule

// Unit testbench of the buffer manager with the egress scheduler, against its own queue model.
`timescale 1ps / 1ps

module kt_bm_tb_top #(
    parameter int unsigned NUM_PORTS = 6,
    parameter int unsigned NUM_CELLS = 16384
);
  import kt_pkg::*;
  import kt_bm_tb_pkg::*;

  localparam int unsigned NUM_CTX = 2 * NUM_PORTS + 1;
  localparam int unsigned CPU_CTX = 2 * NUM_PORTS;
  localparam int unsigned NUM_QUEUES = NUM_CLASSES * (NUM_PORTS + 1);
  localparam int unsigned NUM_DESC = NUM_CELLS;
  localparam int unsigned CLOCK_PS = 2778;
  localparam int unsigned WORD_PS = 6400;  // one 8-octet word at 10 Gb/s
  localparam int unsigned OCTET_PS = 800;
  localparam int unsigned WIRE_OVERHEAD = 24;  // FCS, IPG and preamble octets per frame
  localparam int unsigned ORDER_SLACK = 12;  // cycles within which completion order is open
  localparam int unsigned MAX_ERRORS_SHOWN = 20;
  localparam port_mask_t ALL_PORTS = port_mask_t'((1 << (NUM_PORTS + 1)) - 1);

  // SINK MODES
  localparam int unsigned SINK_RANDOM = 0;
  localparam int unsigned SINK_LINE = 1;
  localparam int unsigned SINK_STALL = 2;

  // REGISTER OFFSETS
  localparam int unsigned BM = 0;
  localparam int unsigned SCHED = 1;
  localparam int unsigned BM_STATUS = 'h0000;
  localparam int unsigned BM_FREE_CELLS = 'h0004;
  localparam int unsigned BM_FREE_DESC = 'h0008;
  localparam int unsigned BM_RESERVED_DESC = 'h000C;
  localparam int unsigned BM_RESERVE = 'h0010;
  localparam int unsigned BM_PORT_THRESHOLD = 'h0100;
  localparam int unsigned BM_PORT_CELLS = 'h0200;
  localparam int unsigned BM_CLASS_THRESHOLD = 'h0800;
  localparam int unsigned BM_CLASS_CELLS = 'h0C00;
  localparam int unsigned BM_DROP = 'h1000;
  localparam int unsigned BM_ADMIT_DROP = 'h2000;
  localparam int unsigned BM_TX_REFUSE = 'h3000;
  localparam int unsigned REFUSE_KINDS = 3;  // both streams of a port, eMAC, pMAC
  localparam int unsigned SCHED_QUEUE_MODE = 'h000;
  localparam int unsigned SCHED_MM_CTL = 'h040;
  localparam int unsigned SCHED_LINK_STATUS = 'h080;
  localparam int unsigned SCHED_QUEUE_STATUS = 'h100;

  // CLOCK AND RESET
  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #(CLOCK_PS / 2) core_clk = ~core_clk;

  longint cycle = 0;
  always @(posedge core_clk) cycle <= cycle + 1;

  // INTERFACES
  kt_frame_if ctx_if[NUM_CTX] ();
  kt_decision_if decision_if ();
  kt_frame_end_if frame_end_if[NUM_CTX] ();
  kt_verdict_if verdict_if ();
  kt_cell_if stream_if[NUM_CTX] ();
  kt_sched_if #(.NUM_PORTS(NUM_PORTS)) sched_if ();
  kt_reg_if reg_if[2] ();
  kt_mm_if mm_if[NUM_PORTS] ();

  logic [NUM_PORTS-1:0] port_up;
  logic init_done;

  // Context words
  logic ctx_valid[NUM_CTX];
  logic ctx_sof[NUM_CTX];
  logic ctx_eof[NUM_CTX];
  logic [WORD_W-1:0] ctx_data[NUM_CTX];
  logic [BYTES_W-1:0] ctx_bytes[NUM_CTX];
  rx_status_e ctx_status[NUM_CTX];
  logic [WORD_W-1:0] ctx_meta[NUM_CTX];

  // Decision bus
  logic dec_valid;
  logic [CTX_W-1:0] dec_ctx;
  logic [SEQ_W-1:0] dec_seq;
  port_mask_t dec_dest;
  tclass_t dec_tclass;
  reason_e dec_reason;
  logic dec_verdict_due;

  // Verdict bus
  logic verdict_valid;
  logic [CTX_W-1:0] verdict_ctx;
  logic [SEQ_W-1:0] verdict_seq;
  logic verdict_drop;
  verdict_reason_e verdict_reason;

  // End events
  logic end_valid[NUM_CTX];
  logic [SEQ_W-1:0] end_seq[NUM_CTX];
  logic [LEN_W-1:0] end_len[NUM_CTX];
  logic end_good[NUM_CTX];
  logic end_stored[NUM_CTX];

  // Stream sinks
  logic snk_credit[NUM_CTX];
  logic snk_done[NUM_CTX];
  logic snk_start[NUM_CTX];
  logic snk_refuse[NUM_CTX];
  logic cell_valid[NUM_CTX];
  logic cell_abort[NUM_CTX];
  logic cell_first[NUM_CTX];
  logic cell_last[NUM_CTX];
  logic [CELL_BYTES_W-1:0] cell_bytes[NUM_CTX];
  logic [LEN_W-1:0] cell_frame_len[NUM_CTX];
  logic [PORT_W-1:0] cell_src_port[NUM_CTX];
  tclass_t cell_tclass[NUM_CTX];
  reason_e cell_reason[NUM_CTX];
  logic [CELL_W-1:0] cell_data[NUM_CTX];
  logic [WORD_W-1:0] cell_meta[NUM_CTX];

  // Register buses
  logic reg_req[2];
  logic reg_we[2];
  logic [REG_OFFSET_W-1:0] reg_addr[2];
  logic [31:0] reg_wdata[2];
  logic reg_apply;
  logic reg_ack[2];
  logic reg_err[2];
  logic [31:0] reg_rdata[2];
  logic hold[NUM_PORTS];

  for (genvar index = 0; index < NUM_CTX; index++) begin : g_ctx
    assign ctx_if[index].valid = ctx_valid[index];
    assign ctx_if[index].sof = ctx_sof[index];
    assign ctx_if[index].eof = ctx_eof[index];
    assign ctx_if[index].data = ctx_data[index];
    assign ctx_if[index].bytes = ctx_bytes[index];
    assign ctx_if[index].status = ctx_status[index];
    assign ctx_if[index].meta = ctx_meta[index];

    assign stream_if[index].credit = snk_credit[index];
    assign stream_if[index].done = snk_done[index];
    assign stream_if[index].start = snk_start[index];
    assign stream_if[index].refuse = snk_refuse[index];
    assign cell_valid[index] = stream_if[index].valid;
    assign cell_abort[index] = stream_if[index].abort;
    assign cell_first[index] = stream_if[index].first;
    assign cell_last[index] = stream_if[index].last;
    assign cell_bytes[index] = stream_if[index].bytes;
    assign cell_frame_len[index] = stream_if[index].frame_len;
    assign cell_src_port[index] = stream_if[index].src_port;
    assign cell_tclass[index] = stream_if[index].tclass;
    assign cell_reason[index] = stream_if[index].reason;
    assign cell_data[index] = stream_if[index].data;
    assign cell_meta[index] = stream_if[index].meta;

    assign end_valid[index] = frame_end_if[index].valid;
    assign end_seq[index] = frame_end_if[index].seq;
    assign end_len[index] = frame_end_if[index].len;
    assign end_good[index] = frame_end_if[index].good;
    assign end_stored[index] = frame_end_if[index].stored;
  end

  assign decision_if.valid = dec_valid;
  assign decision_if.ctx = dec_ctx;
  assign decision_if.seq = dec_seq;
  assign decision_if.dest = dec_dest;
  assign decision_if.tclass = dec_tclass;
  assign decision_if.reason = dec_reason;
  assign decision_if.verdict_due = dec_verdict_due;

  assign verdict_if.valid = verdict_valid;
  assign verdict_if.ctx = verdict_ctx;
  assign verdict_if.seq = verdict_seq;
  assign verdict_if.drop = verdict_drop;
  assign verdict_if.reason = verdict_reason;
  assign verdict_if.edit = EDIT_NONE;
  assign verdict_if.rtag_seq = '0;
  assign verdict_if.tag_offset = 1'b0;

  for (genvar unit = 0; unit < 2; unit++) begin : g_reg
    assign reg_if[unit].req = reg_req[unit];
    assign reg_if[unit].we = reg_we[unit];
    assign reg_if[unit].addr = reg_addr[unit];
    assign reg_if[unit].wdata = reg_wdata[unit];
    assign reg_if[unit].wstrb = 4'hF;
    assign reg_if[unit].apply = reg_apply;
    assign reg_ack[unit] = reg_if[unit].ack;
    assign reg_err[unit] = reg_if[unit].err;
    assign reg_rdata[unit] = reg_if[unit].rdata;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_mm
    assign hold[port] = mm_if[port].hold;
  end

  // UNITS
  kt_bm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_DESC (NUM_DESC)
  ) u_bm (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .ctx_in    (ctx_if),
      .decision  (decision_if),
      .frame_end (frame_end_if),
      .verdict   (verdict_if),
      .stream_out(stream_if),
      .sched     (sched_if),
      .regs      (reg_if[BM]),
      .port_up   (port_up),
      .init_done (init_done)
  );

  // No gate list is armed here, so the schedule time only has to run.
  kt_time_if time_bus ();
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] gate_states;

  assign time_bus.now = '0;
  assign time_bus.step = 1'b0;
  assign time_bus.mark_toggle = 1'b0;
  assign time_bus.mark = '0;

  kt_egress_sched #(
      .NUM_PORTS(NUM_PORTS)
  ) u_sched (
      .core_clk   (core_clk),
      .core_rst_n (core_rst_n),
      .sched      (sched_if),
      .mm         (mm_if),
      .regs       (reg_if[SCHED]),
      .time_bus   (time_bus),
      .port_up    (port_up),
      .gate_states(gate_states)
  );

  // ERRORS
  int errors = 0;
  string test_name;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  // MODEL STATE
  frame_c frames[$];
  int ctx_pending[NUM_CTX][$];  // frames not yet started, per context
  int ctx_created[NUM_CTX];
  int ctx_starts[NUM_CTX];
  logic [SEQ_W-1:0] frame_seq[int];
  int decision_queue[NUM_CTX][$];  // started frames waiting for their decision
  int end_queue[NUM_CTX][$];  // started frames waiting for their end event
  int verdicts_owed[$];  // flagged frames after their end event, by deadline
  longint verdict_deadline[int];
  longint ctx_last_deadline[NUM_CTX];
  longint verdict_worst = 0;  // latest verdict after its end event
  int verdicts_given = 0;
  bit drivers_on = 1'b0;
  bit in_reset = 1'b1;  // set with the reset edge, so no process acts on the old outputs

  // configuration mirrored by the model
  int port_threshold[MAX_PORTS+1];
  int class_threshold[MAX_PORTS+1][NUM_CLASSES];
  // Occupancy as the model sees it: cells charged at admission less cells read at the
  // sinks. Exact only while no admitted frame is dropped later.
  longint charged[MAX_PORTS+1][NUM_CLASSES];
  longint released[MAX_PORTS+1][NUM_CLASSES];
  logic [NUM_CLASSES-1:0] marking[MAX_PORTS];  // active QUEUE_MODE, 1 = preemptable
  bit check_marking = 1'b1;
  bit admit_exact = 1'b1;
  bit allow_abort = 1'b0;
  longint expect_admit_drop[MAX_PORTS+1][NUM_CLASSES];
  longint expect_drain[MAX_PORTS+1];

  function automatic int ingress_port(int ctx);
    return (ctx == CPU_CTX) ? NUM_PORTS : ctx / 2;
  endfunction

  function automatic int stream_port(int stream);
    return (stream == CPU_CTX) ? NUM_PORTS : stream / 2;
  endfunction

  function automatic port_mask_t up_mask();
    port_mask_t mask;
    mask = '0;
    for (int port = 0; port < NUM_PORTS; port++) mask[port] = port_up[port];
    mask[NUM_PORTS] = 1'b1;
    return mask;
  endfunction

  // Meta word of a frame, given with its start. Words after the start carry noise.
  function automatic logic [WORD_W-1:0] meta_word(int id);
    logic [31:0] mix;
    mix = 32'(id) * 32'hC2B2_AE35;
    return {mix ^ 32'h5A5A_0F0F, ~32'(id)};
  endfunction

  function automatic int words_of(frame_c frame);
    if (frame.zero_tail) return frame.len / WORD_BYTES + 1;
    return (frame.len + WORD_BYTES - 1) / WORD_BYTES;
  endfunction

  // FRAME CREATION
  function automatic int add_frame(int ctx, int len, port_mask_t dest, int tclass, int gap = 0,
                                   int dec_delay = 2, rx_status_e status = RX_GOOD);
    frame_c frame;
    frame = new();
    frame.id = frames.size();
    frame.ctx = ctx;
    frame.ctx_seq = ctx_created[ctx]++;
    frame.len = len;
    frame.status = status;
    frame.gap = gap;
    frame.dec_delay = (dec_delay < 1) ? 1 : dec_delay;
    frame.dest = dest & ALL_PORTS;
    frame.tclass = tclass;
    frame.reason = (dest == '0) ?
        RSN_DROP_NO_DEST : ($countones(dest) > 1 ? RSN_FLOOD : RSN_FORWARD);
    if (ctx == CPU_CTX) frame.reason = RSN_CPU_INJECT;
    frame.refuse_reason = -1;
    frames.push_back(frame);
    ctx_pending[ctx].push_back(frame.id);
    return frame.id;
  endfunction

  // CONTEXT DRIVERS
  // A context in line-rate mode sends one word per 6.4 ns and leaves the FCS, IPG and
  // preamble time between frames. Otherwise words come with a chance of idle cycles.
  int drive_id[NUM_CTX];
  int open_id[NUM_CTX];  // frame sent without its end, closed by the next start
  int drive_word[NUM_CTX];
  int drive_wait[NUM_CTX];
  longint drive_next_ps[NUM_CTX];
  bit ctx_line_rate[NUM_CTX];
  int ctx_idle_percent[NUM_CTX];

  task automatic drivers_clear();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      drive_id[ctx] = -1;
      open_id[ctx] = -1;
      drive_word[ctx] = 0;
      drive_wait[ctx] = 0;
      drive_next_ps[ctx] = 0;
      ctx_pending[ctx].delete();
      decision_queue[ctx].delete();
      end_queue[ctx].delete();
      ctx_starts[ctx] = 0;
      ctx_valid[ctx] <= 1'b0;
      ctx_sof[ctx]   <= 1'b0;
      ctx_eof[ctx]   <= 1'b0;
    end
    dec_valid <= 1'b0;
    verdict_valid <= 1'b0;
    verdicts_owed.delete();
  endtask

  always @(posedge core_clk) begin
    longint now_ps;
    now_ps = cycle * CLOCK_PS;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      bit send;
      ctx_valid[ctx] <= 1'b0;
      ctx_sof[ctx]   <= 1'b0;
      ctx_eof[ctx]   <= 1'b0;
      if (!drivers_on || !core_rst_n) continue;

      if (drive_id[ctx] < 0 && ctx_pending[ctx].size() > 0) begin
        drive_id[ctx]   = ctx_pending[ctx].pop_front();
        drive_word[ctx] = 0;
        drive_wait[ctx] = frames[drive_id[ctx]].gap;
        if (drive_next_ps[ctx] < now_ps) drive_next_ps[ctx] = now_ps;
      end
      if (drive_id[ctx] < 0) continue;
      if (drive_wait[ctx] > 0) begin
        drive_wait[ctx]--;
        if (drive_next_ps[ctx] < now_ps) drive_next_ps[ctx] = now_ps;
        continue;
      end

      if (ctx_line_rate[ctx]) send = (now_ps >= drive_next_ps[ctx]);
      else send = (drive_word[ctx] == 0) || ($urandom_range(99) >= ctx_idle_percent[ctx]);

      if (send) begin
        frame_c frame;
        int words;
        int first_octet;
        int count;
        logic [WORD_W-1:0] data;
        frame = frames[drive_id[ctx]];
        words = words_of(frame);
        first_octet = drive_word[ctx] * WORD_BYTES;
        count = frame.len - first_octet;
        if (count > WORD_BYTES) count = WORD_BYTES;
        if (count < 0) count = 0;
        data = '0;
        for (int octet = 0; octet < count; octet++)
        data[8*octet+:8] = payload_octet(frame.id, first_octet + octet);

        ctx_valid[ctx]  <= 1'b1;
        ctx_data[ctx]   <= data;
        ctx_bytes[ctx]  <= BYTES_W'(count);
        ctx_status[ctx] <= RX_GOOD;
        ctx_meta[ctx]   <= (drive_word[ctx] == 0) ? meta_word(frame.id) : {$urandom, $urandom};
        if (drive_word[ctx] == 0) begin
          ctx_sof[ctx] <= 1'b1;
          frame.sof_cycle = cycle;
          frame.started = 1'b1;
          frame_seq[frame.id] = SEQ_W'(ctx_starts[ctx]);
          ctx_starts[ctx]++;
          decision_queue[ctx].push_back(frame.id);
          end_queue[ctx].push_back(frame.id);
          // the unit sees the end of an open frame at this start
          if (open_id[ctx] >= 0) begin
            frames[open_id[ctx]].eof_cycle = cycle;
            if (frames[open_id[ctx]].decided) predict(frames[open_id[ctx]]);
            open_id[ctx] = -1;
          end
        end
        drive_next_ps[ctx] += WORD_PS;
        drive_word[ctx]++;
        if (drive_word[ctx] == words) begin
          if (frame.no_eof) begin
            open_id[ctx] = frame.id;
          end else begin
            ctx_eof[ctx] <= 1'b1;
            ctx_status[ctx] <= frame.status;
            frame.eof_cycle = cycle;
            if (frame.decided) predict(frame);
          end
          drive_id[ctx] = -1;
          drive_next_ps[ctx] += (WIRE_OVERHEAD - (words * WORD_BYTES - frame.len)) * OCTET_PS;
        end
      end
    end
  end

  // DECISION DRIVER
  int decision_rr = 0;

  always @(posedge core_clk) begin
    dec_valid <= 1'b0;
    if (drivers_on && core_rst_n) begin
      for (int step = 0; step < NUM_CTX; step++) begin
        int ctx;
        ctx = (decision_rr + step) % NUM_CTX;
        if (decision_queue[ctx].size() > 0) begin
          frame_c frame;
          frame = frames[decision_queue[ctx][0]];
          if (frame.sof_cycle + frame.dec_delay <= cycle) begin
            void'(decision_queue[ctx].pop_front());
            dec_valid <= 1'b1;
            dec_ctx <= CTX_W'(ctx);
            dec_seq <= frame_seq[frame.id];
            dec_dest <= frame.dest;
            dec_tclass <= tclass_t'(frame.tclass);
            dec_reason <= frame.reason;
            dec_verdict_due <= frame.flagged;
            frame.dec_cycle = cycle;
            frame.decided = 1'b1;
            frame.up_at_decision = up_mask();
            if (frame.eof_cycle >= 0) predict(frame);
            decision_rr = ctx + 1;
            break;
          end
        end
      end
    end
  end

  // END EVENT MONITOR
  // Every start gets one event, in start order, in the cycle after the later of its last
  // word and the application of its decision. The unit sees a word one cycle after the
  // bench drives it and applies a decision three cycles after, through two cycles of
  // admission, hence the offsets 2 and 4. The stored bit is checked for frames that ended
  // good and whose outcome the model knows.
  always @(posedge core_clk) begin
    if (!in_reset && core_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (end_valid[ctx]) begin
          frame_c frame;
          int expect_len;
          bit expect_good;
          if (end_queue[ctx].size() == 0) begin
            fail($sformatf("end event on context %0d without a start", ctx));
            continue;
          end
          frame = frames[end_queue[ctx].pop_front()];
          frame.end_cycle = cycle;
          frame.end_stored = end_stored[ctx];
          expect_len = (frame.len > 2047) ? 2047 : frame.len;
          expect_good = (frame.status == RX_GOOD) && !frame.no_eof;
          if (end_seq[ctx] != frame_seq[frame.id])
            fail($sformatf("frame %0d: end event tag %0d, expected %0d", frame.id, end_seq[ctx],
                           frame_seq[frame.id]));
          if (int'(end_len[ctx]) != expect_len)
            fail($sformatf("frame %0d: end event length %0d, expected %0d", frame.id,
                           end_len[ctx], expect_len));
          if (end_good[ctx] != expect_good)
            fail($sformatf("frame %0d: end event good %0d", frame.id, end_good[ctx]));
          if (!frame.decided || frame.dec_cycle >= cycle)
            fail($sformatf("frame %0d: end event before its decision", frame.id));
          if (frame.eof_cycle < 0 || frame.eof_cycle >= cycle)
            fail($sformatf("frame %0d: end event before its last word", frame.id));
          else if (frame.decided && cycle != expect_end_cycle(frame))
            fail($sformatf("frame %0d: end event in cycle %0d, expected %0d", frame.id, cycle,
                           expect_end_cycle(frame)));
          if (!frame.loose && expect_good && (end_stored[ctx] != (frame.admitted != '0)))
            fail($sformatf("frame %0d: end event stored %0d, admitted %b", frame.id,
                           end_stored[ctx], frame.admitted));
          if (frame.expect_refused && end_stored[ctx])
            fail($sformatf("frame %0d refused at its start but stored", frame.id));
          if (frame.flagged) owe_verdict(frame);
        end
      end
    end
    give_verdict();
  end

  function automatic longint expect_end_cycle(frame_c frame);
    return (frame.eof_cycle + 2 > frame.dec_cycle + 4) ? frame.eof_cycle + 2 : frame.dec_cycle + 4;
  endfunction

  // VERDICT SOURCE
  // A flagged frame is answered at the latest in the cycle that its delay gives after the
  // end event. Verdicts are given one per cycle, earliest deadline first, each as late as
  // the later ones allow, and in end order per context. It runs in the monitor's process,
  // after the monitor, because a verdict due in the cycle of its end event was otherwise
  // given a cycle late whenever the simulator ran this process first.
  function automatic void owe_verdict(frame_c frame);
    longint deadline;
    int place;
    deadline = frame.end_cycle + frame.verdict_delay - 1;
    if (deadline <= ctx_last_deadline[frame.ctx]) deadline = ctx_last_deadline[frame.ctx] + 1;
    ctx_last_deadline[frame.ctx] = deadline;
    verdict_deadline[frame.id] = deadline;
    place = verdicts_owed.size();
    while (place > 0 && verdict_deadline[verdicts_owed[place-1]] > deadline) place--;
    verdicts_owed.insert(place, frame.id);
  endfunction

  task automatic give_verdict();
    verdict_valid <= 1'b0;
    if (!in_reset && core_rst_n && verdicts_owed.size() > 0) begin
      bit due;
      due = 1'b0;
      for (int rank = 0; rank < verdicts_owed.size(); rank++)
      if (verdict_deadline[verdicts_owed[rank]] - rank <= cycle) due = 1'b1;
      if (due) begin
        frame_c frame;
        frame = frames[verdicts_owed.pop_front()];
        verdict_valid <= 1'b1;
        verdict_ctx <= CTX_W'(frame.ctx);
        verdict_seq <= frame_seq[frame.id];
        verdict_drop <= frame.verdict_drop;
        verdict_reason <= frame.verdict_drop ? VERDICT_RED : VERDICT_PASS;
        frame.verdict_cycle = cycle;
        verdicts_given++;
        if (cycle - frame.end_cycle + 1 > verdict_worst) verdict_worst = cycle - frame.end_cycle + 1;
        if (cycle > verdict_deadline[frame.id])
          fail($sformatf("frame %0d: verdict %0d cycles after its end event, limit %0d",
                         frame.id, cycle - frame.end_cycle + 1,
                         verdict_deadline[frame.id] - frame.end_cycle + 1));
        if (frame.verdict_drop) verdict_drops(frame);
      end
    end
  endtask

  // A drop verdict of a frame the model had admitted makes it a verdict drop.
  function automatic void verdict_drops(frame_c frame);
    if (frame.loose || frame.must_drop || frame.admitted == '0) return;
    for (int port = 0; port <= NUM_PORTS; port++)
    if (frame.admitted[port])
      charged[port][frame.tclass] -= (frame.len + CELL_BYTES - 1) / CELL_BYTES;
    frame.admitted = '0;
    frame.must_drop = 1'b1;
    frame.drop_reasons = 1 << DROP_VERDICT;
  endfunction

  function automatic longint port_cells(int port);
    longint cells;
    cells = 0;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++)
    cells += charged[port][tclass] - released[port][tclass];
    return cells;
  endfunction

  // ADMISSION MODEL
  // Outcome of a frame from its decision, the link state and the thresholds. A frame whose
  // end and decision fall within a few cycles of each other may count under either reason.
  function automatic void predict(frame_c frame);
    port_mask_t admitted;
    longint distance;
    bit ahead;
    bit close;
    bit bad_end;
    int refused;
    if (frame.loose) return;
    if (frame.expect_refused) begin
      frame.admitted = '0;
      frame.must_drop = 1'b1;
      frame.drop_reasons = 1 << frame.refuse_reason;
      return;
    end

    admitted = '0;
    for (int port = 0; port <= NUM_PORTS; port++) begin
      if (frame.dest[port] && frame.up_at_decision[port] && port_cells(
              port
          ) < port_threshold[port] && charged[port][frame.tclass] - released[port][frame.tclass] <
              class_threshold[port][frame.tclass])
        admitted[port] = 1'b1;
    end
    refused = $countones(frame.dest & ~admitted);
    bad_end = (frame.status != RX_GOOD) || frame.no_eof;
    distance = (frame.eof_cycle < 0) ? -1000 : frame.dec_cycle - frame.eof_cycle;
    ahead = (distance < -3);
    close = (distance >= -3 && distance <= 3);

    frame.drop_reasons = 0;
    if (frame.len > MAX_FRAME_CELLS * CELL_BYTES) begin
      frame.drop_reasons = 1 << DROP_TRUNC;
      if (frame.dest == '0) frame.drop_reasons |= 1 << DROP_DECISION;
      else if (admitted == '0) frame.drop_reasons |= 1 << DROP_ADMIT;
      if (refused > 0) admit_exact = 1'b0;
    end else if (bad_end) begin
      if (!ahead) frame.drop_reasons |= 1 << DROP_RX;
      if (ahead || close) begin
        if (frame.dest == '0) frame.drop_reasons |= 1 << DROP_DECISION;
        else if (admitted == '0) frame.drop_reasons |= 1 << DROP_ADMIT;
        else frame.drop_reasons |= 1 << DROP_RX;
      end
      if (close && refused > 0) admit_exact = 1'b0;
    end else if (frame.dest == '0) begin
      frame.drop_reasons = 1 << DROP_DECISION;
    end else if (admitted == '0) begin
      frame.drop_reasons = 1 << DROP_ADMIT;
    end
    if (!bad_end || ahead) begin
      for (int port = 0; port <= NUM_PORTS; port++)
      if (frame.dest[port] && !admitted[port]) expect_admit_drop[port][frame.tclass]++;
    end
    frame.must_drop = (frame.drop_reasons != 0);
    frame.admitted  = frame.must_drop ? '0 : admitted;
    for (int port = 0; port <= NUM_PORTS; port++)
    if (frame.admitted[port])
      charged[port][frame.tclass] += (frame.len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  // SINKS
  int sink_mode[NUM_CTX];
  int sink_percent[NUM_CTX];
  longint sink_next_ps[NUM_CTX];
  bit held_last[NUM_CTX][$];
  int held_id[NUM_CTX][$];
  int held_bytes[NUM_CTX][$];
  int sink_credits_owed[NUM_CTX];
  int sink_dones_owed[NUM_CTX];
  int sink_frames_open[NUM_CTX];
  bit sink_busy[NUM_CTX];  // a frame between first and last
  int sink_id[NUM_CTX];
  int sink_offset[NUM_CTX];
  int sink_aborts[NUM_CTX];
  int sink_frames[NUM_CTX];
  longint sink_last_activity = 0;
  bit held_started[NUM_CTX][$];
  bit tentative_valid[NUM_CTX];  // a frame at the sink neither started nor refused
  bit tentative_refusing[NUM_CTX];  // refused, waiting for its abort beat
  longint tentative_refuse_cycle[NUM_CTX];
  int tentative_id[NUM_CTX];
  int tentative_cells[NUM_CTX];
  int tentative_total[NUM_CTX];
  int tentative_wait[NUM_CTX];
  longint tentative_first_cycle[NUM_CTX];
  longint tentative_second_cycle[NUM_CTX];
  int sink_start_delay = 6;  // most cycles from ready to the start decision
  int sink_refuse_percent = 0;
  int sink_starts[NUM_CTX];
  int sink_refusals[NUM_CTX];
  int sink_refused_whole[NUM_CTX];
  int sink_refused_multicast[NUM_CTX];
  int sink_refused_cells[NUM_CTX];
  int sink_link_giveback[NUM_CTX];
  longint loop_prev_start[NUM_CTX];
  bit loop_backlog[NUM_CTX];
  bit sink_align[NUM_CTX];  // these streams start their frames together
  bit sink_hold_start[NUM_CTX];  // a ready frame waits and stays tentative
  bit sink_check_underrun = 1'b0;  // a line-rate sink fails if it runs dry inside a frame
  bit sink_wire_open[NUM_CTX];  // a started frame has cells on the wire and more to come
  int sink_underruns[NUM_CTX];
  longint loop_worst[NUM_CTX];
  int order_ctx[int];  // last ctx_seq delivered per context, port and class
  longint order_port[int];  // latest completion delivered per ingress port, port and class
  int deliveries[$];  // frame ids in delivery order, all streams

  task automatic sinks_clear();
    for (int stream = 0; stream < NUM_CTX; stream++) begin
      held_last[stream].delete();
      held_id[stream].delete();
      held_bytes[stream].delete();
      held_started[stream].delete();
      tentative_valid[stream] = 1'b0;
      tentative_refusing[stream] = 1'b0;
      loop_prev_start[stream] = -1;
      sink_align[stream] = 1'b0;
      sink_hold_start[stream] = 1'b0;
      sink_wire_open[stream] = 1'b0;
      sink_underruns[stream] = 0;
      sink_refusals[stream] = 0;
      sink_credits_owed[stream] = 0;
      sink_dones_owed[stream] = 0;
      sink_frames_open[stream] = 0;
      sink_busy[stream] = 1'b0;
      sink_next_ps[stream] = 0;
      snk_credit[stream] <= 1'b0;
      snk_done[stream]   <= 1'b0;
      snk_start[stream]  <= 1'b0;
      snk_refuse[stream] <= 1'b0;
    end
  endtask

  function automatic longint completion(frame_c frame);
    return (frame.eof_cycle > frame.dec_cycle) ? frame.eof_cycle : frame.dec_cycle;
  endfunction

  function automatic void first_cell(int stream, int id);
    frame_c frame;
    int port;
    int key;
    port  = stream_port(stream);
    frame = frames[id];
    if (frame.ctx < 0) begin
      fail($sformatf("frame %0d from before the reset reached port %0d", id, port));
      return;
    end
    if (frame.seen_first[port]) fail($sformatf("frame %0d reached port %0d twice", id, port));
    frame.seen_first[port] = 1'b1;
    if (frame.resend[port]) begin
      // a refused frame comes again, and the order checks saw it the first time
      frame.resend[port] = 1'b0;
      frame.resent[port] = 1'b1;
      return;
    end
    frame.first_cell_cycle[port] = cycle;
    if ($test$plusargs("TRACE_FRAMES"))
      $display(
          "[%0d] frame %0d ctx %0d at port %0d: sof %0d eof %0d decision %0d",
          cycle,
          id,
          frame.ctx,
          port,
          frame.sof_cycle,
          frame.eof_cycle,
          frame.dec_cycle
      );
    if (!frame.dest[port])
      fail($sformatf("frame %0d at port %0d, not in its mask %b", id, port, frame.dest));
    else if (!frame.loose && !frame.admitted[port])
      fail($sformatf(
           "frame %0d at port %0d, expected only at %b (drop reasons %b)",
           id,
           port,
           frame.admitted,
           frame.drop_reasons
           ));
    if (check_marking && port < NUM_PORTS && (stream % 2 != int'(marking[port][frame.tclass])))
      fail($sformatf(
           "frame %0d class %0d on stream %0d against marking %b",
           id,
           frame.tclass,
           stream,
           marking[port]
           ));

    // order per context, port and class
    key = (frame.ctx * (MAX_PORTS + 1) + port) * NUM_CLASSES + frame.tclass;
    if (order_ctx.exists(key) && order_ctx[key] >= frame.ctx_seq)
      fail($sformatf(
           "frame %0d (context %0d, #%0d) after #%0d to port %0d class %0d",
           id,
           frame.ctx,
           frame.ctx_seq,
           order_ctx[key],
           port,
           frame.tclass
           ));
    order_ctx[key] = frame.ctx_seq;

    // order per ingress port by completion
    key = (ingress_port(frame.ctx) * (MAX_PORTS + 1) + port) * NUM_CLASSES + frame.tclass;
    if (order_port.exists(key) && order_port[key] > completion(frame) + ORDER_SLACK)
      fail($sformatf(
           "frame %0d completed at %0d left after a frame completed at %0d",
           id,
           completion(
               frame
           ),
           order_port[key]
           ));
    if (!order_port.exists(key) || order_port[key] < completion(frame))
      order_port[key] = completion(frame);
  endfunction

  // A frame is tentative at its sink from its first cell until the sink starts or refuses
  // it. It is started once its first two cells (or all of a shorter frame) are held and no
  // cell of an earlier frame is left, after a random delay. A refused frame's cells are
  // dropped up to the abort beat, and the frame comes again later.
  always @(posedge core_clk) begin
    longint now_ps;
    bit align_go;
    now_ps = cycle * CLOCK_PS;

    // aligned streams start only once all of them hold a frame ready to start
    align_go = 1'b0;
    for (int stream = 0; stream < NUM_CTX; stream++) begin
      if (!sink_align[stream]) continue;
      align_go = 1'b1;
    end
    for (int stream = 0; stream < NUM_CTX; stream++) begin
      if (!sink_align[stream]) continue;
      if (!tentative_valid[stream] || tentative_refusing[stream] ||
          held_started[stream].size() == 0 || held_started[stream][0] ||
          tentative_cells[stream] < ((tentative_total[stream] < 2) ? tentative_total[stream] : 2))
        align_go = 1'b0;
    end

    for (int stream = 0; stream < NUM_CTX; stream++) begin
      int port;
      port = stream_port(stream);
      snk_credit[stream] <= 1'b0;
      snk_done[stream]   <= 1'b0;
      snk_start[stream]  <= 1'b0;
      snk_refuse[stream] <= 1'b0;
      if (in_reset) continue;

      // credit and done pulses
      if (sink_credits_owed[stream] > 0) begin
        snk_credit[stream] <= 1'b1;
        sink_credits_owed[stream]--;
      end
      if (sink_dones_owed[stream] > 0) begin
        snk_done[stream] <= 1'b1;
        sink_dones_owed[stream]--;
      end

      // cell leaves for the wire, only from a started frame
      if (held_last[stream].size() > 0 && held_started[stream][0] &&
          sink_credits_owed[stream] == 0) begin
        bit take;
        case (sink_mode[stream])
          SINK_LINE: take = (now_ps >= sink_next_ps[stream]);
          SINK_STALL: take = 1'b0;
          default: take = ($urandom_range(99) < sink_percent[stream]);
        endcase
        if (take) begin
          bit last;
          int id;
          last = held_last[stream].pop_front();
          id   = held_id[stream].pop_front();
          void'(held_started[stream].pop_front());
          // the wire went idle only if the cell came more than a cycle late
          if (sink_next_ps[stream] + CLOCK_PS < now_ps) sink_next_ps[stream] = now_ps;
          sink_next_ps[stream] += held_bytes[stream].pop_front() * OCTET_PS;
          sink_credits_owed[stream]++;
          sink_wire_open[stream] = !last;
          if (last) begin
            sink_dones_owed[stream]++;
            sink_frames_open[stream]--;
            sink_frames[stream]++;
            sink_next_ps[stream] += WIRE_OVERHEAD * OCTET_PS;
            if (id >= 0) begin
              if (frames[id].delivered[port])
                fail($sformatf("frame %0d twice at port %0d", id, port));
              frames[id].delivered[port] = 1'b1;
              deliveries.push_back(id);
            end
          end
        end
      end

      // the wire needs the next cell of its frame, and none is held
      if (sink_check_underrun && sink_mode[stream] == SINK_LINE && sink_wire_open[stream] &&
          now_ps > sink_next_ps[stream] + CLOCK_PS &&
          (held_last[stream].size() == 0 || !held_started[stream][0])) begin
        sink_underruns[stream]++;
        sink_wire_open[stream] = 1'b0;
        fail($sformatf("stream %0d ran dry inside frame %0d", stream, sink_id[stream]));
      end

      // cell arrives
      if (cell_valid[stream]) begin
        sink_last_activity = cycle;
        if (cell_abort[stream]) begin
          bit refusal_end;
          // A beat in the cycle of the refuse pulse cannot answer it, so it is an ordinary
          // abort and the refusal waits for the next one.
          refusal_end = tentative_refusing[stream] && (cycle >= tentative_refuse_cycle[stream] + 2);
          sink_aborts[stream]++;
          sink_credits_owed[stream] += held_last[stream].size();
          if (refusal_end) begin
            if (tentative_id[stream] >= 0) give_back(stream, tentative_id[stream]);
          end else begin
            for (int index = 0; index < held_id[stream].size(); index++)
            if (held_last[stream][index] && held_id[stream][index] >= 0 &&
                held_started[stream][index])
              frames[held_id[stream][index]].aborted[port] = 1'b1;
            if (sink_busy[stream] && sink_id[stream] >= 0 && !tentative_valid[stream])
              frames[sink_id[stream]].aborted[port] = 1'b1;
            // a tentative frame is given back by a link drop, and drained later
            if (tentative_valid[stream] && tentative_id[stream] >= 0) begin
              give_back(stream, tentative_id[stream]);
              sink_link_giveback[stream]++;
            end
            sink_dones_owed[stream] += sink_frames_open[stream];
            sink_frames_open[stream] = 0;
          end
          held_last[stream].delete();
          held_id[stream].delete();
          held_bytes[stream].delete();
          held_started[stream].delete();
          sink_busy[stream] = 1'b0;
          sink_wire_open[stream] = 1'b0;
          if (refusal_end || !tentative_refusing[stream]) begin
            tentative_valid[stream] = 1'b0;
            tentative_refusing[stream] = 1'b0;
          end
        end else if (tentative_refusing[stream]) begin
          // a cell of the refused frame still in flight
          if (held_last[stream].size() + sink_credits_owed[stream] >= TX_CELL_CREDITS)
            fail($sformatf("stream %0d sent a cell without credit", stream));
          if (cell_first[stream])
            fail($sformatf("stream %0d: a new frame before the abort beat of a refusal", stream));
          sink_refused_cells[stream]++;
          held_last[stream].push_back(cell_last[stream]);
          held_id[stream].push_back(-1);
          held_bytes[stream].push_back(int'(cell_bytes[stream]));
          held_started[stream].push_back(1'b0);
        end else begin
          int id;
          bit started;
          if (held_last[stream].size() + sink_credits_owed[stream] >= TX_CELL_CREDITS)
            fail($sformatf("stream %0d sent a cell without credit", stream));
          if (cell_first[stream]) begin
            if (sink_busy[stream]) fail($sformatf("stream %0d: first inside a frame", stream));
            if (tentative_valid[stream])
              fail($sformatf("stream %0d: a second frame before the first was started", stream));
            id = int'(cell_data[stream][31:0]);
            sink_busy[stream] = 1'b1;
            sink_offset[stream] = 0;
            if (id < 0 || id >= frames.size()) begin
              fail($sformatf("stream %0d: unknown frame id %0d", stream, id));
              id = -1;
            end else begin
              frame_c frame;
              frame = frames[id];
              first_cell(stream, id);
              if (int'(cell_frame_len[stream]) != frame.len)
                fail($sformatf(
                     "frame %0d length %0d, expected %0d", id, cell_frame_len[stream], frame.len));
              if (int'(cell_src_port[stream]) != ingress_port(frame.ctx))
                fail($sformatf(
                     "frame %0d source port %0d, expected %0d",
                     id,
                     cell_src_port[stream],
                     ingress_port(
                         frame.ctx
                     )
                     ));
              if (int'(cell_tclass[stream]) != frame.tclass)
                fail($sformatf(
                     "frame %0d class %0d, expected %0d", id, cell_tclass[stream], frame.tclass));
              if (cell_reason[stream] != frame.reason)
                fail($sformatf(
                     "frame %0d reason %0d, expected %0d", id, cell_reason[stream], frame.reason));
              if (cell_meta[stream] != meta_word(id))
                fail($sformatf(
                     "frame %0d meta %h, expected %h", id, cell_meta[stream], meta_word(id)));
            end
            sink_id[stream] = id;
            tentative_valid[stream] = 1'b1;
            tentative_id[stream] = id;
            tentative_cells[stream] = 0;
            tentative_total[stream] = (int'(cell_frame_len[stream]) + CELL_BYTES - 1) / CELL_BYTES;
            tentative_first_cycle[stream] = cycle;
            tentative_wait[stream] = (sink_start_delay > 0) ? $urandom_range(sink_start_delay) : 0;
          end else if (!sink_busy[stream]) begin
            fail($sformatf("stream %0d: cell outside a frame", stream));
            sink_id[stream] = -1;
          end
          id = sink_id[stream];
          started = !(tentative_valid[stream] && tentative_id[stream] == id);
          if (!started) tentative_cells[stream]++;
          if (!started && tentative_cells[stream] == 2) tentative_second_cycle[stream] = cycle;

          if (!cell_last[stream] && cell_bytes[stream] != CELL_BYTES_W'(CELL_BYTES))
            fail($sformatf("stream %0d: %0d octets in a middle cell", stream, cell_bytes[stream]));
          if (id >= 0) begin
            for (int octet = 0; octet < int'(cell_bytes[stream]); octet++) begin
              if (cell_data[stream][8*octet+:8] != payload_octet(
                      id, sink_offset[stream] + octet
                  )) begin
                fail($sformatf(
                     "frame %0d at port %0d: octet %0d is %h, expected %h",
                     id,
                     port,
                     sink_offset[stream] + octet,
                     cell_data[stream][8*octet+:8],
                     payload_octet(
                         id, sink_offset[stream] + octet
                     )
                     ));
                break;
              end
            end
          end
          sink_offset[stream] += int'(cell_bytes[stream]);
          if (id >= 0 && started) released[port][frames[id].tclass]++;
          if (cell_last[stream]) begin
            if (id >= 0 && sink_offset[stream] != frames[id].len)
              fail($sformatf(
                   "frame %0d at port %0d: %0d octets, expected %0d",
                   id,
                   port,
                   sink_offset[stream],
                   frames[id].len
                   ));
            sink_busy[stream] = 1'b0;
          end
          held_last[stream].push_back(cell_last[stream]);
          held_id[stream].push_back(cell_last[stream] ? id : -1);
          held_bytes[stream].push_back(int'(cell_bytes[stream]));
          held_started[stream].push_back(started);
        end
      end

      // start or refuse the tentative frame
      if (tentative_valid[stream] && !tentative_refusing[stream] && tentative_cells[stream] > 0 &&
          !held_started[stream][0]) begin
        bit ready;
        bit early;
        ready = tentative_cells[stream] >= ((tentative_total[stream] < 2) ? tentative_total[stream] : 2);
        early = !ready && sink_refuse_percent > 0 && $urandom_range(99) < 5;
        if (ready && tentative_wait[stream] > 0) begin
          tentative_wait[stream]--;
        end else if (ready && sink_hold_start[stream]) begin
          // held by the test
        end else if (ready && sink_align[stream] && !align_go) begin
          // wait for the other aligned streams
        end else if (ready || early) begin
          int id;
          id = tentative_id[stream];
          if (early || (sink_refuse_percent > 0 && $urandom_range(99) < sink_refuse_percent &&
                        (id < 0 || frames[id].refusals[port] < MAX_REFUSALS))) begin
            snk_refuse[stream] <= 1'b1;
            tentative_refusing[stream] = 1'b1;
            tentative_refuse_cycle[stream] = cycle;
            sink_refusals[stream]++;
            if (id >= 0) begin
              frames[id].refusals[port]++;
              if (tentative_cells[stream] == tentative_total[stream]) sink_refused_whole[stream]++;
              if (frames[id].dest != (port_mask_t'(1) << port)) sink_refused_multicast[stream]++;
            end
          end else begin
            snk_start[stream] <= 1'b1;
            tentative_valid[stream] = 1'b0;
            sink_frames_open[stream]++;
            sink_starts[stream]++;
            if (id >= 0) begin
              for (int index = 0; index < held_started[stream].size(); index++)
              if (!held_started[stream][index]) begin
                held_started[stream][index] = 1'b1;
                released[port][frames[id].tclass]++;
              end
            end else begin
              for (int index = 0; index < held_started[stream].size(); index++)
              held_started[stream][index] = 1'b1;
            end
            // loop from the start of the frame before to this one's first two cells
            if (loop_prev_start[stream] >= 0 && loop_prev_start[stream] < tentative_first_cycle[stream]) begin
              longint loop;
              loop = ((tentative_total[stream] < 2) ? tentative_first_cycle[stream] :
                  tentative_second_cycle[stream]) - loop_prev_start[stream];
              if (loop_backlog[stream] && loop > loop_worst[stream]) loop_worst[stream] = loop;
            end
            loop_prev_start[stream] = cycle;
          end
        end
      end
    end
  end

  // A frame given back at its sink is not counted as seen, so it may come again.
  function automatic void give_back(int stream, int id);
    int port;
    port = stream_port(stream);
    frames[id].seen_first[port] = 1'b0;
    frames[id].resend[port] = 1'b1;
  endfunction

  // REGISTER ACCESS
  task automatic reg_access(int unit, bit write, int addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited;
    @(posedge core_clk);
    reg_req[unit] <= 1'b1;
    reg_we[unit] <= write;
    reg_addr[unit] <= REG_OFFSET_W'(addr);
    reg_wdata[unit] <= wdata;
    @(posedge core_clk);
    reg_req[unit] <= 1'b0;
    waited = 0;
    while (!reg_ack[unit]) begin
      @(posedge core_clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("no ack from unit %0d at offset %h", unit, addr));
        rdata = '0;
        err   = 1'b1;
        return;
      end
    end
    rdata = reg_rdata[unit];
    err   = reg_err[unit];
  endtask

  task automatic reg_write(int unit, int addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit err;
    reg_access(unit, 1'b1, addr, wdata, rdata, err);
    if (err) fail($sformatf("write to unit %0d offset %h answered an error", unit, addr));
  endtask

  task automatic reg_read(int unit, int addr, output logic [31:0] rdata);
    bit err;
    reg_access(unit, 1'b0, addr, '0, rdata, err);
    if (err) fail($sformatf("read of unit %0d offset %h answered an error", unit, addr));
  endtask

  task automatic counter_read(int addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(BM, addr, low);
    reg_read(BM, addr + 4, high);
    value = longint'({high, low});
  endtask

  // A read that must answer SLVERR
  task automatic reg_read_error(int unit, int addr);
    logic [31:0] rdata;
    bit err;
    reg_access(unit, 1'b0, addr, '0, rdata, err);
    if (!err) fail($sformatf("read of unit %0d offset %h answered no error", unit, addr));
  endtask

  task automatic cfg_apply();
    @(posedge core_clk);
    reg_apply <= 1'b1;
    @(posedge core_clk);
    reg_apply <= 1'b0;
  endtask

  task automatic set_marking(int port, logic [NUM_CLASSES-1:0] mode);
    reg_write(SCHED, SCHED_QUEUE_MODE + 4 * port, 32'(mode));
  endtask

  task automatic apply_marking(logic [NUM_CLASSES-1:0] modes[MAX_PORTS]);
    for (int port = 0; port < NUM_PORTS; port++) set_marking(port, modes[port]);
    cfg_apply();
    for (int port = 0; port < NUM_PORTS; port++) marking[port] = modes[port];
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge core_clk);
  endtask

  // RESET
  task automatic reset_all(bit wait_init = 1'b1);
    drivers_on = 1'b0;
    in_reset   = 1'b1;
    core_rst_n <= 1'b0;
    drivers_clear();
    sinks_clear();
    reg_req[BM] <= 1'b0;
    reg_req[SCHED] <= 1'b0;
    reg_apply <= 1'b0;
    cycles(10);
    reset_model();
    core_rst_n <= 1'b1;
    in_reset   = 1'b0;
    drivers_on = 1'b1;
    if (wait_init) wait_init_done();
  endtask

  task automatic wait_init_done();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(posedge core_clk);
      waited++;
      if (waited > 4 * NUM_CELLS + 1000) begin
        fail("init_done never rose");
        return;
      end
    end
  endtask

  function automatic void reset_model();
    for (int port = 0; port <= MAX_PORTS; port++) begin
      port_threshold[port] = NUM_CELLS;
      expect_drain[port]   = 0;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        class_threshold[port][tclass] = NUM_CELLS;
        charged[port][tclass] = 0;
        released[port][tclass] = 0;
        expect_admit_drop[port][tclass] = 0;
      end
    end
    for (int port = 0; port < MAX_PORTS; port++) marking[port] = '0;
    order_ctx.delete();
    order_port.delete();
    // Frames offered before the reset are written off.
    foreach (frames[index]) begin
      frames[index].loose = 1'b1;
      frames[index].admitted = '0;
      frames[index].must_drop = 1'b0;
      frames[index].drop_reasons = 0;
      frames[index].ctx = -1;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_created[ctx] = 0;
      ctx_last_deadline[ctx] = 0;
    end
    for (int stream = 0; stream < NUM_CTX; stream++) begin
      sink_aborts[stream] = 0;
      sink_frames[stream] = 0;
    end
    admit_exact = 1'b1;
  endfunction

  // QUIESCENCE AND END CHECKS
  function automatic bit drivers_idle();
    for (int ctx = 0; ctx < NUM_CTX; ctx++)
    if (drive_id[ctx] >= 0 || ctx_pending[ctx].size() > 0 || decision_queue[ctx].size() > 0 ||
        open_id[ctx] >= 0 || end_queue[ctx].size() > 0)
      return 1'b0;
    if (verdicts_owed.size() > 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (frames[index]) begin
      if (frames[index].ctx >= 0 && !frames[index].loose)
        count += $countones(
            frames[index].admitted & ~frames[index].delivered & ~frames[index].aborted
        );
    end
    return count;
  endfunction

  function automatic bit sinks_empty();
    for (int stream = 0; stream < NUM_CTX; stream++)
    if (held_last[stream].size() > 0 || sink_credits_owed[stream] > 0 ||
          sink_dones_owed[stream] > 0 || sink_busy[stream] || tentative_valid[stream])
      return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_quiet(int limit = 100000);
    longint start;
    start = cycle;
    while (!drivers_idle()) begin
      @(posedge core_clk);
      if (cycle - start > limit) begin
        fail("context drivers never finished");
        return;
      end
    end
    while (outstanding() > 0 || !sinks_empty() || cycle - sink_last_activity < 600) begin
      @(posedge core_clk);
      if (cycle - start > limit) begin
        fail($sformatf("%0d deliveries missing at the end", outstanding()));
        foreach (frames[index]) begin
          frame_c frame;
          frame = frames[index];
          if (frame.ctx >= 0 && !frame.loose &&
              (frame.admitted & ~frame.delivered & ~frame.aborted) != '0)
            fail($sformatf(
                 "frame %0d (context %0d, %0d octets) missing at %b, seen first at %b",
                 frame.id,
                 frame.ctx,
                 frame.len,
                 frame.admitted & ~frame.delivered & ~frame.aborted,
                 frame.seen_first
                 ));
        end
        return;
      end
    end
  endtask

  task automatic check_buffer_empty();
    logic [31:0] value;
    reg_read(BM, BM_STATUS, value);
    if (value[0] !== 1'b1) fail("INIT_DONE clear at the end");
    reg_read(BM, BM_FREE_CELLS, value);
    if (value[14:0] != 15'(NUM_CELLS))
      fail($sformatf("FREE_CELLS %0d, expected %0d", value, NUM_CELLS));
    reg_read(BM, BM_FREE_DESC, value);
    if (value[14:0] != 15'(NUM_DESC))
      fail($sformatf("FREE_DESC %0d, expected %0d", value, NUM_DESC));
    reg_read(BM, BM_RESERVED_DESC, value);
    if (value != 0) fail($sformatf("RESERVED_DESC %0d at the end", value));
    for (int port = 0; port <= NUM_PORTS; port++) begin
      reg_read(BM, BM_PORT_CELLS + 4 * port, value);
      if (value != 0) fail($sformatf("PORT_CELLS[%0d] %0d at the end", port, value));
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        reg_read(BM, BM_CLASS_CELLS + 'h20 * port + 4 * tclass, value);
        if (value != 0)
          fail($sformatf("CLASS_CELLS[%0d][%0d] %0d at the end", port, tclass, value));
      end
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      reg_read(SCHED, SCHED_QUEUE_STATUS + 4 * queue, value);
      if (value[0]) fail($sformatf("queue %0d still non-empty at the end", queue));
    end
  endtask

  longint drop_count[MAX_PORTS+1][NUM_REASONS];
  longint admit_drop_count[MAX_PORTS+1][NUM_CLASSES];

  task automatic read_counters();
    for (int port = 0; port <= NUM_PORTS; port++) begin
      for (int reason = 0; reason < NUM_REASONS; reason++)
      counter_read(BM_DROP + 'h40 * port + 8 * reason, drop_count[port][reason]);
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++)
      counter_read(BM_ADMIT_DROP + 'h40 * port + 8 * tclass, admit_drop_count[port][tclass]);
    end
  endtask

  // Strict frames: every admitted destination reached, each drop within its allowed reasons.
  // Loose frames: whatever was not delivered anywhere is counted once as a drop.
  task automatic check_accounts();
    longint only[MAX_PORTS+1][NUM_REASONS];
    longint maybe[MAX_PORTS+1][NUM_REASONS];
    longint strict_drops[MAX_PORTS+1];
    longint loose_lost[MAX_PORTS+1];
    bit any_loose;
    read_counters();
    any_loose = 1'b0;
    for (int port = 0; port <= MAX_PORTS; port++) begin
      strict_drops[port] = 0;
      loose_lost[port]   = 0;
      for (int reason = 0; reason < NUM_REASONS; reason++) begin
        only[port][reason]  = 0;
        maybe[port][reason] = 0;
      end
    end
    foreach (frames[index]) begin
      frame_c frame;
      int port;
      frame = frames[index];
      if (frame.ctx < 0) continue;
      port = ingress_port(frame.ctx);
      if (frame.loose) begin
        any_loose = 1'b1;
        if (frame.delivered == '0 && frame.aborted == '0 && frame.seen_first == '0)
          loose_lost[port]++;
        continue;
      end
      if (!frame.decided) fail($sformatf("frame %0d never got its decision", frame.id));
      if ((frame.admitted & ~frame.delivered & ~(allow_abort ? frame.aborted : '0)) != '0)
        fail($sformatf(
             "frame %0d (context %0d, %0d octets, class %0d) reached %b of %b",
             frame.id,
             frame.ctx,
             frame.len,
             frame.tclass,
             frame.delivered,
             frame.admitted
             ));
      if (frame.must_drop) begin
        if ($test$plusargs("TRACE_DROPS"))
          $display(
              "drop: frame %0d ctx %0d len %0d status %0d zero_tail %0d dest %b reasons %b sof %0d eof %0d decision %0d",
              frame.id,
              frame.ctx,
              frame.len,
              frame.status,
              frame.zero_tail,
              frame.dest,
              frame.drop_reasons,
              frame.sof_cycle,
              frame.eof_cycle,
              frame.dec_cycle
          );
        strict_drops[port]++;
        for (int reason = 0; reason < NUM_REASONS; reason++) begin
          if (frame.drop_reasons == (1 << reason)) only[port][reason]++;
          if (frame.drop_reasons[reason]) maybe[port][reason]++;
        end
      end
    end

    for (int port = 0; port <= NUM_PORTS; port++) begin
      longint total;
      total = 0;
      for (int reason = 0; reason < NUM_REASONS; reason++) begin
        if (reason == DROP_DRAIN) continue;
        total += drop_count[port][reason];
        if (!any_loose &&
            (drop_count[port][reason] < only[port][reason] ||
             drop_count[port][reason] > maybe[port][reason]))
          fail($sformatf(
               "DROP[%0d][%0d] is %0d, expected %0d to %0d",
               port,
               reason,
               drop_count[port][reason],
               only[port][reason],
               maybe[port][reason]
               ));
      end
      if (total != strict_drops[port] + loose_lost[port])
        fail($sformatf(
             "port %0d counted %0d drops, the model lost %0d (%0d of them loose)",
             port,
             total,
             strict_drops[port] + loose_lost[port],
             loose_lost[port]
             ));
      if (drop_count[port][DROP_DRAIN] != expect_drain[port])
        fail($sformatf(
             "DROP[%0d][6] is %0d, expected %0d",
             port,
             drop_count[port][DROP_DRAIN],
             expect_drain[port]
             ));
      if (admit_exact && !any_loose) begin
        for (int tclass = 0; tclass < NUM_CLASSES; tclass++)
        if (admit_drop_count[port][tclass] != expect_admit_drop[port][tclass])
          fail($sformatf(
               "ADMIT_DROP[%0d][%0d] is %0d, expected %0d",
               port,
               tclass,
               admit_drop_count[port][tclass],
               expect_admit_drop[port][tclass]
               ));
      end
    end
  endtask

  task automatic finish_test();
    wait_quiet();
    cycles(100);
    check_buffer_empty();
    check_accounts();
  endtask

  task automatic report();
    int delivered;
    delivered = 0;
    foreach (frames[index]) delivered += $countones(frames[index].delivered);
    $display("%s: %0d frames offered, %0d copies delivered, %0d cycles, %0d errors", test_name,
             frames.size(), delivered, cycle, errors);
    $display(
        "cover: appends %0d, to an empty queue %0d, with a dequeue at depth 1 %0d, at depth 2 %0d",
        cover_appends, cover_append_empty, cover_append_deq_depth1, cover_append_deq_depth2);
    if (errors == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s", test_name);
  endtask

  // STIMULUS HELPERS
  function automatic port_mask_t random_dest(int ctx, int multicast_percent, int empty_percent,
                                             bit with_cpu);
    port_mask_t mask;
    int source;
    int roll;
    source = ingress_port(ctx);
    roll   = $urandom_range(99);
    mask   = '0;
    if (roll < empty_percent) return '0;
    if (roll < empty_percent + multicast_percent) begin
      for (int port = 0; port < NUM_PORTS; port++)
      if (port != source && $urandom_range(1)) mask[port] = 1'b1;
      if (with_cpu && source != NUM_PORTS && $urandom_range(3) == 0) mask[NUM_PORTS] = 1'b1;
    end
    if (mask == '0) begin
      int port;
      do port = $urandom_range(NUM_PORTS - 1); while (port == source);
      mask[port] = 1'b1;
      if (with_cpu && source != NUM_PORTS && $urandom_range(19) == 0)
        mask = port_mask_t'(1) << NUM_PORTS;
    end
    return mask;
  endfunction

  function automatic int random_len();
    int roll;
    roll = $urandom_range(99);
    if (roll < 35) return 60 + $urandom_range(68);
    if (roll < 80) return 129 + $urandom_range(470);
    return 600 + $urandom_range(MAX_STORED_OCTETS - 600);
  endfunction

  function automatic rx_status_e random_error(int ctx);
    case ($urandom_range(
        4
    ))
      0: return RX_FCS;
      1: return (ctx % 2 == 1 && ctx != CPU_CTX) ? RX_ASSEMBLY : RX_CODE;
      2: return RX_CODE;
      3: return RX_OVERSIZE;
      default: return RX_ABORT;
    endcase
  endfunction

  // Random frames on every context. The idle gap keeps the offered load low enough that
  // nothing is refused, so every outcome is known to the model.
  task automatic random_traffic(int per_ctx, int error_percent, int multicast_percent,
                                int empty_percent, int load_divider);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_line_rate[ctx] = 1'b0;
      ctx_idle_percent[ctx] = 20;
    end
    for (int stream = 0; stream < NUM_CTX; stream++) begin
      sink_mode[stream] = SINK_RANDOM;
      sink_percent[stream] = 20 + $urandom_range(80);
    end
    for (int index = 0; index < per_ctx; index++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        int len;
        int id;
        int words;
        int delay;
        rx_status_e status;
        len = random_len();
        words = (len + 7) / 8;
        status = ($urandom_range(99) < error_percent) ? random_error(ctx) : RX_GOOD;
        delay = ($urandom_range(9) == 0) ? words + 10 + $urandom_range(40) :
            1 + $urandom_range(words);
        id = add_frame(
            ctx,
            len,
            random_dest(
                ctx, multicast_percent, empty_percent, 1'b1
            ),
            $urandom_range(
                NUM_CLASSES - 1
            ),
            40 + words * load_divider + $urandom_range(
                60
            ),
            delay,
            status
        );
        if (status != RX_GOOD && $urandom_range(7) == 0) begin
          // cut short with no octets in its last word
          frames[id].len = 8 * (1 + $urandom_range(words > 2 ? words - 2 : 1));
          frames[id].zero_tail = 1'b1;
        end
      end
    end
  endtask

  `include "kt_bm_tb_tests.svh"

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_line_rate[ctx] = 1'b0;
      ctx_idle_percent[ctx] = 20;
      ctx_created[ctx] = 0;
    end
    for (int stream = 0; stream < NUM_CTX; stream++) begin
      sink_mode[stream] = SINK_RANDOM;
      sink_percent[stream] = 50;
      sink_aborts[stream] = 0;
      sink_frames[stream] = 0;
    end
    port_up = '1;
    reg_req[BM] = 1'b0;
    reg_req[SCHED] = 1'b0;
    reg_we[BM] = 1'b0;
    reg_we[SCHED] = 1'b0;
    reg_addr[BM] = '0;
    reg_addr[SCHED] = '0;
    reg_wdata[BM] = '0;
    reg_wdata[SCHED] = '0;
    reg_apply = 1'b0;
    dec_valid = 1'b0;
    dec_ctx = '0;
    dec_seq = '0;
    dec_dest = '0;
    dec_tclass = '0;
    dec_reason = RSN_FORWARD;
    dec_verdict_due = 1'b0;
    verdict_valid = 1'b0;
    verdict_ctx = '0;
    verdict_seq = '0;
    verdict_drop = 1'b0;
    verdict_reason = VERDICT_PASS;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_last_deadline[ctx] = 0;
    reset_all();

    case (test_name)
      "random": test_random(150);
      "drop_reasons": test_drop_reasons();
      "start_inside_frame": test_start_inside_frame();
      "start_inside_frame_flagged": test_start_inside_frame_flagged();
      "truncation_reserve": test_truncation_reserve();
      "thresholds": test_thresholds();
      "same_cycle": test_same_cycle();
      "short_and_refused": test_short_and_refused();
      "error_storm": test_error_storm(30);
      "broadcast_storm": test_broadcast_storm(400);
      "line_rate_69": test_line_rate_69(300);
      "pending_fifo_full": test_pending_fifo_full(60);
      "multicast_link_down": test_multicast_link_down();
      "marking_change": test_marking_change();
      "pmac_express_order": test_pmac_express_order();
      "priority_hold": test_priority_hold();
      "reset": test_reset();
      "soak": test_soak();
      "refuse_random": test_refuse_random(60);
      "refuse_link_down": test_refuse_link_down(8);
      "start_loop": test_start_loop(40);
      "urgent_multicast": test_urgent_multicast(3);
      "refuse_line_rate": test_refuse_line_rate(150);
      "start_aligned": test_start_aligned(30, 1'b1);
      "start_aligned_ports": test_start_aligned(30, 1'b0);
      "end_events": test_end_events();
      "verdict_hold": test_verdict_hold(20);
      "verdict_drop": test_verdict_drop(25);
      "verdict_refused": test_verdict_refused();
      "verdict_reset": test_verdict_reset();
      "rv3_2": test_rv3_2(200, 80);
      "verdict_early": test_verdict_early(20);
      default: fail({"unknown test ", test_name});
    endcase
    report();
    $finish;
  end



  // Give up on a hung run
  initial begin
    longint limit;
    if (!$value$plusargs("CYCLES=%d", limit)) limit = 3_000_000;
    while (cycle < limit) @(posedge core_clk);
    $display("FAIL: %s (no end after %0d cycles)", test_name, limit);
    $finish;
  end

endmodule

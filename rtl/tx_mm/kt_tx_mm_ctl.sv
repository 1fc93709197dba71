// Transmit MAC Merge controller: picks the next mPacket, walks its octets and decides cuts.
module kt_tx_mm_ctl
  import kt_pkg::*;
  import kt_tx_mm_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // port control and scheduler
    input  logic                    tx_enable,
    input  logic                    preempt_active,
    input  logic       [       1:0] add_frag_size,
    input  logic                    verify_req,
    input  logic                    response_req,
    input  logic                    send_remote_fault,
    input  logic                    hold,
    input  logic       [       1:0] start_ok,           // eMAC, pMAC: a new frame may start
    input  logic                    tx_ready,           // transmit FIFO write side released
    input  logic                    advance,            // framing pipeline moves
    // eMAC stream
    input  logic       [HELD_W-1:0] emac_held,
    input  logic                    emac_head_first,
    input  logic                    emac_head_last,
    input  logic       [ LEN_W-1:0] emac_head_len,
    input  logic       [WORD_INDEX_W-1:0] emac_head_read_last,
    input  rtag_edit_e              emac_head_edit,
    input  logic       [RTAG_SEQ_W-1:0] emac_head_rtag_seq,
    input  logic                    emac_head_tag_offset,
    input  logic                    emac_abort_seen,
    input  tclass_t                 emac_head_class,
    output logic                    emac_read,
    output logic                    emac_release,
    output logic                    emac_finish,
    // pMAC stream
    input  logic       [HELD_W-1:0] pmac_held,
    input  logic                    pmac_head_first,
    input  logic                    pmac_head_last,
    input  logic       [ LEN_W-1:0] pmac_head_len,
    input  logic       [WORD_INDEX_W-1:0] pmac_head_read_last,
    input  rtag_edit_e              pmac_head_edit,
    input  logic       [RTAG_SEQ_W-1:0] pmac_head_rtag_seq,
    input  logic                    pmac_head_tag_offset,
    input  logic                    pmac_abort_seen,
    input  tclass_t                 pmac_head_class,
    output logic                    pmac_read,
    output logic                    pmac_release,
    output logic                    pmac_finish,
    output logic       [LANE_W-1:0] read_lane,
    output logic                    emac_start,
    output logic                    emac_refuse,
    output logic                    pmac_start,
    output logic                    pmac_refuse,
    // framing pipeline
    output logic                    beat_valid,
    output beat_t                   beat,
    // events
    output logic                    drop_finish,        // a frame consumed without being sent
    output tx_events_t              events,
    // reports to the scheduler
    output logic       [1:0][LEN_W:0] wait_octets,
    output logic                    sent_busy,
    output tclass_t                 sent_class,
    output logic       [BYTES_W-1:0] sent_octets
);

  localparam logic [COUNT_W-1:0] FULL_WORD = COUNT_W'(WORD_BYTES);
  localparam logic [POS_W-1:0] MIN_DATA = POS_W'(MIN_DATA_OCTETS);

  state_e                     state_q;
  job_e                       job_q;
  logic                       job_express_q;  // job_q decoded for the header fields
  logic                       job_pmac_q;
  logic                       job_resume_q;
  job_e                       pick;
  logic                       pick_drop;
  logic                       job_drop_q;
  logic                       job_aborted_q;
  logic                       job_cut_q;
  logic                       job_check_q;  // verify or response, ends with an MCRC
  logic                       job_cut_enable_q;
  source_e                    job_source_q;
  logic    [       LEN_W-1:0] job_len_q;
  logic    [WORD_INDEX_W-1:0] job_last_word_q;
  logic    [     COUNT_W-1:0] job_last_high_q;
  logic    [WORD_INDEX_W-1:0] job_stored_word_q;
  logic    [     COUNT_W-1:0] job_stored_high_q;
  logic    [WORD_INDEX_W-1:0] word_q;
  logic    [      LANE_W-1:0] low_q;
  logic    [WORD_INDEX_W-1:0] cut_low_word_q;
  logic    [      LANE_W-1:0] cut_low_lane_q;
  logic    [WORD_INDEX_W-1:0] cut_high_word_q;
  logic    [      LANE_W-1:0] cut_high_lane_q;
  rtag_edit_e                 job_edit_q;
  logic    [  RTAG_SEQ_W-1:0] job_rtag_seq_q;
  logic                       job_tag_offset_q;
  logic                       job_skip_q;  // removal: the stored word read is one ahead
  logic    [WORD_INDEX_W-1:0] job_read_word_q;  // last word of the job that reads a stored word

  logic                       pmac_open_q;  // a cut frame waits to resume
  logic                       pmac_drop_q;  // its earlier fragments never reached the wire
  logic    [       LEN_W-1:0] pmac_len_q;
  logic    [WORD_INDEX_W-1:0] pmac_read_last_q;
  rtag_edit_e                 pmac_edit_q;
  logic    [  RTAG_SEQ_W-1:0] pmac_rtag_seq_q;
  logic                       pmac_tag_offset_q;
  logic    [WORD_INDEX_W-1:0] pmac_word_q;
  logic    [      LANE_W-1:0] pmac_low_q;
  logic    [             1:0] pmac_frame_count_q;
  logic    [             1:0] pmac_frag_count_q;
  logic    [             1:0] next_frame_count_q;

  logic    [      LANE_W-1:0] lane_q;  // lane of the next octet pushed
  logic    [             1:0] deficit_q;
  logic    [     COUNT_W-1:0] gap_second_q;
  logic                       verify_pending_q;
  logic                       response_pending_q;
  logic                       hold_q;

  logic                       emac_ready;
  logic                       pmac_new_ready;
  logic                       pmac_resume_ready;
  logic                       wire_ok;
  logic                       job_abort;
  logic    [     LEN_W+1:0] rest_octets;  // of the mPacket in progress, with its end
  logic    [     LEN_W+1:0] cut_octets;  // up to its next legal cut, with the end
  logic    [     LEN_W+1:0] resume_octets;  // of a cut frame waiting to resume
  logic                       cut_ahead;
  logic                       class_beat;
  logic                       class_open_q;
  logic                       start_permit;
  logic                       refuse_now;
  logic                       drop_now;
  logic                       has_cell;
  logic                       word_read;  // the data word reads a stored word
  logic                       header_go;
  logic                       data_go;
  logic                       tail_go;
  logic                       gap_go;

  // INPUT FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (hold != hold_q) begin
      hold_q <= hold;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verify_pending_q   <= 1'b0;
      response_pending_q <= 1'b0;
    end else if (!tx_enable || !tx_ready) begin
      verify_pending_q   <= 1'b0;
      response_pending_q <= 1'b0;
    end else begin
      if (verify_req) begin
        verify_pending_q <= 1'b1;
      end else if (state_q == ST_HEADER && job_q == JOB_VERIFY && header_go) begin
        verify_pending_q <= 1'b0;
      end
      if (response_req) begin
        response_pending_q <= 1'b1;
      end else if (state_q == ST_HEADER && job_q == JOB_RESPONSE && header_go) begin
        response_pending_q <= 1'b0;
      end
    end
  end

  // A frame starts only with its first cell and the next one, or its end, in hand.
  assign emac_ready = emac_held != 0 && emac_head_first && (emac_head_last || emac_held > 1);
  assign pmac_new_ready = pmac_held != 0 && pmac_head_first && (pmac_head_last || pmac_held > 1);
  assign pmac_resume_ready = pmac_held != 0 && (pmac_head_last || pmac_held > 1);

  // JOB PICK
  assign wire_ok = tx_ready && tx_enable && !send_remote_fault;

  always_comb begin
    pick      = JOB_NONE;
    pick_drop = !tx_ready;
    if (emac_ready && (!tx_ready || wire_ok)) begin
      pick = JOB_EXPRESS;
    end else if (wire_ok && response_pending_q) begin
      pick = JOB_RESPONSE;
    end else if (wire_ok && verify_pending_q) begin
      pick = JOB_VERIFY;
    end else if (pmac_open_q && pmac_resume_ready &&
                 (!tx_ready || pmac_drop_q || (wire_ok && !hold_q))) begin
      pick      = JOB_RESUME;
      pick_drop = !tx_ready || pmac_drop_q;
    end else if (!pmac_open_q && pmac_new_ready && (!tx_ready || (wire_ok && !hold_q))) begin
      pick = JOB_PMAC;
    end
  end

  // JOB STATE
  assign job_abort = job_aborted_q ||
                     (job_source_q == SRC_EMAC && emac_abort_seen) ||
                     (job_source_q == SRC_PMAC && pmac_abort_seen);
  assign drop_now = job_drop_q || !tx_ready;
  assign has_cell = job_source_q == SRC_EMAC ? emac_held != 0 :
                    job_source_q == SRC_PMAC ? pmac_held != 0 : 1'b1;

  // A new frame without its permit is refused in the cycle its header would have gone.
  assign start_permit = job_q == JOB_EXPRESS ? start_ok[0] : job_q != JOB_PMAC || start_ok[1];
  assign refuse_now = state_q == ST_HEADER && !job_abort && !drop_now && advance && !start_permit;
  assign header_go = state_q == ST_HEADER && !job_abort && !refuse_now && (drop_now || advance);
  assign data_go = state_q == ST_DATA && !job_abort && (has_cell || !word_read) &&
                   (drop_now || advance);
  // An aborted job ends with its error tail in the cycle the abort is seen, to avoid a
  // bubble that could let the transmit FIFO run dry right after the header.
  assign tail_go = (state_q == ST_TAIL || (state_q == ST_DATA && job_abort)) && !drop_now && advance;
  assign gap_go = (state_q == ST_GAP_FIRST || state_q == ST_GAP_SECOND) && !drop_now && advance;

  // HEADER FIELDS
  logic [LEN_W-1:0] start_len;
  logic [POS_W-1:0] start_pos;
  logic [LEN_W-1:0] start_eff_len;
  logic [LEN_W-1:0] start_last;
  logic [LEN_W-1:0] start_stored_last;
  logic [POS_W-1:0] start_cut_low;
  logic [POS_W-1:0] start_cut_high;
  logic             start_cut_enable;
  logic [      7:0] start_smd;
  logic [WORD_INDEX_W-1:0] start_read_last;
  rtag_edit_e       start_edit;
  logic [RTAG_SEQ_W-1:0] start_rtag_seq;
  logic             start_tag_offset;
  logic             start_skip;
  logic             start_preload;

  always_comb begin
    start_len        = LEN_W'(VERIFY_DATA_OCTETS);
    start_pos        = '0;
    start_cut_enable = 1'b0;
    start_smd        = SMD_E;
    start_read_last  = WORD_INDEX_W'(CELL_WORDS - 1);
    start_edit       = EDIT_NONE;
    start_rtag_seq   = '0;
    start_tag_offset = 1'b0;
    if (job_express_q) begin
      start_len        = emac_head_len;
      start_read_last  = emac_head_read_last;
      start_edit       = emac_head_edit;
      start_rtag_seq   = emac_head_rtag_seq;
      start_tag_offset = emac_head_tag_offset;
    end else if (job_pmac_q) begin
      start_len        = pmac_head_len;
      start_read_last  = pmac_head_read_last;
      start_edit       = pmac_head_edit;
      start_rtag_seq   = pmac_head_rtag_seq;
      start_tag_offset = pmac_head_tag_offset;
      start_cut_enable = preempt_active && !drop_now;
      start_smd        = preempt_active ? SMD_S[next_frame_count_q] : SMD_E;
    end else if (job_resume_q) begin
      start_len        = pmac_len_q;
      start_pos        = {pmac_word_q, pmac_low_q};
      start_read_last  = pmac_read_last_q;
      start_edit       = pmac_edit_q;
      start_rtag_seq   = pmac_rtag_seq_q;
      start_tag_offset = pmac_tag_offset_q;
      start_cut_enable = !drop_now;
      start_smd        = SMD_C[pmac_frame_count_q];
    end else if (job_q == JOB_VERIFY) begin
      start_smd = SMD_V;
    end else if (job_q == JOB_RESPONSE) begin
      start_smd = SMD_R;
    end
  end

  // A removal reads the stored word after the one it sends, and its first stored word goes
  // with the header of a new frame.
  assign start_skip = start_edit == EDIT_REMOVE;
  assign start_preload = start_skip && (job_express_q || job_pmac_q);

  // Frames under the minimum are padded with zero octets.
  assign start_eff_len = start_len < LEN_W'(MIN_DATA_OCTETS) ? LEN_W'(MIN_DATA_OCTETS) : start_len;
  assign start_last = start_eff_len - 1'b1;
  assign start_stored_last = start_len - 1'b1;
  assign start_cut_low = start_pos + MIN_DATA + POS_W'(add_frag_size) * POS_W'(FRAG_STEP_OCTETS);
  assign start_cut_high = start_eff_len - MIN_DATA;

  // DATA BEAT
  logic               word_is_last;
  logic [COUNT_W-1:0] natural_high;
  logic               low_reached;
  logic [ LANE_W-1:0] cut_lane;
  logic               cut_legal;
  logic               cut_request;
  logic               cut_now;
  logic [COUNT_W-1:0] data_high;
  logic [COUNT_W-1:0] data_keep;
  logic               data_final;
  logic               data_release;
  logic [ LANE_W-1:0] stored_lane;
  logic [ZONE_W-1:0]  zone;

  assign word_is_last = word_q == job_last_word_q;
  assign word_read = word_q <= job_read_word_q;
  assign stored_lane = word_q[LANE_W-1:0] + LANE_W'(job_skip_q);
  assign zone = word_q < WORD_INDEX_W'(3) ? ZONE_W'(word_q) : ZONE_W'(3);
  assign natural_high = word_is_last ? job_last_high_q : FULL_WORD;

  // The cut boundary is the first one at or after the fragment minimum and no earlier
  // than the next unsent octet. Boundaries are checked in the word that holds them, so a
  // boundary on a word edge is taken by the next word with no octet of it sent.
  assign low_reached = cut_low_word_q <= word_q;
  assign cut_lane = (cut_low_word_q == word_q && cut_low_lane_q > low_q) ? cut_low_lane_q : low_q;
  assign cut_legal = word_q < cut_high_word_q ||
                     (word_q == cut_high_word_q && cut_lane <= cut_high_lane_q);
  assign cut_request = (emac_ready && wire_ok && start_ok[0]) || hold_q;
  assign cut_now = job_cut_enable_q && !drop_now && cut_request && low_reached && cut_legal;

  assign data_high = cut_now ? COUNT_W'(cut_lane) : natural_high;
  assign data_final = !cut_now && word_is_last;
  assign data_release = !cut_now && word_read && (stored_lane == '1 || word_q == job_read_word_q);

  always_comb begin
    if (word_q < job_stored_word_q) begin
      data_keep = data_high;
    end else if (word_q == job_stored_word_q) begin
      data_keep = data_high < job_stored_high_q ? data_high : job_stored_high_q;
    end else begin
      data_keep = '0;
    end
  end

  // TAIL AND GAP
  // Deficit idle count: a gap of 12 octets, /T/ included, is shortened or stretched to put
  // the next /S/ in lane 0 or 4, and the deficit carried keeps the average at 12.
  logic [COUNT_W-1:0] gap_octets;
  logic [        1:0] gap_deficit;
  logic [        1:0] tail_rest;
  logic [        2:0] deficit_sum;

  assign tail_rest   = lane_q[1:0];
  assign deficit_sum = {1'b0, deficit_q} + {1'b0, tail_rest};

  always_comb begin
    if (tail_rest == 2'd0) begin
      gap_octets  = COUNT_W'(GAP_OCTETS);
      gap_deficit = deficit_q;
    end else if (deficit_sum <= 3'd3) begin
      gap_octets  = COUNT_W'(GAP_OCTETS) - COUNT_W'(tail_rest);
      gap_deficit = deficit_sum[1:0];
    end else begin
      gap_octets  = COUNT_W'(GAP_OCTETS + 4) - COUNT_W'(tail_rest);
      gap_deficit = 2'(deficit_sum - 3'd4);
    end
  end

  // STATE MACHINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (pick != JOB_NONE) begin
            state_q <= ST_HEADER;
          end
        end
        ST_HEADER: begin
          if (job_abort || refuse_now) begin
            state_q <= ST_IDLE;
          end else if (header_go) begin
            state_q <= ST_DATA;
          end
        end
        ST_DATA: begin
          if (job_abort && drop_now) begin
            state_q <= ST_IDLE;
          end else if (tail_go) begin
            state_q <= ST_GAP_FIRST;
          end else if (data_go && (cut_now || data_final)) begin
            state_q <= drop_now ? ST_IDLE : ST_TAIL;
          end
        end
        ST_TAIL: begin
          if (drop_now) begin
            state_q <= ST_IDLE;
          end else if (tail_go) begin
            state_q <= ST_GAP_FIRST;
          end
        end
        ST_GAP_FIRST: begin
          if (drop_now || (gap_go && gap_second_q == 0)) begin
            state_q <= ST_IDLE;
          end else if (gap_go) begin
            state_q <= ST_GAP_SECOND;
          end
        end
        ST_GAP_SECOND: begin
          if (drop_now || gap_go) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // The source is known from the pick, so an abort that arrives before the header is
  // issued already belongs to the job.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q         <= JOB_NONE;
      job_source_q  <= SRC_ZERO;
      job_drop_q    <= 1'b0;
      job_aborted_q <= 1'b0;
    end else if (state_q == ST_IDLE) begin
      if (pick != JOB_NONE) begin
        job_q <= pick;
        job_source_q  <= pick == JOB_EXPRESS ? SRC_EMAC :
                         (pick == JOB_PMAC || pick == JOB_RESUME) ? SRC_PMAC : SRC_ZERO;
        job_drop_q <= pick_drop;
        job_aborted_q <= 1'b0;
      end
    end else begin
      if (!tx_ready && !job_drop_q) begin
        job_drop_q <= 1'b1;
      end
      if (job_abort && !job_aborted_q && (state_q == ST_HEADER || state_q == ST_DATA)) begin
        job_aborted_q <= 1'b1;
      end
    end
  end

  // The header fields and the wait reports take the job from these flags, which are loaded
  // with job_q, to keep the decode of job_q off their adders.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_express_q <= 1'b0;
      job_pmac_q    <= 1'b0;
      job_resume_q  <= 1'b0;
    end else if (state_q == ST_IDLE && pick != JOB_NONE) begin
      job_express_q <= pick == JOB_EXPRESS;
      job_pmac_q    <= pick == JOB_PMAC;
      job_resume_q  <= pick == JOB_RESUME;
    end
  end

  // JOB REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_cut_enable_q  <= 1'b0;
      job_check_q       <= 1'b0;
      job_len_q         <= '0;
      job_last_word_q   <= '0;
      job_last_high_q   <= '0;
      job_stored_word_q <= '0;
      job_stored_high_q <= '0;
      cut_low_word_q    <= '0;
      cut_low_lane_q    <= '0;
      cut_high_word_q   <= '0;
      cut_high_lane_q   <= '0;
      job_edit_q        <= EDIT_NONE;
      job_rtag_seq_q    <= '0;
      job_tag_offset_q  <= 1'b0;
      job_skip_q        <= 1'b0;
      job_read_word_q   <= '0;
    end else if (state_q == ST_HEADER && !job_abort) begin
      job_cut_enable_q  <= start_cut_enable;
      job_check_q       <= job_q == JOB_VERIFY || job_q == JOB_RESPONSE;
      job_len_q         <= start_eff_len;
      job_last_word_q   <= start_last[LEN_W-1:LANE_W];
      job_last_high_q   <= COUNT_W'(start_last[LANE_W-1:0]) + 1'b1;
      job_stored_word_q <= start_stored_last[LEN_W-1:LANE_W];
      job_stored_high_q <= COUNT_W'(start_stored_last[LANE_W-1:0]) + 1'b1;
      cut_low_word_q    <= start_cut_low[POS_W-1:LANE_W];
      cut_low_lane_q    <= start_cut_low[LANE_W-1:0];
      cut_high_word_q   <= start_cut_high[POS_W-1:LANE_W];
      cut_high_lane_q   <= start_cut_high[LANE_W-1:0];
      job_edit_q        <= start_edit;
      job_rtag_seq_q    <= start_rtag_seq;
      job_tag_offset_q  <= start_tag_offset;
      job_skip_q        <= start_skip;
      job_read_word_q   <= start_read_last - WORD_INDEX_W'(start_skip);
    end
  end

  // PMAC CONTEXT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pmac_open_q <= 1'b0;
    end else if (pmac_abort_seen) begin
      pmac_open_q <= 1'b0;
    end else if (data_go && cut_now) begin
      pmac_open_q <= 1'b1;
    end else if (header_go && job_q == JOB_RESUME) begin
      pmac_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pmac_drop_q <= 1'b0;
    end else if (header_go && job_q == JOB_PMAC) begin
      pmac_drop_q <= 1'b0;
    end else if (pmac_open_q && !tx_ready && !pmac_drop_q) begin
      pmac_drop_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pmac_word_q <= '0;
      pmac_low_q  <= '0;
    end else if (data_go && cut_now) begin
      pmac_word_q <= word_q;
      pmac_low_q  <= cut_lane;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pmac_len_q         <= '0;
      pmac_read_last_q   <= '0;
      pmac_edit_q        <= EDIT_NONE;
      pmac_rtag_seq_q    <= '0;
      pmac_tag_offset_q  <= 1'b0;
      pmac_frame_count_q <= '0;
      pmac_frag_count_q  <= '0;
      next_frame_count_q <= '0;
    end else if (header_go && job_q == JOB_PMAC && start_cut_enable) begin
      pmac_len_q         <= pmac_head_len;
      pmac_read_last_q   <= pmac_head_read_last;
      pmac_edit_q        <= pmac_head_edit;
      pmac_rtag_seq_q    <= pmac_head_rtag_seq;
      pmac_tag_offset_q  <= pmac_head_tag_offset;
      pmac_frame_count_q <= next_frame_count_q;
      pmac_frag_count_q  <= '0;
      next_frame_count_q <= next_frame_count_q + 1'b1;
    end else if (header_go && job_q == JOB_RESUME) begin
      pmac_frag_count_q <= pmac_frag_count_q + 1'b1;
    end
  end

  // POSITION IN THE JOB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_q <= '0;
      low_q  <= '0;
    end else if (header_go) begin
      word_q <= start_pos[POS_W-1:LANE_W];
      low_q  <= start_pos[LANE_W-1:0];
    end else if (data_go) begin
      word_q <= word_q + 1'b1;
      low_q  <= '0;
    end
  end

  // CUT OF THE JOB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_cut_q <= 1'b0;
    end else if (header_go) begin
      job_cut_q <= 1'b0;
    end else if (data_go && cut_now) begin
      job_cut_q <= 1'b1;
    end
  end

  // LANE AND DEFICIT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else if (!tx_ready) begin
      lane_q <= '0;
    end else if (beat_valid) begin
      lane_q <= lane_q + beat.count[LANE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit_q    <= '0;
      gap_second_q <= '0;
    end else if (!tx_ready) begin
      deficit_q    <= '0;
      gap_second_q <= '0;
    end else if (tail_go) begin
      deficit_q    <= gap_deficit;
      gap_second_q <= gap_octets - COUNT_W'(WORD_BYTES + 1);
    end
  end

  // BEAT OUT
  always_comb begin
    beat_valid   = 1'b0;
    beat         = '0;
    beat.source  = job_source_q;
    beat.lane    = word_q[LANE_W-1:0];
    beat.low     = low_q;
    beat.keep    = data_keep;
    beat.tail    = TAIL_FCS;
    emac_read    = 1'b0;
    pmac_read    = 1'b0;
    emac_release = 1'b0;
    pmac_release = 1'b0;
    unique case (state_q)
      ST_HEADER: begin
        beat_valid        = header_go && !drop_now;
        beat.kind         = BEAT_HEADER;
        beat.count        = FULL_WORD;
        beat.smd          = start_smd;
        beat.frag         = FRAG_COUNT[pmac_frag_count_q];
        beat.continuation = job_q == JOB_RESUME;
        beat.crc_init     = job_q != JOB_RESUME;
        beat.crc_restore  = job_q == JOB_RESUME;
        beat.edit         = start_edit;
        beat.tag_offset   = start_tag_offset;
        beat.rtag_seq     = start_rtag_seq;
        beat.preload      = start_preload;
        emac_read         = header_go && !drop_now && start_preload && job_q == JOB_EXPRESS;
        pmac_read         = header_go && !drop_now && start_preload && job_q == JOB_PMAC;
      end
      ST_DATA: begin
        beat_valid   = (data_go && !drop_now) || tail_go;
        beat.kind    = job_abort ? BEAT_TAIL : BEAT_DATA;
        beat.count   = job_abort ? COUNT_W'(TAIL_OCTETS) : data_high - COUNT_W'(low_q);
        beat.tail    = TAIL_ERROR;
        beat.edit       = job_edit_q;
        beat.tag_offset = job_tag_offset_q;
        beat.rtag_seq   = job_rtag_seq_q;
        beat.zone       = zone;
        beat.edit_save  = cut_now;
        emac_read    = data_go && !drop_now && word_read && job_source_q == SRC_EMAC;
        pmac_read    = data_go && !drop_now && word_read && job_source_q == SRC_PMAC;
        emac_release = data_go && data_release && job_source_q == SRC_EMAC;
        pmac_release = data_go && data_release && job_source_q == SRC_PMAC;
      end
      ST_TAIL: begin
        beat_valid = tail_go;
        beat.kind = BEAT_TAIL;
        beat.count = COUNT_W'(TAIL_OCTETS);
        beat.tail = job_aborted_q ? TAIL_ERROR : (job_cut_q || job_check_q) ? TAIL_MCRC : TAIL_FCS;
        beat.crc_save = job_cut_q && !job_aborted_q;
      end
      ST_GAP_FIRST: begin
        beat_valid = gap_go;
        beat.kind  = BEAT_IDLE;
        beat.count = FULL_WORD;
      end
      ST_GAP_SECOND: begin
        beat_valid = gap_go;
        beat.kind  = BEAT_IDLE;
        beat.count = gap_second_q;
      end
      default: ;
    endcase
  end

  // The first stored word of a removal is read with the header.
  assign read_lane   = state_q == ST_DATA ? stored_lane : '0;
  assign emac_start  = header_go && job_q == JOB_EXPRESS;
  assign pmac_start  = header_go && job_q == JOB_PMAC;
  assign emac_refuse = refuse_now && job_q == JOB_EXPRESS;
  assign pmac_refuse = refuse_now && job_q == JOB_PMAC;
  assign emac_finish = data_go && data_final && job_source_q == SRC_EMAC;
  assign pmac_finish = data_go && data_final && job_source_q == SRC_PMAC;

  // WAIT REPORTS
  // Octets the controller has still to issue before a new frame of each stream could start.
  // The gap is counted at its longest, so the figure is an upper bound.
  localparam logic [LEN_W+1:0] HEADER_OCTETS = (LEN_W + 2)'(WORD_BYTES);
  localparam logic [LEN_W+1:0] END_OCTETS = (LEN_W + 2)'(TAIL_OCTETS - 1 + GAP_OCTETS + 3);
  localparam logic [LEN_W+1:0] WAIT_MAX = (LEN_W + 2)'((1 << (LEN_W + 1)) - 1);

  logic [    POS_W-1:0] position;
  logic [    POS_W-1:0] cut_low;
  logic [    POS_W-1:0] cut_high;
  logic [    POS_W-1:0] cut_next;
  logic [    LEN_W+1:0] pmac_wait;
  logic                 resume_ahead;

  assign position = {word_q, low_q};
  assign cut_low  = {cut_low_word_q, cut_low_lane_q};
  assign cut_high = {cut_high_word_q, cut_high_lane_q};
  assign cut_next = cut_low > position ? cut_low : position;

  always_comb begin
    rest_octets = '0;
    cut_octets  = '0;
    cut_ahead   = 1'b0;
    unique case (state_q)
      ST_HEADER: begin
        rest_octets = HEADER_OCTETS + (LEN_W + 2)'(start_eff_len - start_pos) + END_OCTETS;
        cut_octets  = HEADER_OCTETS + (LEN_W + 2)'(start_cut_low - start_pos) + END_OCTETS;
        cut_ahead   = start_cut_enable && start_cut_low <= start_cut_high;
      end
      ST_DATA: begin
        rest_octets = (job_abort ? '0 : (LEN_W + 2)'(job_len_q - position)) + END_OCTETS;
        cut_octets  = (LEN_W + 2)'(cut_next - position) + END_OCTETS;
        cut_ahead   = job_cut_enable_q && !job_abort && cut_next <= cut_high;
      end
      ST_TAIL:       rest_octets = END_OCTETS;
      ST_GAP_FIRST:  rest_octets = (LEN_W + 2)'(WORD_BYTES) + (LEN_W + 2)'(gap_second_q);
      ST_GAP_SECOND: rest_octets = (LEN_W + 2)'(gap_second_q);
      default:       ;
    endcase
  end

  // A new pMAC frame also waits for the rest of a cut frame, unless that rest is the job.
  assign resume_ahead = pmac_open_q && !(state_q == ST_HEADER && job_resume_q);
  assign resume_octets = HEADER_OCTETS + (LEN_W + 2)'(pmac_len_q - {pmac_word_q, pmac_low_q}) +
      END_OCTETS;
  assign pmac_wait = rest_octets + (resume_ahead ? resume_octets : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_octets <= '0;
    end else begin
      wait_octets[0] <= (LEN_W + 1)'(cut_ahead ? cut_octets : rest_octets);
      wait_octets[1] <= (LEN_W + 1)'(pmac_wait > WAIT_MAX ? WAIT_MAX : pmac_wait);
    end
  end

  // TRANSMIT REPORTS
  // Octets are counted as the controller issues them, from the header to the last gap beat,
  // which is a few cycles ahead of the transmit FIFO. Verify and response mPackets belong
  // to no class.
  tclass_t pmac_class_q;
  tclass_t header_class;
  logic    mpacket_end;

  assign class_beat = beat_valid && advance && job_source_q != SRC_ZERO;
  assign mpacket_end = gap_go && (state_q == ST_GAP_SECOND || gap_second_q == 0);
  assign header_class = job_q == JOB_EXPRESS ? emac_head_class :
                        job_q == JOB_PMAC ? pmac_head_class : pmac_class_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pmac_class_q <= '0;
    end else if (header_go && job_q == JOB_PMAC) begin
      pmac_class_q <= pmac_head_class;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_open_q <= 1'b0;
    end else if (!tx_ready || (class_beat && mpacket_end)) begin
      class_open_q <= 1'b0;
    end else if (class_beat && state_q == ST_HEADER) begin
      class_open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_busy   <= 1'b0;
      sent_octets <= '0;
    end else if (class_beat || class_open_q || sent_busy) begin
      sent_busy   <= class_beat || class_open_q;
      sent_octets <= class_beat ? BYTES_W'(beat.count) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_class <= '0;
    end else if (class_beat && state_q == ST_HEADER) begin
      sent_class <= header_class;
    end
  end

  // EVENTS
  logic hold_rise;
  logic frame_sent;
  logic frame_dropped;

  assign hold_rise     = hold && !hold_q && preempt_active;
  assign frame_sent    = data_go && data_final && !drop_now && !job_check_q;
  assign frame_dropped = data_go && data_final && drop_now && !job_check_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events      <= '0;
      drop_finish <= 1'b0;
    end else if (frame_sent || frame_dropped || header_go || hold_rise || events != '0 ||
                 drop_finish) begin
      events               <= '0;
      events.frame_end     <= frame_sent;
      events.express       <= frame_sent && job_source_q == SRC_EMAC;
      events.octets        <= frame_sent ? job_len_q : '0;
      events.fragment      <= header_go && !drop_now && job_q == JOB_RESUME;
      events.hold          <= hold_rise;
      events.verify_sent   <= header_go && !drop_now && job_q == JOB_VERIFY;
      events.response_sent <= header_go && !drop_now && job_q == JOB_RESPONSE;
      drop_finish          <= frame_dropped;
    end
  end

endmodule

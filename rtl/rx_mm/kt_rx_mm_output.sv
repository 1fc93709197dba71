// Context word streams, pMAC repacking and the receive event pulses.
module kt_rx_mm_output
  import kt_pkg::*;
  import kt_rx_mm_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  outcome_t                 outcome,
    input  stamp_t                   outcome_stamp,   // with a start outcome
    output logic                     express_valid,
    output logic                     express_sof,
    output logic                     express_eof,
    output logic       [ WORD_W-1:0] express_data,
    output logic       [BYTES_W-1:0] express_bytes,
    output rx_status_e               express_status,
    output logic       [ WORD_W-1:0] express_meta,
    output logic                     pmac_valid,
    output logic                     pmac_sof,
    output logic                     pmac_eof,
    output logic       [ WORD_W-1:0] pmac_data,
    output logic       [BYTES_W-1:0] pmac_bytes,
    output rx_status_e               pmac_status,
    output logic       [ WORD_W-1:0] pmac_meta,
    output rx_events_t               events
);

  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned TOTAL_W = 4;

  logic express_route;
  logic pmac_route;

  assign express_route = outcome.valid && (outcome.route == ROUTE_EXPRESS);
  assign pmac_route    = outcome.valid && (outcome.route == ROUTE_PMAC);

  // EXPRESS CONTEXT
  // Express data starts on a word boundary, so released words go out as they are.
  logic             express_first_q;
  logic [LEN_W-1:0] express_octets_q;
  logic             express_emit;
  logic             express_end;
  logic [LEN_W-1:0] express_octets_next;

  assign express_end = express_route && (outcome.action == ACTION_END);
  assign express_emit = express_end ||
      (express_route && (outcome.action == ACTION_PASS) && (outcome.count != '0));
  assign express_octets_next = express_octets_q + LEN_W'(outcome.count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      express_first_q <= 1'b0;
    end else if (express_route && outcome.start) begin
      express_first_q <= 1'b1;
    end else if (express_emit) begin
      express_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (express_route && outcome.start) begin
      express_octets_q <= '0;
    end else if (express_emit) begin
      express_octets_q <= express_octets_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      express_valid <= 1'b0;
    end else if (express_valid || express_emit) begin
      express_valid <= express_emit;
    end
  end

  stamp_t express_stamp_q;

  always_ff @(posedge clk) begin
    if (express_route && outcome.start) begin
      express_stamp_q <= outcome_stamp;
    end
  end

  always_ff @(posedge clk) begin
    if (express_emit) begin
      express_meta   <= express_first_q ? WORD_W'(express_stamp_q) : '0;
      express_sof    <= express_first_q;
      express_eof    <= express_end;
      express_data   <= outcome.data;
      express_bytes  <= outcome.count;
      express_status <= express_end ? outcome.status : RX_GOOD;
    end
  end

  // PMAC CONTEXT
  // Fragments end at any octet, so released octets are shifted behind the carried ones and
  // every word but the last of the frame goes out full. An end that leaves more than eight
  // octets takes a second cycle (the flush), which the start hold keeps free.
  logic                      pmac_first_q;
  logic       [OFFSET_W-1:0] pmac_offset_q;  // octets carried
  logic       [        55:0] pmac_carry_q;
  logic       [   LEN_W-1:0] pmac_octets_q;
  logic                      pmac_flush_q;
  rx_status_e                pmac_flush_status_q;
  logic                      pmac_flush_reassembled_q;

  logic       [       119:0] merged;
  logic       [ TOTAL_W-1:0] total;
  logic                      pmac_pass;
  logic                      pmac_end;
  logic                      pmac_close;
  logic                      pmac_old_close;

  logic       [        55:0] carry;

  assign carry = pmac_carry_q & ~({56{1'b1}} << (8 * pmac_offset_q));
  assign merged = {64'd0, carry} | ({56'd0, outcome.data} << (8 * pmac_offset_q));
  assign total = TOTAL_W'(pmac_offset_q) + TOTAL_W'(outcome.count);
  assign pmac_old_close = outcome.valid && outcome.close_pmac;
  assign pmac_pass = pmac_route && (outcome.action == ACTION_PASS);
  assign pmac_end = pmac_route && (outcome.action == ACTION_END);
  assign pmac_close = pmac_route && (outcome.action == ACTION_CLOSE);

  logic                      emit;
  logic                      emit_sof;
  logic                      emit_eof;
  logic       [  WORD_W-1:0] emit_data;
  logic       [ BYTES_W-1:0] emit_bytes;
  rx_status_e                emit_status;
  logic                      emit_reassembled;
  logic                      first_next;
  logic       [OFFSET_W-1:0] offset_next;
  logic       [        55:0] carry_next;
  logic                      flush_next;

  always_comb begin
    emit             = 1'b0;
    emit_sof         = pmac_first_q;
    emit_eof         = 1'b0;
    emit_data        = {8'd0, carry};
    emit_bytes       = BYTES_W'(pmac_offset_q);
    emit_status      = RX_GOOD;
    emit_reassembled = outcome.reassembled;
    first_next       = pmac_first_q;
    offset_next      = pmac_offset_q;
    carry_next       = pmac_carry_q;
    flush_next       = 1'b0;

    if (pmac_flush_q) begin
      emit             = 1'b1;
      emit_sof         = 1'b0;
      emit_eof         = 1'b1;
      emit_status      = pmac_flush_status_q;
      emit_reassembled = pmac_flush_reassembled_q;
      offset_next      = '0;
    end else if (pmac_old_close || pmac_close) begin
      emit        = 1'b1;
      emit_eof    = 1'b1;
      emit_status = pmac_close ? outcome.status : RX_ASSEMBLY;
      first_next  = 1'b0;
      offset_next = '0;
    end else if (pmac_pass || pmac_end) begin
      emit_data = merged[63:0];
      if (total >= TOTAL_W'(WORD_BYTES)) begin
        emit        = 1'b1;
        emit_bytes  = BYTES_W'(WORD_BYTES);
        first_next  = 1'b0;
        offset_next = OFFSET_W'(total - TOTAL_W'(WORD_BYTES));
        carry_next  = merged[119:64];
        if (pmac_end) begin
          if (total == TOTAL_W'(WORD_BYTES)) begin
            emit_eof    = 1'b1;
            emit_status = outcome.status;
            offset_next = '0;
          end else begin
            flush_next = 1'b1;
          end
        end
      end else if (pmac_end) begin
        emit        = 1'b1;
        emit_eof    = 1'b1;
        emit_bytes  = BYTES_W'(total);
        emit_status = outcome.status;
        first_next  = 1'b0;
        offset_next = '0;
      end else begin
        offset_next = OFFSET_W'(total);
        carry_next  = merged[55:0];
      end
    end

    // a new frame after the discard of the open one
    if (pmac_route && outcome.start) begin
      first_next  = 1'b1;
      offset_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pmac_first_q  <= 1'b0;
      pmac_offset_q <= '0;
      pmac_flush_q  <= 1'b0;
    end else begin
      if (pmac_first_q != first_next) begin
        pmac_first_q <= first_next;
      end
      if (pmac_offset_q != offset_next) begin
        pmac_offset_q <= offset_next;
      end
      if (pmac_flush_q != flush_next) begin
        pmac_flush_q <= flush_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (carry_next != pmac_carry_q) begin
      pmac_carry_q <= carry_next;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_next) begin
      pmac_flush_status_q      <= outcome.status;
      pmac_flush_reassembled_q <= outcome.reassembled;
    end
  end

  always_ff @(posedge clk) begin
    if (pmac_route && outcome.start) begin
      pmac_octets_q <= '0;
    end else if (emit) begin
      pmac_octets_q <= pmac_octets_q + LEN_W'(emit_bytes);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pmac_valid <= 1'b0;
    end else if (pmac_valid || emit) begin
      pmac_valid <= emit;
    end
  end

  // A discard and the next SMD-S come in one outcome, so the discarded frame's word takes
  // the stamp held before this edge.
  stamp_t pmac_stamp_q;

  always_ff @(posedge clk) begin
    if (pmac_route && outcome.start) begin
      pmac_stamp_q <= outcome_stamp;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      pmac_meta   <= emit_sof ? WORD_W'(pmac_stamp_q) : '0;
      pmac_sof    <= emit_sof;
      pmac_eof    <= emit_eof;
      pmac_data   <= emit_data;
      pmac_bytes  <= emit_bytes;
      pmac_status <= emit_status;
    end
  end

  // EVENTS
  rx_events_t events_next;
  logic       pmac_frame_end;

  assign pmac_frame_end = emit && emit_eof;

  always_comb begin
    events_next                = '0;
    events_next.status         = RX_GOOD;
    events_next.frame_end      = express_end || pmac_frame_end;
    events_next.express        = express_end;
    events_next.smd_error      = outcome.valid && outcome.smd_error;
    events_next.fragment       = outcome.valid && outcome.fragment;
    events_next.verify         = outcome.valid && outcome.verify;
    events_next.response       = outcome.valid && outcome.response;
    events_next.assembly_error = pmac_frame_end && (emit_status == RX_ASSEMBLY);
    events_next.assembly_ok    = pmac_frame_end && (emit_status == RX_GOOD) && emit_reassembled;
    if (express_end) begin
      events_next.status = outcome.status;
      events_next.octets = express_octets_next;
    end else if (pmac_frame_end) begin
      events_next.status = emit_status;
      events_next.octets = pmac_octets_q + LEN_W'(emit_bytes);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else if ((events != '0) || (events_next != '0)) begin
      events <= events_next;
    end
  end

endmodule

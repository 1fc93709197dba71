// Frames from the CPU over AXI4-Stream into the CPU injection context, padded to the minimum size.
module kt_host_cpu_in
  import kt_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic bm_init_done,

    // AXI4-STREAM FROM THE CPU
    input  logic                  s_axis_cpu_tvalid,
    output logic                  s_axis_cpu_tready,
    input  logic [    WORD_W-1:0] s_axis_cpu_tdata,
    input  logic [WORD_BYTES-1:0] s_axis_cpu_tkeep,
    input  logic                  s_axis_cpu_tlast,

    // INJECTION CONTEXT
    output logic                     inject_valid,
    output logic                     inject_sof,
    output logic                     inject_eof,
    output logic       [ WORD_W-1:0] inject_data,
    output logic       [BYTES_W-1:0] inject_bytes,
    output rx_status_e               inject_status,
    output logic       [ WORD_W-1:0] inject_meta,

    // STATISTICS
    output logic             frame_good,    // with its stored length, padding included
    output logic [LEN_W-1:0] frame_octets,
    output logic             frame_error
);

  localparam int unsigned HEADER_OCTETS = 14;  // shorter frames are runts
  localparam int unsigned PADDED_OCTETS = MIN_FRAME_OCTETS - 4;
  localparam int unsigned PADDED_WORDS = (PADDED_OCTETS + WORD_BYTES - 1) / WORD_BYTES;
  localparam int unsigned PAD_WORD_W = $clog2(PADDED_WORDS);
  localparam logic [PAD_WORD_W-1:0] PAD_LAST_WORD = PAD_WORD_W'(PADDED_WORDS - 1);
  localparam logic [BYTES_W-1:0] PAD_LAST_BYTES =
      BYTES_W'(PADDED_OCTETS - WORD_BYTES * (PADDED_WORDS - 1));
  localparam int unsigned START_GAP = 4 * MAX_PORTS + 6;  // cycles, at the largest port count
  localparam int unsigned GAP_W = $clog2(START_GAP);
  localparam int unsigned HEADER_WORDS = 3;  // the classifier's record comes by this word
  localparam int unsigned INDEX_W = $clog2(HEADER_WORDS + 1);

  typedef enum logic [1:0] {
    ST_CONTROL,
    ST_DATA,
    ST_PAD,
    ST_DISCARD
  } state_e;

  state_e                      state_q;
  state_e                      state_next;
  logic       [    WORD_W-1:0] control_q;
  logic       [     LEN_W-1:0] octets_q;
  logic                        sof_pending_q;
  logic       [PAD_WORD_W-1:0] pad_word_q;
  logic       [     GAP_W-1:0] gap_q;
  logic       [   INDEX_W-1:0] word_index_q;

  logic                        stream_open;
  logic                        beat;
  logic                        keep_ok;
  logic       [   BYTES_W-1:0] keep_bytes;
  logic       [    WORD_W-1:0] masked_data;
  logic       [     LEN_W-1:0] total;
  logic       [PAD_WORD_W-1:0] beat_word;

  // WORD TO THE INJECTION CONTEXT
  logic                        emit;
  logic                        emit_sof;
  logic                        emit_eof;
  logic       [    WORD_W-1:0] emit_data;
  logic       [   BYTES_W-1:0] emit_bytes;
  rx_status_e                  emit_status;
  logic                        emit_good;
  logic                        emit_error;
  logic       [     LEN_W-1:0] emit_octets;

  logic                        valid_q;
  logic                        sof_q;
  logic                        eof_q;
  logic       [    WORD_W-1:0] data_q;
  logic       [   BYTES_W-1:0] bytes_q;
  rx_status_e                  status_q;
  logic                        good_q;
  logic                        error_q;
  logic       [     LEN_W-1:0] good_octets_q;

  // HANDSHAKE
  // A padding word takes the cycle, so the port is not ready while padding. A control beat
  // waits for the start gap.
  assign stream_open = core_rst_n && bm_init_done;
  assign s_axis_cpu_tready = stream_open && (state_q != ST_PAD) &&
                             !(state_q == ST_CONTROL && gap_q != '0);
  assign beat = s_axis_cpu_tvalid && s_axis_cpu_tready;

  // KEEP CHECK
  // Every beat but the last is full. The last keeps a run of octets from lane 0.
  always_comb begin
    keep_ok    = 1'b1;
    keep_bytes = BYTES_W'(WORD_BYTES);
    if (!s_axis_cpu_tlast) begin
      keep_ok = (s_axis_cpu_tkeep == '1);
    end else begin
      unique case (s_axis_cpu_tkeep)
        8'h01:   keep_bytes = 4'd1;
        8'h03:   keep_bytes = 4'd2;
        8'h07:   keep_bytes = 4'd3;
        8'h0F:   keep_bytes = 4'd4;
        8'h1F:   keep_bytes = 4'd5;
        8'h3F:   keep_bytes = 4'd6;
        8'h7F:   keep_bytes = 4'd7;
        8'hFF:   keep_bytes = 4'd8;
        default: keep_ok = 1'b0;
      endcase
    end
  end

  always_comb begin
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      masked_data[8*lane+:8] = s_axis_cpu_tkeep[lane] ? s_axis_cpu_tdata[8*lane+:8] : 8'h00;
    end
  end

  assign total = octets_q + LEN_W'(keep_bytes);
  assign beat_word = octets_q[PAD_WORD_W+2:3];

  // FRAME STEPS
  always_comb begin
    state_next  = state_q;
    emit        = 1'b0;
    emit_sof    = 1'b0;
    emit_eof    = 1'b0;
    emit_data   = masked_data;
    emit_bytes  = keep_bytes;
    emit_status = RX_GOOD;
    emit_good   = 1'b0;
    emit_error  = 1'b0;
    emit_octets = total;
    unique case (state_q)
      ST_CONTROL: begin
        // A control beat with tlast is an empty frame, injected as a runt.
        if (beat && s_axis_cpu_tlast) begin
          emit        = 1'b1;
          emit_sof    = 1'b1;
          emit_eof    = 1'b1;
          emit_bytes  = '0;
          emit_status = RX_RUNT;
          emit_error  = 1'b1;
        end else if (beat) begin
          state_next = ST_DATA;
        end
      end
      ST_DATA: begin
        if (beat) begin
          emit     = 1'b1;
          emit_sof = sof_pending_q;
          if (!keep_ok) begin
            emit_eof    = 1'b1;
            emit_bytes  = '0;
            emit_status = RX_CODE;
            emit_error  = 1'b1;
            state_next  = s_axis_cpu_tlast ? ST_CONTROL : ST_DISCARD;
          end else if (total > LEN_W'(MAX_STORED_OCTETS)) begin
            emit_eof    = 1'b1;
            emit_status = RX_OVERSIZE;
            emit_error  = 1'b1;
            state_next  = s_axis_cpu_tlast ? ST_CONTROL : ST_DISCARD;
          end else if (!s_axis_cpu_tlast) begin
            emit_eof = 1'b0;
          end else if (total < LEN_W'(HEADER_OCTETS)) begin
            emit_eof    = 1'b1;
            emit_status = RX_RUNT;
            emit_error  = 1'b1;
            state_next  = ST_CONTROL;
          end else if (total < LEN_W'(PADDED_OCTETS)) begin
            // Short frame: fill the word with zero octets and pad up to the minimum.
            if (beat_word == PAD_LAST_WORD) begin
              emit_eof    = 1'b1;
              emit_bytes  = PAD_LAST_BYTES;
              emit_good   = 1'b1;
              emit_octets = LEN_W'(PADDED_OCTETS);
              state_next  = ST_CONTROL;
            end else begin
              emit_bytes = BYTES_W'(WORD_BYTES);
              state_next = ST_PAD;
            end
          end else begin
            emit_eof   = 1'b1;
            emit_good  = 1'b1;
            state_next = ST_CONTROL;
          end
        end
      end
      ST_PAD: begin
        emit        = 1'b1;
        emit_data   = '0;
        emit_eof    = (pad_word_q == PAD_LAST_WORD);
        emit_bytes  = emit_eof ? PAD_LAST_BYTES : BYTES_W'(WORD_BYTES);
        emit_good   = emit_eof;
        emit_octets = LEN_W'(PADDED_OCTETS);
        if (emit_eof) state_next = ST_CONTROL;
      end
      ST_DISCARD: begin
        if (beat && s_axis_cpu_tlast) state_next = ST_CONTROL;
      end
      default: state_next = ST_CONTROL;
    endcase
  end

  // FRAME STATE
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      state_q <= ST_CONTROL;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      octets_q      <= '0;
      sof_pending_q <= 1'b0;
    end else if (beat && (state_q == ST_CONTROL || state_q == ST_DATA)) begin
      octets_q      <= (state_q == ST_CONTROL) ? '0 : total;
      sof_pending_q <= (state_q == ST_CONTROL);
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      pad_word_q <= '0;
    end else if (state_next == ST_PAD) begin
      pad_word_q <= (state_q == ST_PAD) ? pad_word_q + PAD_WORD_W'(1) : beat_word + PAD_WORD_W'(1);
    end
  end

  // INJECTION REGISTER
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      valid_q <= 1'b0;
      good_q  <= 1'b0;
      error_q <= 1'b0;
    end else if (emit || valid_q || good_q || error_q) begin
      valid_q <= emit;
      good_q  <= emit_good;
      error_q <= emit_error;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      sof_q    <= 1'b0;
      eof_q    <= 1'b0;
      data_q   <= '0;
      bytes_q  <= '0;
      status_q <= RX_GOOD;
    end else if (emit) begin
      sof_q    <= emit_sof;
      eof_q    <= emit_eof;
      data_q   <= emit_data;
      bytes_q  <= emit_bytes;
      status_q <= emit_status;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      good_octets_q <= '0;
    end else if (emit_good) begin
      good_octets_q <= emit_octets;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      control_q <= '0;
    end else if (beat && state_q == ST_CONTROL) begin
      control_q <= s_axis_cpu_tdata;
    end
  end

  // START GAP
  // A frame starts no sooner than START_GAP cycles after the third word of the frame before,
  // or its last if shorter, because the classifier writes its header record by then. This
  // keeps the classifier's CPU record queue of 4 from overflowing at every port count.
  logic header_word;

  assign header_word = emit && (emit_sof || word_index_q != INDEX_W'(HEADER_WORDS));

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      word_index_q <= '0;
    end else if (header_word) begin
      word_index_q <= emit_sof ? INDEX_W'(1) : word_index_q + INDEX_W'(1);
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      gap_q <= '0;
    end else if (header_word || gap_q != '0) begin
      gap_q <= header_word ? GAP_W'(START_GAP - 1) : gap_q - GAP_W'(1);
    end
  end

  // OUTPUTS
  assign inject_valid  = valid_q;
  assign inject_sof    = sof_q;
  assign inject_eof    = eof_q;
  assign inject_data   = data_q;
  assign inject_bytes  = bytes_q;
  assign inject_status = status_q;
  assign inject_meta   = control_q;
  assign frame_good    = good_q;
  assign frame_octets  = good_octets_q;
  assign frame_error   = error_q;

endmodule

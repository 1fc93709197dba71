// Receive FIFO reader: turns XGMII words into mPacket tokens on the core clock.
module kt_rx_mm_reader
  import kt_pkg::*;
  import kt_rx_mm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 fifo_valid,
    input  logic   [XGMII_W-1:0] fifo_data,
    input  logic                 fifo_ready,
    output logic                 fifo_pop,
    input  logic                 rx_enable,
    input  logic                 rx_clock_ok,
    input  logic                 pmac_end_busy,  // a pMAC mPacket end is in the check stages
    output token_t               token,
    output logic                 start_taken     // the popped word is the next start token
);

  logic   [63:0] head_data;
  logic   [ 7:0] head_ctrl;
  logic          head_start;
  logic   [ 3:0] control_lane;  // first control lane, 8 for none
  logic   [ 7:0] control_char;
  logic          stopped;
  logic          start_hold;

  logic          open_q;  // an mPacket is open
  logic          part_q;  // the first half of its end word has gone
  logic          part_code_q;  // and that end is not a terminate
  logic          stop_q;  // input stopped in the last cycle
  logic          discard_q;  // a stop still owes its discard token
  logic          token_valid_q;
  token_t        token_q;  // valid field unused
  token_t        token_next;
  logic          open_next;
  logic          part_next;
  logic          discard_next;

  assign head_data = fifo_data[63:0];
  assign head_ctrl = fifo_data[71:64];
  assign head_start = head_ctrl[0] && (head_data[7:0] == XGMII_START);
  assign stopped = !rx_enable || !fifo_ready || !rx_clock_ok;

  // The delimiter of a new mPacket is read only after the last pMAC mPacket end has written
  // the reassembly state back. An end still in the token register has no route yet.
  assign start_hold = pmac_end_busy ||
      (token_valid_q && ((token_q.kind == TOKEN_END) || (token_q.kind == TOKEN_PART)));

  always_comb begin
    control_lane = 4'd8;
    for (int lane = 7; lane >= 0; lane--) begin
      if (head_ctrl[lane]) begin
        control_lane = 4'(lane);
      end
    end
  end

  assign control_char = head_data[8*control_lane[2:0]+:8];

  // TOKENS
  always_comb begin
    token_next          = '0;
    token_next.kind     = TOKEN_DATA;
    token_next.end_kind = END_TERMINATE;
    token_next.data     = head_data;
    fifo_pop            = 1'b0;
    open_next           = open_q;
    part_next           = part_q;
    discard_next        = discard_q || (stopped && !stop_q);

    if (stopped && (open_q || part_q)) begin
      fifo_pop            = fifo_valid;
      token_next.valid    = 1'b1;
      token_next.kind     = TOKEN_END;
      token_next.end_kind = END_ABORT;
      open_next           = 1'b0;
      part_next           = 1'b0;
    end else if (discard_q && !start_hold) begin
      fifo_pop         = stopped && fifo_valid;
      token_next.valid = 1'b1;
      token_next.kind  = TOKEN_DISCARD;
      discard_next     = stopped && !stop_q;
    end else if (stopped) begin
      fifo_pop = fifo_valid;
    end else begin
      if (part_q) begin
        token_next.valid    = 1'b1;
        token_next.kind     = TOKEN_END;
        token_next.end_kind = part_code_q ? END_CODE : END_TERMINATE;
        open_next           = 1'b0;
        part_next           = 1'b0;
      end else if (fifo_valid && head_start) begin
        if (open_q) begin
          // a start inside an mPacket ends it; the start word is read next
          token_next.valid    = 1'b1;
          token_next.kind     = TOKEN_END;
          token_next.end_kind = END_CODE;
          open_next           = 1'b0;
        end else if (!start_hold) begin
          fifo_pop         = 1'b1;
          token_next.valid = 1'b1;
          token_next.kind  = TOKEN_START;
          open_next        = head_ctrl[7:1] == '0;
          if (!open_next) begin
            token_next.end_kind = END_CODE;
          end
        end
      end else if (fifo_valid) begin
        fifo_pop = 1'b1;
        if (open_q) begin
          token_next.valid = 1'b1;
          token_next.count = control_lane;
          if (control_lane == 4'd8) begin
            token_next.kind = TOKEN_DATA;
          end else if (control_lane > 4'd4) begin
            token_next.kind = TOKEN_PART;
            part_next       = 1'b1;
          end else begin
            token_next.kind = TOKEN_END;
            open_next       = 1'b0;
            if (control_char != XGMII_TERM) begin
              token_next.end_kind = END_CODE;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      part_q <= 1'b0;
      stop_q <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      if (open_q != open_next) begin
        open_q <= open_next;
      end
      if (part_q != part_next) begin
        part_q <= part_next;
      end
      if (stop_q != stopped) begin
        stop_q <= stopped;
      end
      if (discard_q != discard_next) begin
        discard_q <= discard_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (part_next && !part_q) begin
      part_code_q <= control_char != XGMII_TERM;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
    end else if (token_valid_q || token_next.valid) begin
      token_valid_q <= token_next.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (token_next.valid) begin
      token_q <= token_next;
    end
  end

  always_comb begin
    token       = token_q;
    token.valid = token_valid_q;
  end

  assign start_taken = token_next.valid && (token_next.kind == TOKEN_START);

endmodule

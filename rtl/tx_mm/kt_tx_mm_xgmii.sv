// Transmit front end: reads the transmit FIFO and drives XGMII, with idle, fault and /E/.
module kt_tx_mm_xgmii
  import kt_pkg::*;
  import kt_tx_mm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               send_remote_fault,  // core domain level
    input  logic               fifo_ready,
    input  logic               fifo_valid,
    input  logic [XGMII_W-1:0] fifo_data,
    input  logic               fifo_mark,          // the word holds the SMD of a stamped frame
    output logic               fifo_pop,
    output logic               mark_sent,          // that word goes onto the pins at this edge
    output logic               mark_dropped,       // that word is dropped after an underrun
    output logic               mark_lane7,         // with mark_sent: SMD in lane 7, else lane 3
    output logic [ WORD_W-1:0] txd,
    output logic [        7:0] txc,
    output logic               underrun_toggle
);

  localparam logic [WORD_W-1:0] IDLE_DATA = {WORD_BYTES{XGMII_IDLE}};
  localparam logic [WORD_W-1:0] FAULT_DATA = {2{SEQ_REMOTE_FAULT, 8'h00, 8'h00, XGMII_SEQ}};
  localparam logic [7:0] FAULT_CTRL = 8'h11;
  // An mPacket cut short ends with /E/ and /T/, so the partner counts a code error.
  localparam logic [WORD_W-1:0] ABORT_DATA = {{6{XGMII_IDLE}}, XGMII_TERM, XGMII_ERROR};

  typedef enum logic [1:0] {
    OUT_IDLE  = 2'd0,
    OUT_FAULT = 2'd1,
    OUT_ABORT = 2'd2,
    OUT_DATA  = 2'd3
  } out_kind_e;

  out_kind_e              out_kind_q;
  out_kind_e              next_kind;
  logic                   remote_fault;
  logic                   in_packet_q;
  logic                   dropping_q;  // rest of an underrun mPacket, up to the next /S/
  logic                   start_wait_q;  // an /S/ word has been seen once
  logic                   popped_q;  // a word left the FIFO last clock
  logic                   start_hold;
  logic                   word_start;
  logic                   word_end;
  logic      [WORD_W-1:0] word_data;
  logic      [       7:0] word_ctrl;
  logic      [WORD_W-1:0] next_txd;
  logic      [       7:0] next_txc;
  logic                   next_in_packet;
  logic                   next_dropping;
  logic                   underrun;

  kt_sync u_fault_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(send_remote_fault),
      .sync_out(remote_fault)
  );

  assign word_data = fifo_data[WORD_W-1:0];
  assign word_ctrl = fifo_data[XGMII_W-1:WORD_W];

  always_comb begin
    word_start = 1'b0;
    word_end   = 1'b0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if (word_ctrl[lane] && word_data[8*lane+:8] == XGMII_START) word_start = 1'b1;
      if (word_ctrl[lane] && word_data[8*lane+:8] == XGMII_TERM) word_end = 1'b1;
    end
  end

  // WORD CHOICE
  always_comb begin
    next_kind      = OUT_IDLE;
    next_txd       = IDLE_DATA;
    next_txc       = '1;
    next_in_packet = in_packet_q;
    next_dropping  = dropping_q;
    fifo_pop       = 1'b0;
    underrun       = 1'b0;
    if (!fifo_ready) begin
      next_in_packet = 1'b0;
      next_dropping  = 1'b0;
      if (in_packet_q) begin
        next_kind = OUT_ABORT;
        next_txd  = ABORT_DATA;
      end
    end else if (start_hold) begin
      next_txd = IDLE_DATA;
    end else if (fifo_valid && (!dropping_q || word_start)) begin
      fifo_pop       = 1'b1;
      next_kind      = OUT_DATA;
      next_txd       = word_data;
      next_txc       = word_ctrl;
      next_dropping  = 1'b0;
      next_in_packet = word_start ? !word_end : (in_packet_q && !word_end);
    end else if (fifo_valid) begin
      fifo_pop = 1'b1;
    end else if (in_packet_q) begin
      next_kind      = OUT_ABORT;
      next_txd       = ABORT_DATA;
      next_in_packet = 1'b0;
      next_dropping  = 1'b1;
      underrun       = 1'b1;
    end else if (remote_fault) begin
      next_kind = OUT_FAULT;
      next_txd  = FAULT_DATA;
      next_txc  = FAULT_CTRL;
    end
  end

  // STAMP REQUESTS
  // A marked word always leaves with one of the two pulses, so the core's tag queue stays
  // in step.
  assign mark_sent    = fifo_pop && fifo_mark && (next_kind == OUT_DATA);
  assign mark_dropped = fifo_pop && fifo_mark && (next_kind != OUT_DATA);
  assign mark_lane7   = word_ctrl[0] && (word_data[7:0] == XGMII_START);

  // OUTPUT REGISTER
  // Loaded for every FIFO word and otherwise only when the filler changes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_kind_q <= OUT_IDLE;
      txd        <= IDLE_DATA;
      txc        <= '1;
    end else if (fifo_pop || next_kind != out_kind_q) begin
      out_kind_q <= next_kind;
      txd        <= next_txd;
      txc        <= next_txc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      dropping_q  <= 1'b0;
    end else if (next_in_packet != in_packet_q || next_dropping != dropping_q) begin
      in_packet_q <= next_in_packet;
      dropping_q  <= next_dropping;
    end
  end

  // An mPacket that follows an empty FIFO leaves one clock after its /S/ word is first
  // seen. By then the core has written more than two further words, so a write bubble of
  // a few core cycles or a late pointer synchronizer cannot starve the packet. Back to back
  // mPackets are not held, which would stretch the gap.
  assign start_hold = fifo_valid && word_start && !in_packet_q && !popped_q && !start_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_wait_q <= 1'b0;
    end else if (start_wait_q != start_hold) begin
      start_wait_q <= start_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped_q <= 1'b0;
    end else if (popped_q != fifo_pop) begin
      popped_q <= fifo_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      underrun_toggle <= 1'b0;
    end else if (underrun) begin
      underrun_toggle <= !underrun_toggle;
    end
  end

endmodule

// Receive MAC Merge of one port: XGMII front end, clock crossing, express and pMAC contexts.
module kt_rx_mm
  import kt_pkg::*;
  import kt_rx_mm_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                  core_clk,
    input  logic                  core_rst_n,
    input  logic                  xgmii_rx_clk,
    input  logic                  xgmii_rx_rst_n,
    input  logic           [63:0] xgmii_rxd,
    input  logic           [ 7:0] xgmii_rxc,
           kt_frame_if.src        express_out,
           kt_frame_if.src        pmac_out,
           kt_mm_if.rx            mm,
           kt_time_if.snk         time_bus,
    output logic                  time_locked      // core domain
);

  // RECEIVE DOMAIN
  ptp_time_t local_time;
  logic      local_locked;
  logic      local_stepping;
  logic      local_uncertain;

  kt_time_local rx_time (
      .clk(xgmii_rx_clk),
      .rst_n(xgmii_rx_rst_n),
      .mark_toggle(time_bus.mark_toggle),
      .mark(time_bus.mark),
      .mark_steps(time_bus.mark_steps),
      .steps(time_bus.steps),
      .local_time(local_time),
      .locked(local_locked),
      .stepping(local_stepping),
      .uncertain(local_uncertain)
  );

  logic                 write_valid;
  logic   [XGMII_W-1:0] write_data;
  stamp_t               write_stamp;
  logic                 write_full;
  logic                 write_ready;
  logic                 rx_local_fault;
  logic                 rx_remote_fault;
  logic                 rx_heartbeat;

  kt_rx_mm_front front (
      .clk(xgmii_rx_clk),
      .rst_n(xgmii_rx_rst_n),
      .xgmii_rxd(xgmii_rxd),
      .xgmii_rxc(xgmii_rxc),
      .rx_enable(mm.rx_enable),
      .fifo_valid(write_valid),
      .fifo_data(write_data),
      .fifo_full(write_full),
      .fifo_ready(write_ready),
      .fifo_stamp(write_stamp),
      .local_time(local_time),
      .local_uncertain(local_uncertain),
      .local_stepping(local_stepping),
      .local_fault(rx_local_fault),
      .remote_fault(rx_remote_fault),
      .heartbeat(rx_heartbeat)
  );

  // CLOCK CROSSING
  logic                 read_valid;
  logic   [ FIFO_W-1:0] read_word;
  logic   [XGMII_W-1:0] read_data;
  stamp_t               read_stamp;
  logic                 read_ready;
  logic                 read_pop;

  kt_async_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) rx_fifo (
      .wr_clk  (xgmii_rx_clk),
      .wr_rst_n(xgmii_rx_rst_n),
      .wr_valid(write_valid),
      .wr_data ({write_stamp, write_data}),
      .wr_full (write_full),
      .wr_ready(write_ready),
      .rd_clk  (core_clk),
      .rd_rst_n(core_rst_n),
      .rd_pop  (read_pop),
      .rd_valid(read_valid),
      .rd_data (read_word),
      .rd_ready(read_ready)
  );

  // READ REGISTER
  // The FIFO's valid and ready carry the core reset, so the reader takes the oldest word and
  // the ready from registers instead. A word held when the read side freezes is dropped with
  // the rest of the FIFO.
  logic                 head_valid_q;
  logic   [ FIFO_W-1:0] head_word_q;
  logic                 head_ready_q;
  logic                 head_pop;  // the reader takes the held word
  logic                 head_load;

  assign head_load = read_valid && (!head_valid_q || head_pop);
  assign read_pop  = head_load;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      head_valid_q <= 1'b0;
    end else if (!read_ready) begin
      head_valid_q <= 1'b0;
    end else if (head_load || head_pop) begin
      head_valid_q <= head_load;
    end
  end

  always_ff @(posedge core_clk) begin
    if (head_load) begin
      head_word_q <= read_word;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      head_ready_q <= 1'b0;
    end else if (head_ready_q != read_ready) begin
      head_ready_q <= read_ready;
    end
  end

  assign {read_stamp, read_data} = head_word_q;

  logic [3:0] status_seen;  // lock, heartbeat, remote fault, local fault

  kt_sync #(
      .WIDTH(4)
  ) status_sync (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .async_in({local_locked, rx_heartbeat, rx_remote_fault, rx_local_fault}),
      .sync_out(status_seen)
  );

  assign time_locked = status_seen[3];

  // RECEIVE CLOCK MONITOR
  localparam logic [CLOCK_TIMEOUT_W-1:0] TIMEOUT_LAST = '1;

  logic                       heartbeat_last_q;
  logic [CLOCK_TIMEOUT_W-1:0] silence_q;  // core cycles since the last heartbeat edge
  logic                       clock_ok_q;
  logic                       heartbeat_edge;

  assign heartbeat_edge = status_seen[2] != heartbeat_last_q;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      heartbeat_last_q <= 1'b0;
    end else if (heartbeat_edge) begin
      heartbeat_last_q <= status_seen[2];
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      silence_q <= '0;
    end else if (heartbeat_edge) begin
      silence_q <= '0;
    end else if (silence_q != TIMEOUT_LAST) begin
      silence_q <= silence_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      clock_ok_q <= 1'b0;
    end else if (heartbeat_edge) begin
      clock_ok_q <= 1'b1;
    end else if (silence_q == TIMEOUT_LAST) begin
      clock_ok_q <= 1'b0;
    end
  end

  assign mm.rx_ready     = read_ready;
  assign mm.rx_clock_ok  = clock_ok_q;
  assign mm.local_fault  = status_seen[0] && read_ready && clock_ok_q;
  assign mm.remote_fault = status_seen[1] && read_ready && clock_ok_q;

  // CORE PIPELINE
  // Runs on the port's gated clock. The FIFO's read side, the status synchronizers and the
  // clock monitor stay on the core clock, so that the FIFO reset handshake completes and the
  // link status follows the line while the port is parked.
  logic gated_clk;

  kt_clock_gate core_gate (
      .clk        (core_clk),
      .enable     (mm.clock_on),
      .test_enable(1'b0),
      .gated_clk  (gated_clk)
  );

  token_t   token;
  logic     start_taken;
  release_t release_word;
  outcome_t outcome;
  logic     pmac_end_busy;
  logic     pmac_close;

  kt_rx_mm_reader reader (
      .clk(gated_clk),
      .rst_n(core_rst_n),
      .fifo_valid(head_valid_q),
      .fifo_data(read_data),
      .fifo_ready(head_ready_q),
      .fifo_pop(head_pop),
      .rx_enable(mm.rx_enable),
      .rx_clock_ok(clock_ok_q),
      .pmac_end_busy(pmac_end_busy),
      .token(token),
      .start_taken(start_taken)
  );

  kt_rx_mm_decode decode (
      .clk(gated_clk),
      .rst_n(core_rst_n),
      .token(token),
      .pmac_close(pmac_close),
      .release_out(release_word)
  );

  kt_rx_mm_check check (
      .clk(gated_clk),
      .rst_n(core_rst_n),
      .release_in(release_word),
      .pmac_close(pmac_close),
      .pmac_end_busy(pmac_end_busy),
      .outcome(outcome)
  );

  // STAMP PIPELINE
  // The stamp of each start word follows its token through s1 to s4 beside the pipeline,
  // whose stages all move every cycle. Starts can come in consecutive cycles.
  stamp_t stamp_token_q;
  stamp_t stamp_release_q;
  stamp_t stamp_stage_q;
  stamp_t stamp_outcome_q;
  logic   start_stage_q;
  logic   start_release;

  assign start_release = release_word.valid && release_word.crc_init;

  always_ff @(posedge gated_clk) begin
    if (start_taken) begin
      stamp_token_q <= read_stamp;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (token.valid && (token.kind == TOKEN_START)) begin
      stamp_release_q <= stamp_token_q;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (start_release) begin
      stamp_stage_q <= stamp_release_q;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!core_rst_n) begin
      start_stage_q <= 1'b0;
    end else if (start_stage_q || start_release) begin
      start_stage_q <= start_release;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (start_stage_q) begin
      stamp_outcome_q <= stamp_stage_q;
    end
  end

  kt_rx_mm_output output_stage (
      .clk(gated_clk),
      .rst_n(core_rst_n),
      .outcome(outcome),
      .outcome_stamp(stamp_outcome_q),
      .express_valid(express_out.valid),
      .express_sof(express_out.sof),
      .express_eof(express_out.eof),
      .express_data(express_out.data),
      .express_bytes(express_out.bytes),
      .express_status(express_out.status),
      .express_meta(express_out.meta),
      .pmac_valid(pmac_out.valid),
      .pmac_sof(pmac_out.sof),
      .pmac_eof(pmac_out.eof),
      .pmac_data(pmac_out.data),
      .pmac_bytes(pmac_out.bytes),
      .pmac_status(pmac_out.status),
      .pmac_meta(pmac_out.meta),
      .events(mm.rx_ev)
  );

  assign mm.rx_idle = !token.valid && !express_out.valid && !pmac_out.valid;

endmodule

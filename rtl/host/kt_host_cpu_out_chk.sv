// Assertions on the CPU stream credits and the AXI4-Stream to the CPU.
module kt_host_cpu_out_chk
  import kt_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input logic                     core_clk,
    input logic                     core_rst_n,
    input logic                     bm_init_done,
    input logic                     cell_valid,
    input logic                     cell_abort,
    input logic                     cell_credit,
    input logic                     cell_done,
    input logic                     m_axis_cpu_tvalid,
    input logic                     m_axis_cpu_tready,
    input logic [       WORD_W-1:0] m_axis_cpu_tdata,
    input logic [   WORD_BYTES-1:0] m_axis_cpu_tkeep,
    input logic                     m_axis_cpu_tlast,
    input logic [$clog2(ENTRIES):0] entry_count_q
);

  localparam int unsigned HELD_W = 4;

  localparam int unsigned META_BEATS = 2;

  logic [HELD_W-1:0] held_q;  // cells received and not yet credited
  logic [       1:0] beat_q;  // beats taken of the frame, up to the two metadata beats

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      held_q <= '0;
    end else if ((cell_valid && !cell_abort) || cell_credit) begin
      held_q <= held_q + HELD_W'(cell_valid && !cell_abort) - HELD_W'(cell_credit);
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      beat_q <= '0;
    end else if (m_axis_cpu_tvalid && m_axis_cpu_tready) begin
      if (m_axis_cpu_tlast) beat_q <= '0;
      else if (beat_q != 2'(META_BEATS)) beat_q <= beat_q + 2'd1;
    end
  end

  // CREDITS AND QUEUE
  assert property (@(posedge core_clk) disable iff (!core_rst_n) held_q <= HELD_W'(TX_CELL_CREDITS))
  else $error("more cells held than the stream has credits");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) cell_credit |-> held_q != '0)
  else $error("credit returned for a cell never received");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      cell_valid |-> 32'(entry_count_q) < ENTRIES)
  else $error("CPU stream entry queue overflow");

  // AXI4-STREAM
  assert property (@(posedge core_clk) !(core_rst_n && bm_init_done) |-> !m_axis_cpu_tvalid)
  else $error("stream to the CPU valid in reset or before initialization");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axis_cpu_tvalid && !m_axis_cpu_tready |=> m_axis_cpu_tvalid
          && $stable(
      m_axis_cpu_tdata
  ) && $stable(
      m_axis_cpu_tkeep
  ) && $stable(
      m_axis_cpu_tlast
  ))
  else $error("beat to the CPU dropped or changed before tready");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axis_cpu_tvalid && !m_axis_cpu_tlast |-> m_axis_cpu_tkeep == '1)
  else $error("partial beat before the end of a frame");

  // A last beat keeps a run of octets from lane 0, or none after an abort.
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axis_cpu_tvalid && m_axis_cpu_tlast |->
          ((m_axis_cpu_tkeep & (m_axis_cpu_tkeep + WORD_BYTES'(1))) == '0))
  else $error("last beat keeps octets that are not contiguous from lane 0");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      m_axis_cpu_tvalid && m_axis_cpu_tlast |-> beat_q == 2'(META_BEATS))
  else $error("frame ends on a metadata beat");

endmodule

bind kt_host_cpu_out kt_host_cpu_out_chk #(
    .ENTRIES(ENTRIES)
) u_chk (
    .core_clk         (core_clk),
    .core_rst_n       (core_rst_n),
    .bm_init_done     (bm_init_done),
    .cell_valid       (cell_valid),
    .cell_abort       (cell_abort),
    .cell_credit      (cell_credit),
    .cell_done        (cell_done),
    .m_axis_cpu_tvalid(m_axis_cpu_tvalid),
    .m_axis_cpu_tready(m_axis_cpu_tready),
    .m_axis_cpu_tdata (m_axis_cpu_tdata),
    .m_axis_cpu_tkeep (m_axis_cpu_tkeep),
    .m_axis_cpu_tlast (m_axis_cpu_tlast),
    .entry_count_q    (entry_count_q)
);

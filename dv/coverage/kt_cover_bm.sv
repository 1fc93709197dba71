// Cover points of the buffer manager's drop reasons, bound to kt_bm in the coverage builds.
module kt_cover_bm
  import kt_bm_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 6,
    localparam int unsigned NUM_CTX   = 2 * NUM_PORTS + 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [NUM_CTX-1:0][NUM_DROP_REASONS-1:0] drop_pulse,
    input logic [NUM_PORTS:0]                       egress_drop
);

  logic [NUM_DROP_REASONS-1:0] reason_seen;

  always_comb begin
    reason_seen = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      reason_seen = reason_seen | drop_pulse[ctx];
    end
  end

  // DROP REASONS
  // Drain drops are counted from the egress, the other reasons from the writers.
  bm_drop_rx_error :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[DROP_RX_ERROR]);
  bm_drop_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[DROP_RESERVE]);
  bm_drop_pending :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[DROP_PENDING]);
  bm_drop_truncate :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[DROP_TRUNCATE]);
  bm_drop_admission :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[DROP_ADMISSION]);
  bm_drop_decision :
  cover property (@(posedge clk) disable iff (!rst_n) reason_seen[DROP_DECISION]);
  bm_drop_drain :
  cover property (@(posedge clk) disable iff (!rst_n) egress_drop != '0);

endmodule

bind kt_bm kt_cover_bm #(
    .NUM_PORTS(NUM_PORTS)
) u_kt_cover_bm (
    .clk(core_clk),
    .rst_n(core_rst_n),
    .drop_pulse(drop_pulse),
    .egress_drop(egress_drop)
);

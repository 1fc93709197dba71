// Cover points of the resets at the switch pins, bound to kt_switch in the coverage builds.
module kt_cover_switch #(
    parameter int unsigned NUM_PORTS = 6
) (
    input logic                      core_clk,
    input logic                      core_rst_n,
    input logic [NUM_PORTS-1:0]      xgmii_rx_rst_n,
    input logic [NUM_PORTS-1:0]      xgmii_tx_rst_n,
    input logic [NUM_PORTS-1:0][7:0] xgmii_rxc,
    input logic [NUM_PORTS-1:0][7:0] xgmii_txc
);

  // PIN ACTIVITY
  // Sampled one core cycle back, so the pins show the traffic from before a reset.
  logic                 core_rst_q;
  logic [NUM_PORTS-1:0] rx_rst_q;
  logic [NUM_PORTS-1:0] tx_rst_q;
  logic [NUM_PORTS-1:0] rx_busy_q;  // frame octets on the receive pins
  logic [NUM_PORTS-1:0] tx_busy_q;

  always_ff @(posedge core_clk) begin
    core_rst_q <= core_rst_n;
    rx_rst_q   <= xgmii_rx_rst_n;
    tx_rst_q   <= xgmii_tx_rst_n;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_busy_q[port] <= xgmii_rxc[port] != 8'hFF;
      tx_busy_q[port] <= xgmii_txc[port] != 8'hFF;
    end
  end

  logic                 core_fall;
  logic [NUM_PORTS-1:0] rx_fall;
  logic [NUM_PORTS-1:0] tx_fall;
  logic                 ports_out_of_reset;

  assign core_fall = core_rst_q && !core_rst_n;
  assign rx_fall = rx_rst_q & ~xgmii_rx_rst_n;
  assign tx_fall = tx_rst_q & ~xgmii_tx_rst_n;
  assign ports_out_of_reset = (&xgmii_rx_rst_n) && (&xgmii_tx_rst_n);

  // RESETS ALONE WITH A FRAME IN FLIGHT
  reset_core_in_frame :
  cover property (@(posedge core_clk)
      core_fall && ports_out_of_reset && ((rx_busy_q | tx_busy_q) != '0));
  reset_rx_in_frame :
  cover property (@(posedge core_clk)
      ((rx_fall & rx_busy_q) != '0) && core_rst_n && (&xgmii_tx_rst_n) &&
      $onehot(
      ~xgmii_rx_rst_n
  ));
  reset_tx_in_frame :
  cover property (@(posedge core_clk)
      ((tx_fall & tx_busy_q) != '0) && core_rst_n && (&xgmii_rx_rst_n) &&
      $onehot(
      ~xgmii_tx_rst_n
  ));

endmodule

bind kt_switch kt_cover_switch #(
    .NUM_PORTS(NUM_PORTS)
) u_kt_cover_switch (
    .core_clk(core_clk),
    .core_rst_n(core_rst_n),
    .xgmii_rx_rst_n(xgmii_rx_rst_n),
    .xgmii_tx_rst_n(xgmii_tx_rst_n),
    .xgmii_rxc(xgmii_rxc),
    .xgmii_txc(xgmii_txc)
);

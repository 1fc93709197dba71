// Reset from unknown state: every control output of the switch is known once its reset ends.
`timescale 1ns / 1ps

module kt_gls_reset_tb;

  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned NUM_CELLS = 4096;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned RESET_CYCLES = 16;  // the specification asks for at least 8
  localparam int unsigned CHECK_CYCLES = 500;  // core cycles checked after reset
  localparam realtime CORE_HALF = 1.389;  // 360 MHz
  localparam realtime XGMII_HALF = 3.2;  // 156.25 MHz
  localparam logic [63:0] IDLE_DATA = {8{8'h07}};

  // CLOCKS AND RESETS
  // The XGMII clocks start at their own phases, so no edge of one domain lines up with
  // another's by construction.
  logic                       core_clk = 1'b0;
  logic                       core_rst_n = 1'b0;
  logic [NUM_PORTS-1:0]       xgmii_rx_clk = '0;
  logic [NUM_PORTS-1:0]       xgmii_tx_clk = '0;
  logic [NUM_PORTS-1:0]       xgmii_rx_rst_n = '0;
  logic [NUM_PORTS-1:0]       xgmii_tx_rst_n = '0;

  always #(CORE_HALF) core_clk = ~core_clk;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_clock
    initial begin
      #(0.37 * (port + 1));
      forever #(XGMII_HALF) xgmii_rx_clk[port] = ~xgmii_rx_clk[port];
    end
    initial begin
      #(0.61 * (port + 1));
      forever #(XGMII_HALF) xgmii_tx_clk[port] = ~xgmii_tx_clk[port];
    end
  end

  // OUTPUTS
  logic [NUM_PORTS-1:0][63:0] xgmii_txd;
  logic [NUM_PORTS-1:0][ 7:0] xgmii_txc;
  logic                       s_axil_awready;
  logic                       s_axil_wready;
  logic                       s_axil_bvalid;
  logic [              1:0] s_axil_bresp;
  logic                       s_axil_arready;
  logic                       s_axil_rvalid;
  logic [             31:0] s_axil_rdata;
  logic [              1:0] s_axil_rresp;
  logic                       m_axis_cpu_tvalid;
  logic [             63:0] m_axis_cpu_tdata;
  logic [              7:0] m_axis_cpu_tkeep;
  logic                       m_axis_cpu_tlast;
  logic                       s_axis_cpu_tready;
  logic                       irq;
  logic                       pps;
  logic [NUM_PORTS*NUM_CLASSES-1:0] sched_gates;
  logic [        NUM_PORTS-1:0] sched_hold;

  // SWITCH
  // A netlist has its sizes built in and takes no parameters.
  kt_switch
`ifndef KT_NETLIST
  #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  )
`endif
  u_switch (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .xgmii_rx_clk     (xgmii_rx_clk),
      .xgmii_rx_rst_n   (xgmii_rx_rst_n),
      .xgmii_rxd        ({NUM_PORTS{IDLE_DATA}}),
      .xgmii_rxc        ({NUM_PORTS{8'hFF}}),
      .xgmii_tx_clk     (xgmii_tx_clk),
      .xgmii_tx_rst_n   (xgmii_tx_rst_n),
      .xgmii_txd        (xgmii_txd),
      .xgmii_txc        (xgmii_txc),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (20'd0),
      .s_axil_awprot    (3'd0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (32'd0),
      .s_axil_wstrb     (4'd0),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (1'b0),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (20'd0),
      .s_axil_arprot    (3'd0),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (1'b0),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axis_cpu_tvalid(m_axis_cpu_tvalid),
      .m_axis_cpu_tready(1'b1),
      .m_axis_cpu_tdata (m_axis_cpu_tdata),
      .m_axis_cpu_tkeep (m_axis_cpu_tkeep),
      .m_axis_cpu_tlast (m_axis_cpu_tlast),
      .s_axis_cpu_tvalid(1'b0),
      .s_axis_cpu_tready(s_axis_cpu_tready),
      .s_axis_cpu_tdata (64'd0),
      .s_axis_cpu_tkeep (8'd0),
      .s_axis_cpu_tlast (1'b0),
      .irq              (irq),
      .pps              (pps),
      .sched_gates      (sched_gates),
      .sched_hold       (sched_hold)
  );

  // HANDSHAKE FLOP STARTS
  // The FIFO handshake flops are not reset. In hardware each powers up as 0 or 1 and the
  // handshake settles from either, but from X a four-state simulation never resolves them.
  // So each takes its bit of the seed's start values at its first clock edge, and every other
  // flop starts unknown.
`ifdef KT_NETLIST
`include "kt_gls_reset_starts.svh"

  int unsigned start_seed;

  initial begin
    if (!$value$plusargs("start_seed=%d", start_seed) || start_seed < 1 ||
        start_seed > START_SEEDS) begin
      $fatal(1, "RESET X CHECK FAILED: +start_seed=1 to %0d is needed", START_SEEDS);
    end
    start_bits = STARTS[start_seed-1];
    $display("start seed %0d: %0d handshake flops of %0d FIFOs, %0d of them at 1", start_seed,
             HANDSHAKE_FLOPS, HANDSHAKE_FIFOS, $countones(start_bits));
    start_handshake_flops();
  end
`endif

  // CHECKS
  // Outputs are sampled at the falling edge of their own clock, half a cycle after the
  // rising edge that sets them.
  int unsigned misses = 0;
  int unsigned core_checks = 0;
  int unsigned port_checks [NUM_PORTS];
  bit          core_checking = 1'b0;
  bit          port_checking [NUM_PORTS];

  function automatic void miss(string what, string value);
    misses++;
    if (misses <= 20) $display("MISS at %0t: %s is %s", $realtime, what, value);
  endfunction

  always @(negedge core_clk) begin
    if (core_checking) begin
      core_checks++;
      if ($isunknown(s_axil_awready)) miss("s_axil_awready", $sformatf("%b", s_axil_awready));
      if ($isunknown(s_axil_wready)) miss("s_axil_wready", $sformatf("%b", s_axil_wready));
      if ($isunknown(s_axil_bvalid)) miss("s_axil_bvalid", $sformatf("%b", s_axil_bvalid));
      if ($isunknown(s_axil_arready)) miss("s_axil_arready", $sformatf("%b", s_axil_arready));
      if ($isunknown(s_axil_rvalid)) miss("s_axil_rvalid", $sformatf("%b", s_axil_rvalid));
      if ($isunknown(m_axis_cpu_tvalid)) begin
        miss("m_axis_cpu_tvalid", $sformatf("%b", m_axis_cpu_tvalid));
      end
      if ($isunknown(s_axis_cpu_tready)) begin
        miss("s_axis_cpu_tready", $sformatf("%b", s_axis_cpu_tready));
      end
      if ($isunknown(irq)) miss("irq", $sformatf("%b", irq));
      if ($isunknown(pps)) miss("pps", $sformatf("%b", pps));
      if ($isunknown(sched_gates)) miss("sched_gates", $sformatf("%b", sched_gates));
      if ($isunknown(sched_hold)) miss("sched_hold", $sformatf("%b", sched_hold));
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_check
    always @(negedge xgmii_tx_clk[port]) begin
      if (port_checking[port]) begin
        port_checks[port]++;
        if ($isunknown(xgmii_txc[port])) begin
          miss($sformatf("xgmii_txc[%0d]", port), $sformatf("%b", xgmii_txc[port]));
        end
      end
    end
  end

  // The check means something only if the flops start unknown, so the outputs are sampled
  // once before the first clock edge as well.
  bit start_unknown;

  initial begin
    #0.3;
    start_unknown = $isunknown(
        {xgmii_txc, irq, m_axis_cpu_tvalid, s_axis_cpu_tready, pps, sched_hold}
    );
  end

  // SEQUENCE
  initial begin
    foreach (port_checking[port]) begin
      port_checking[port] = 1'b0;
      port_checks[port]   = 0;
    end
    repeat (RESET_CYCLES * 3) @(posedge core_clk);

    // Every reset ends at a rising edge of its own clock, the XGMII ones first.
    for (int port = 0; port < int'(NUM_PORTS); port++) begin
      @(posedge xgmii_rx_clk[port]);
      xgmii_rx_rst_n[port] <= 1'b1;
      @(posedge xgmii_tx_clk[port]);
      xgmii_tx_rst_n[port] <= 1'b1;
      port_checking[port]  <= 1'b1;
    end
    @(posedge core_clk);
    core_rst_n    <= 1'b1;
    core_checking <= 1'b1;

    repeat (CHECK_CYCLES) @(posedge core_clk);
    @(negedge core_clk);

    if (!start_unknown) begin
      $error("RESET X CHECK FAILED: outputs known before the first clock edge, not started from X");
    end else if (misses == 0 && core_checks >= CHECK_CYCLES && port_checks[0] != 0) begin
      $display("RESET X CHECK PASSED: %0d core cycles, %0d and %0d transmit cycles, no unknown",
               core_checks, port_checks[0], port_checks[NUM_PORTS-1]);
    end else begin
      $error("RESET X CHECK FAILED: %0d misses in %0d core cycles", misses, core_checks);
    end
    $finish;
  end

endmodule

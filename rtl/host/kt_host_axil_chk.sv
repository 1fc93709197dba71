// Assertions on the AXI4-Lite slave and the register bus requests of the host.
module kt_host_axil_chk #(
    parameter int unsigned NUM_WINDOWS = 16
) (
    input logic                   core_clk,
    input logic                   core_rst_n,
    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_arready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [           31:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic [NUM_WINDOWS-1:0] window_req,
    input logic [NUM_WINDOWS-1:0] window_ack,
    input logic [NUM_WINDOWS-1:0] window_ack_tag,
    input logic                   bus_tag,
    input logic [NUM_WINDOWS-1:0] select_q,
    input logic                   req_q,
    input logic                   waiting,         // the host waits for an answer
    input logic                   ack_seen         // the host takes the answer
);

  logic outstanding_q;  // a request has gone out and no ack or response has ended it

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      outstanding_q <= 1'b0;
    end else if (|window_req || s_axil_bvalid || s_axil_rvalid) begin
      outstanding_q <= |window_req;
    end
  end

  // Tag of the last request to each window, kept apart from the host's own.
  logic [NUM_WINDOWS-1:0] expect_tag_q;
  logic [NUM_WINDOWS-1:0] ack_current;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      expect_tag_q <= '0;
    end else if (|window_req) begin
      expect_tag_q <= expect_tag_q ^ window_req;
    end
  end

  assign ack_current = window_ack & select_q & ~(window_ack_tag ^ expect_tag_q);

  // RESET
  // Checked without the reset disable: nothing may complete while the core is in reset.
  assert property (@(posedge core_clk)
      !core_rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_arready
                        || s_axil_bvalid || s_axil_rvalid))
  else $error("AXI4-Lite handshake offered during reset");

  // ONE TRANSACTION AT A TIME
  assert property (@(posedge core_clk) disable iff (!core_rst_n) s_axil_awready == s_axil_wready)
  else $error("write address and data not accepted together");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !(s_axil_awready && s_axil_arready))
  else $error("read and write accepted together");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) !(s_axil_bvalid && s_axil_rvalid))
  else $error("two responses at once");

  // RESPONSES HELD
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before bready");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response dropped or changed before rready");

  // REGISTER BUS
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $onehot0(window_req))
  else $error("request to more than one window");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) |window_req |=> window_req == '0)
  else $error("request longer than one cycle");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) |window_req |-> !outstanding_q)
  else $error("new request before the previous one ended");

  // A late answer may land in the request cycle, but never the answer to that request.
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      req_q |-> !(|(window_ack & select_q & ~(window_ack_tag ^ {NUM_WINDOWS{bus_tag}}))))
  else $error("unit acknowledged in its request cycle");

  // TAGS
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      |window_req |-> bus_tag == !(|(expect_tag_q & window_req)))
  else $error("request tag did not toggle on its window");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) ack_seen |-> |ack_current)
  else $error("answer taken whose tag is not that of the outstanding request");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      waiting && !req_q && |ack_current |-> ack_seen)
  else $error("answer to the outstanding request discarded");

endmodule

bind kt_host_axil kt_host_axil_chk u_chk (
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .window_req    (window_req),
    .window_ack    (window_ack),
    .window_ack_tag(window_ack_tag),
    .bus_tag       (bus_tag),
    .select_q      (select_q),
    .req_q         (req_q),
    .waiting       (state_q == ST_WAIT),
    .ack_seen      (ack_seen)
);

// Host unit: register access over AXI4-Lite, configuration apply, interrupts and the CPU port.
module kt_host
  import kt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 6,
    parameter int unsigned NUM_CELLS = 16384
) (
    input logic core_clk,
    input logic core_rst_n,

    // AXI4-LITE SLAVE
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // AXI4-STREAM TO THE CPU
    output logic                  m_axis_cpu_tvalid,
    input  logic                  m_axis_cpu_tready,
    output logic [    WORD_W-1:0] m_axis_cpu_tdata,
    output logic [WORD_BYTES-1:0] m_axis_cpu_tkeep,
    output logic                  m_axis_cpu_tlast,

    // AXI4-STREAM FROM THE CPU
    input  logic                  s_axis_cpu_tvalid,
    output logic                  s_axis_cpu_tready,
    input  logic [    WORD_W-1:0] s_axis_cpu_tdata,
    input  logic [WORD_BYTES-1:0] s_axis_cpu_tkeep,
    input  logic                  s_axis_cpu_tlast,

    output logic irq,

    // UNIT WINDOWS
    kt_reg_if.host port_regs      [NUM_PORTS],
    kt_reg_if.host classifier_regs,
    kt_reg_if.host fdb_regs,
    kt_reg_if.host bm_regs,
    kt_reg_if.host sched_regs,
    kt_reg_if.host time_regs,

    // CPU CONTEXT AND STREAM
    kt_frame_if.src cpu_inject,
    kt_cell_if.snk  cpu_stream,

    // PTP TIME
    kt_time_if.snk time_bus,

    input logic                 bm_init_done,
    input logic [NUM_PORTS-1:0] port_up,
    input logic [NUM_PORTS-1:0] port_enabled
);

  localparam int unsigned NUM_WINDOWS = 16;

  logic [ NUM_WINDOWS-1:0]       window_req;
  logic [ NUM_WINDOWS-1:0]       window_ack;
  logic [ NUM_WINDOWS-1:0]       window_err;
  logic [ NUM_WINDOWS-1:0][31:0] window_rdata;
  logic [ NUM_WINDOWS-1:0]       window_ack_tag;
  logic                          bus_we;
  logic [REG_OFFSET_W-1:0]       bus_addr;
  logic [            31:0]       bus_wdata;
  logic [             3:0]       bus_wstrb;
  logic                          bus_tag;
  logic                          apply;
  logic                          late_answer;

  logic [   NUM_PORTS-1:0][ 3:0] port_events;
  logic                          to_cpu_frame;
  logic [       LEN_W-1:0]       to_cpu_octets;
  logic                          to_cpu_abort;
  logic                          from_cpu_frame;
  logic [       LEN_W-1:0]       from_cpu_octets;
  logic                          from_cpu_error;

  // REGISTER ACCESS
  kt_host_axil #(
      .NUM_PORTS(NUM_PORTS)
  ) u_axil (
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .window_req    (window_req),
      .bus_we        (bus_we),
      .bus_addr      (bus_addr),
      .bus_wdata     (bus_wdata),
      .bus_wstrb     (bus_wstrb),
      .bus_tag       (bus_tag),
      .window_ack    (window_ack),
      .window_err    (window_err),
      .window_rdata  (window_rdata),
      .window_ack_tag(window_ack_tag),
      .late_answer   (late_answer)
  );

  // HOST WINDOW
  kt_host_regs #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_regs (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .req              (window_req[UNIT_HOST]),
      .we               (bus_we),
      .addr             (bus_addr),
      .wdata            (bus_wdata),
      .wstrb            (bus_wstrb),
      .tag              (bus_tag),
      .ack              (window_ack[UNIT_HOST]),
      .err              (window_err[UNIT_HOST]),
      .rdata            (window_rdata[UNIT_HOST]),
      .ack_tag          (window_ack_tag[UNIT_HOST]),
      .apply            (apply),
      .late_answer      (late_answer),
      .time_now         (time_bus.now),
      .time_step        (time_bus.step),
      .port_events      (port_events),
      .classifier_events(classifier_regs.events),
      .fdb_events       (fdb_regs.events),
      .bm_events        (bm_regs.events),
      .sched_events     (sched_regs.events),
      .time_events      (time_regs.events),
      .irq              (irq),
      .bm_init_done     (bm_init_done),
      .port_up          (port_up),
      .port_enabled     (port_enabled),
      .to_cpu_frame     (to_cpu_frame),
      .to_cpu_octets    (to_cpu_octets),
      .to_cpu_abort     (to_cpu_abort),
      .from_cpu_frame   (from_cpu_frame),
      .from_cpu_octets  (from_cpu_octets),
      .from_cpu_error   (from_cpu_error)
  );

  // PORT WINDOWS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port_window
    assign port_regs[port].req   = window_req[UNIT_PORT0+port];
    assign port_regs[port].we    = bus_we;
    assign port_regs[port].addr  = bus_addr;
    assign port_regs[port].wdata = bus_wdata;
    assign port_regs[port].wstrb = bus_wstrb;
    assign port_regs[port].tag   = bus_tag;
    assign port_regs[port].apply = apply;
    assign window_ack[UNIT_PORT0+port]   = port_regs[port].ack;
    assign window_err[UNIT_PORT0+port]   = port_regs[port].err;
    assign window_rdata[UNIT_PORT0+port] = port_regs[port].rdata;
    assign window_ack_tag[UNIT_PORT0+port] = port_regs[port].ack_tag;
    assign port_events[port] = port_regs[port].events;
  end

  // Windows of absent ports and the spare windows never see a request.
  for (
      genvar window = int'(UNIT_PORT0) + NUM_PORTS; window < int'(UNIT_CLASSIFIER); window++
  ) begin : gen_absent_port
    assign window_ack[window] = 1'b0;
    assign window_err[window] = 1'b0;
    assign window_rdata[window] = '0;
    assign window_ack_tag[window] = 1'b0;
  end

  for (genvar window = int'(UNIT_TIME) + 1; window < NUM_WINDOWS; window++) begin : gen_spare
    assign window_ack[window] = 1'b0;
    assign window_err[window] = 1'b0;
    assign window_rdata[window] = '0;
    assign window_ack_tag[window] = 1'b0;
  end

  // UNIT WINDOWS
  assign classifier_regs.req   = window_req[UNIT_CLASSIFIER];
  assign classifier_regs.we    = bus_we;
  assign classifier_regs.addr  = bus_addr;
  assign classifier_regs.wdata = bus_wdata;
  assign classifier_regs.wstrb = bus_wstrb;
  assign classifier_regs.tag   = bus_tag;
  assign classifier_regs.apply = apply;
  assign window_ack[UNIT_CLASSIFIER]   = classifier_regs.ack;
  assign window_err[UNIT_CLASSIFIER]   = classifier_regs.err;
  assign window_rdata[UNIT_CLASSIFIER] = classifier_regs.rdata;
  assign window_ack_tag[UNIT_CLASSIFIER] = classifier_regs.ack_tag;

  assign fdb_regs.req   = window_req[UNIT_FDB];
  assign fdb_regs.we    = bus_we;
  assign fdb_regs.addr  = bus_addr;
  assign fdb_regs.wdata = bus_wdata;
  assign fdb_regs.wstrb = bus_wstrb;
  assign fdb_regs.tag   = bus_tag;
  assign fdb_regs.apply = apply;
  assign window_ack[UNIT_FDB]   = fdb_regs.ack;
  assign window_err[UNIT_FDB]   = fdb_regs.err;
  assign window_rdata[UNIT_FDB] = fdb_regs.rdata;
  assign window_ack_tag[UNIT_FDB] = fdb_regs.ack_tag;

  assign bm_regs.req   = window_req[UNIT_BM];
  assign bm_regs.we    = bus_we;
  assign bm_regs.addr  = bus_addr;
  assign bm_regs.wdata = bus_wdata;
  assign bm_regs.wstrb = bus_wstrb;
  assign bm_regs.tag   = bus_tag;
  assign bm_regs.apply = apply;
  assign window_ack[UNIT_BM]   = bm_regs.ack;
  assign window_err[UNIT_BM]   = bm_regs.err;
  assign window_rdata[UNIT_BM] = bm_regs.rdata;
  assign window_ack_tag[UNIT_BM] = bm_regs.ack_tag;

  assign sched_regs.req   = window_req[UNIT_SCHED];
  assign sched_regs.we    = bus_we;
  assign sched_regs.addr  = bus_addr;
  assign sched_regs.wdata = bus_wdata;
  assign sched_regs.wstrb = bus_wstrb;
  assign sched_regs.tag   = bus_tag;
  assign sched_regs.apply = apply;
  assign window_ack[UNIT_SCHED]   = sched_regs.ack;
  assign window_err[UNIT_SCHED]   = sched_regs.err;
  assign window_rdata[UNIT_SCHED] = sched_regs.rdata;
  assign window_ack_tag[UNIT_SCHED] = sched_regs.ack_tag;

  assign time_regs.req   = window_req[UNIT_TIME];
  assign time_regs.we    = bus_we;
  assign time_regs.addr  = bus_addr;
  assign time_regs.wdata = bus_wdata;
  assign time_regs.wstrb = bus_wstrb;
  assign time_regs.tag   = bus_tag;
  assign time_regs.apply = apply;
  assign window_ack[UNIT_TIME]   = time_regs.ack;
  assign window_err[UNIT_TIME]   = time_regs.err;
  assign window_rdata[UNIT_TIME] = time_regs.rdata;
  assign window_ack_tag[UNIT_TIME] = time_regs.ack_tag;

  // CPU PORT
  kt_host_cpu_out u_cpu_out (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .bm_init_done     (bm_init_done),
      .cell_valid       (cpu_stream.valid),
      .cell_abort       (cpu_stream.abort),
      .cell_first       (cpu_stream.first),
      .cell_last        (cpu_stream.last),
      .cell_bytes       (cpu_stream.bytes),
      .cell_frame_len   (cpu_stream.frame_len),
      .cell_src_port    (cpu_stream.src_port),
      .cell_tclass      (cpu_stream.tclass),
      .cell_reason      (cpu_stream.reason),
      .cell_meta        (cpu_stream.meta),
      .cell_data        (cpu_stream.data),
      .cell_credit      (cpu_stream.credit),
      .cell_done        (cpu_stream.done),
      .m_axis_cpu_tvalid(m_axis_cpu_tvalid),
      .m_axis_cpu_tready(m_axis_cpu_tready),
      .m_axis_cpu_tdata (m_axis_cpu_tdata),
      .m_axis_cpu_tkeep (m_axis_cpu_tkeep),
      .m_axis_cpu_tlast (m_axis_cpu_tlast),
      .frame_sent       (to_cpu_frame),
      .frame_octets     (to_cpu_octets),
      .frame_aborted    (to_cpu_abort)
  );

  // The CPU sink never refuses, so a frame starts when its first cell arrives. The start is
  // registered to keep the cell interface free of paths through the unit.
  logic cpu_start_q;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      cpu_start_q <= 1'b0;
    end else if (cpu_start_q || cpu_stream.valid) begin
      cpu_start_q <= cpu_stream.valid && !cpu_stream.abort && cpu_stream.first;
    end
  end

  assign cpu_stream.start  = cpu_start_q;
  assign cpu_stream.refuse = 1'b0;

  kt_host_cpu_in u_cpu_in (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .bm_init_done     (bm_init_done),
      .s_axis_cpu_tvalid(s_axis_cpu_tvalid),
      .s_axis_cpu_tready(s_axis_cpu_tready),
      .s_axis_cpu_tdata (s_axis_cpu_tdata),
      .s_axis_cpu_tkeep (s_axis_cpu_tkeep),
      .s_axis_cpu_tlast (s_axis_cpu_tlast),
      .inject_valid     (cpu_inject.valid),
      .inject_sof       (cpu_inject.sof),
      .inject_eof       (cpu_inject.eof),
      .inject_data      (cpu_inject.data),
      .inject_bytes     (cpu_inject.bytes),
      .inject_status    (cpu_inject.status),
      .inject_meta      (cpu_inject.meta),
      .frame_good       (from_cpu_frame),
      .frame_octets     (from_cpu_octets),
      .frame_error      (from_cpu_error)
  );

endmodule

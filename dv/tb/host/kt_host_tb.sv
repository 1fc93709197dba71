// Host testbench: AXI4-Lite accesses against register bus responders that can answer late.
`timescale 1ns / 1ps

module kt_host_tb #(
    parameter int unsigned NUM_PORTS = 2
);
  import kt_pkg::*;
  import kt_host_tb_pkg::*;

  localparam int unsigned TIMEOUT = 1024;  // core cycles from the request
  localparam int unsigned LATE_DELAY = 1300;  // answers well after the time-out
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned HOST_ID = 'h0000;
  localparam int unsigned HOST_LATE_ANSWERS = 'h0014;
  localparam logic [31:0] ID_VALUE = 32'h4B54_5357;
  localparam int unsigned WATCHDOG = 200_000;

  // Windows
  localparam int unsigned WINDOW_HOST = int'(kt_pkg::UNIT_HOST);
  localparam int unsigned WINDOW_PORT0 = int'(kt_pkg::UNIT_PORT0);
  localparam int unsigned WINDOW_CLASSIFIER = int'(kt_pkg::UNIT_CLASSIFIER);
  localparam int unsigned WINDOW_FDB = int'(kt_pkg::UNIT_FDB);
  localparam int unsigned WINDOW_BM = int'(kt_pkg::UNIT_BM);
  localparam int unsigned WINDOW_SCHED = int'(kt_pkg::UNIT_SCHED);
  localparam int unsigned WINDOW_TIME = int'(kt_pkg::UNIT_TIME);

  // CLOCK AND RESET
  logic   core_clk = 1'b0;
  logic   core_rst_n = 1'b0;
  longint cycle = 0;

  always #1.389 core_clk = ~core_clk;

  always @(posedge core_clk) cycle <= cycle + 1;

  // AXI4-LITE
  logic                  s_axil_awvalid = 1'b0;
  logic                  s_axil_awready;
  logic [REG_ADDR_W-1:0] s_axil_awaddr = '0;
  logic                  s_axil_wvalid = 1'b0;
  logic                  s_axil_wready;
  logic [          31:0] s_axil_wdata = '0;
  logic [           3:0] s_axil_wstrb = '0;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready = 1'b0;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arvalid = 1'b0;
  logic                  s_axil_arready;
  logic [REG_ADDR_W-1:0] s_axil_araddr = '0;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready = 1'b0;
  logic [          31:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;

  // CPU PORT
  logic                  m_axis_cpu_tvalid;
  logic [    WORD_W-1:0] m_axis_cpu_tdata;
  logic [WORD_BYTES-1:0] m_axis_cpu_tkeep;
  logic                  m_axis_cpu_tlast;
  logic                  s_axis_cpu_tvalid = 1'b0;
  logic                  s_axis_cpu_tready;
  logic [    WORD_W-1:0] s_axis_cpu_tdata = '0;
  logic [WORD_BYTES-1:0] s_axis_cpu_tkeep = '0;
  logic                  s_axis_cpu_tlast = 1'b0;
  logic                  irq;

  // UNITS
  kt_reg_if port_regs[NUM_PORTS] ();
  kt_reg_if classifier_regs ();
  kt_reg_if fdb_regs ();
  kt_reg_if bm_regs ();
  kt_reg_if sched_regs ();
  kt_reg_if time_regs ();
  kt_frame_if cpu_inject ();
  kt_cell_if cpu_stream ();

  // CPU STREAM CELLS
  logic                    cell_valid = 1'b0;
  logic                    cell_abort = 1'b0;
  logic                    cell_first = 1'b0;
  logic                    cell_last = 1'b0;
  logic [CELL_BYTES_W-1:0] cell_bytes = '0;
  logic [       LEN_W-1:0] cell_frame_len = '0;
  logic [      PORT_W-1:0] cell_src_port = '0;
  tclass_t                 cell_tclass = '0;
  reason_e                 cell_reason = reason_e'(0);
  logic [      WORD_W-1:0] cell_meta = '0;
  logic [      CELL_W-1:0] cell_data = '0;
  logic                    cpu_ready = 1'b1;

  assign cpu_stream.valid     = cell_valid;
  assign cpu_stream.abort     = cell_abort;
  assign cpu_stream.first     = cell_first;
  assign cpu_stream.last      = cell_last;
  assign cpu_stream.bytes     = cell_bytes;
  assign cpu_stream.frame_len = cell_frame_len;
  assign cpu_stream.src_port  = cell_src_port;
  assign cpu_stream.tclass    = cell_tclass;
  assign cpu_stream.reason    = cell_reason;
  assign cpu_stream.meta      = cell_meta;
  assign cpu_stream.data      = cell_data;

  // PTP TIME
  // The testbench keeps its own clock: time_t0 is T(n) after edge n, and the bus carries
  // T(n-2). A jump loads a new time at the next edge and raises step with that value on
  // the bus two edges later.
  kt_time_if time_bus ();
  ptp_time_t                  time_t0;
  ptp_time_t                  time_t1;
  logic                       step_t0;
  logic                       step_t1;
  logic      [INC_NS_W-1:0]   inc_ns = 8'd2;
  logic      [  FRAC_W-1:0]   inc_frac = 32'hC71C_71C7;
  ptp_time_t                  jump_to;
  int unsigned                jump_requests = 0;
  int unsigned                jumps_done = 0;
  ptp_time_t                  time_at         [longint];  // T(n) by edge n

  localparam longint unsigned NS_PER_SECOND = 64'd1_000_000_000;

  function automatic ptp_time_t time_add(ptp_time_t value, logic [INC_NS_W-1:0] ns,
                                         logic [FRAC_W-1:0] frac);
    logic   [FRAC_W:0] fraction;
    longint unsigned   nanoseconds;
    fraction = {1'b0, value.frac} + {1'b0, frac};
    nanoseconds = longint'(value.ns) + longint'(ns) + longint'(fraction[FRAC_W]);
    value.frac = fraction[FRAC_W-1:0];
    if (nanoseconds >= NS_PER_SECOND) begin
      nanoseconds -= NS_PER_SECOND;
      value.sec++;
    end
    value.ns = NS_W'(nanoseconds);
    return value;
  endfunction

  always @(posedge core_clk) begin
    time_at[cycle] = time_t0;
    if (!core_rst_n) begin
      time_t0       <= '0;
      time_t1       <= '0;
      step_t0       <= 1'b0;
      step_t1       <= 1'b0;
      time_bus.now  <= '0;
      time_bus.step <= 1'b0;
    end else begin
      if (jump_requests != jumps_done) begin
        jumps_done <= jump_requests;
        time_t0    <= time_add(jump_to, inc_ns, inc_frac);
        step_t0    <= 1'b1;
      end else begin
        time_t0 <= time_add(time_t0, inc_ns, inc_frac);
        step_t0 <= 1'b0;
      end
      time_t1       <= time_t0;
      step_t1       <= step_t0;
      time_bus.now  <= time_t1;
      time_bus.step <= step_t1;
    end
  end

  assign time_bus.mark_toggle = 1'b0;
  assign time_bus.mark        = '0;

  kt_host #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(4096)
  ) u_host (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (3'd0),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (3'd0),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axis_cpu_tvalid(m_axis_cpu_tvalid),
      .m_axis_cpu_tready(cpu_ready),
      .m_axis_cpu_tdata (m_axis_cpu_tdata),
      .m_axis_cpu_tkeep (m_axis_cpu_tkeep),
      .m_axis_cpu_tlast (m_axis_cpu_tlast),
      .s_axis_cpu_tvalid(s_axis_cpu_tvalid),
      .s_axis_cpu_tready(s_axis_cpu_tready),
      .s_axis_cpu_tdata (s_axis_cpu_tdata),
      .s_axis_cpu_tkeep (s_axis_cpu_tkeep),
      .s_axis_cpu_tlast (s_axis_cpu_tlast),
      .irq              (irq),
      .port_regs        (port_regs),
      .classifier_regs  (classifier_regs),
      .fdb_regs         (fdb_regs),
      .bm_regs          (bm_regs),
      .sched_regs       (sched_regs),
      .time_regs        (time_regs),
      .cpu_inject       (cpu_inject),
      .cpu_stream       (cpu_stream),
      .time_bus         (time_bus),
      .bm_init_done     (1'b1),
      .port_up          ('0),
      .port_enabled     ('0)
  );

  // RESPONDERS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    kt_host_tb_responder #(
        .WINDOW(WINDOW_PORT0 + port)
    ) u_responder (
        .core_clk  (core_clk),
        .core_rst_n(core_rst_n),
        .cycle     (cycle),
        .regs      (port_regs[port])
    );
  end

  kt_host_tb_responder #(
      .WINDOW(WINDOW_CLASSIFIER)
  ) u_classifier (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .cycle     (cycle),
      .regs      (classifier_regs)
  );

  kt_host_tb_responder #(
      .WINDOW(WINDOW_FDB)
  ) u_fdb (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .cycle     (cycle),
      .regs      (fdb_regs)
  );

  kt_host_tb_responder #(
      .WINDOW(WINDOW_BM)
  ) u_bm (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .cycle     (cycle),
      .regs      (bm_regs)
  );

  kt_host_tb_responder #(
      .WINDOW(WINDOW_SCHED)
  ) u_sched (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .cycle     (cycle),
      .regs      (sched_regs)
  );

  kt_host_tb_responder #(
      .WINDOW(WINDOW_TIME)
  ) u_time (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .cycle     (cycle),
      .regs      (time_regs)
  );

  // CHECKS
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned timeouts = 0;  // accesses that the test let time out

  // Late answers that land in the request cycle of the next access on their window
  int unsigned request_cycle_answers = 0;
  always @(posedge core_clk) begin
    if (core_rst_n && |(u_host.window_req & u_host.window_ack)) request_cycle_answers++;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_value(string what, logic [31:0] seen, logic [31:0] wanted);
    checks++;
    if (seen !== wanted) fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, seen, wanted));
  endfunction

  function automatic logic [REG_ADDR_W-1:0] address(int unsigned window, int unsigned offset);
    return {4'(window), 16'(offset)};
  endfunction

  // AXI4-LITE DRIVER
  // Each task starts right after a clock edge and returns right after the edge that ends
  // its response handshake.
  // A hold keeps bready or rready low for that many cycles after the address is taken.
  task automatic response_hold(int unsigned hold, bit write);
    logic        seen;
    logic [33:0] first_response;
    logic [33:0] response;
    seen = 1'b0;
    first_response = '0;
    repeat (hold) begin
      @(posedge core_clk);
      response = write ? {32'd0, s_axil_bresp} : {s_axil_rdata, s_axil_rresp};
      if (write ? s_axil_bvalid : s_axil_rvalid) begin
        checks++;
        if (seen && response !== first_response) fail("response changed while its ready was low");
        if (!seen) first_response = response;
        seen = 1'b1;
      end else if (seen) begin
        fail("response withdrawn while its ready was low");
      end
    end
    if (hold != 0) begin
      checks++;
      if (!seen) fail("no response while its ready was held low");
    end
  endtask

  task automatic axil_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strobes, output logic [1:0] resp,
                            input int unsigned hold = 0);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= addr;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strobes;
    do @(posedge core_clk); while (!(s_axil_awready && s_axil_wready));
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    response_hold(hold, 1'b1);
    s_axil_bready  <= 1'b1;
    do @(posedge core_clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, input int unsigned hold = 0);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(posedge core_clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    response_hold(hold, 1'b0);
    s_axil_rready  <= 1'b1;
    do @(posedge core_clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  // A read whose data and response are checked against the responder's memory.
  task automatic read_check(int unsigned window, int unsigned word, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(address(window, 4 * word), data, resp);
    expect_value({what, " response"}, 32'(resp), 32'(RESP_OKAY));
    expect_value({what, " data"}, data, window_mem[window][word]);
  endtask

  // A read that times out: SLVERR with zero data, and the responder still owes its answer.
  task automatic read_timeout(int unsigned window, int unsigned word, string what);
    logic   [31:0] data;
    logic   [ 1:0] resp;
    longint        start;
    window_delay[window] = LATE_DELAY;
    start = cycle;
    axil_read(address(window, 4 * word), data, resp);
    window_delay[window] = 0;
    timeouts++;
    expect_value({what, " response"}, 32'(resp), 32'(RESP_SLVERR));
    expect_value({what, " data"}, data, 32'd0);
    checks++;
    if (cycle - start < longint'(TIMEOUT)) fail({what, ": ended before the time-out"});
    checks++;
    if (window_pending[window] != 1) fail({what, ": the responder answered before the time-out"});
  endtask

  task automatic wait_answers();
    int unsigned pending;
    do begin
      @(posedge core_clk);
      pending = 0;
      for (int window = 0; window < NUM_WINDOWS; window++) pending += window_pending[window];
    end while (pending != 0);
    repeat (4) @(posedge core_clk);
  endtask

  task automatic check_late_count(int unsigned wanted);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(address(WINDOW_HOST, HOST_LATE_ANSWERS), data, resp);
    expect_value("LATE_ANSWERS response", 32'(resp), 32'(RESP_OKAY));
    expect_value("LATE_ANSWERS", data, wanted);
  endtask

  task automatic reset_core();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_rready  <= 1'b0;
    core_rst_n     <= 1'b0;
    repeat (10) @(posedge core_clk);
  endtask

  // TESTS
  function automatic int unsigned present_window(int unsigned index);
    int unsigned windows[$];
    for (int port = 0; port < NUM_PORTS; port++) windows.push_back(WINDOW_PORT0 + port);
    windows.push_back(WINDOW_CLASSIFIER);
    windows.push_back(WINDOW_FDB);
    windows.push_back(WINDOW_BM);
    windows.push_back(WINDOW_SCHED);
    windows.push_back(WINDOW_TIME);
    return windows[index%windows.size()];
  endfunction

  // Every present window read and written at once latency and a slower one, the host
  // window, an undecoded offset and absent windows.
  task automatic test_access();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned window;
    for (int index = 0; index < int'(NUM_PORTS) + 5; index++) begin
      window = present_window(index);
      read_check(window, 3, $sformatf("window %0d read", window));
      axil_write(address(window, 4 * 5), 32'hA5A5_0000 + 32'(window), 4'b1111, resp);
      expect_value("write response", 32'(resp), 32'(RESP_OKAY));
      expect_value("written word", window_mem[window][5], 32'hA5A5_0000 + 32'(window));
      axil_write(address(window, 4 * 5), 32'h0000_7700, 4'b0010, resp);
      expect_value("strobed write", window_mem[window][5], 32'hA5A5_7700 + 32'(window));
      read_check(window, 5, $sformatf("window %0d read back", window));
      window_delay[window] = 700;
      read_check(window, 9, $sformatf("window %0d slow read", window));
      window_delay[window] = 0;
      axil_read(address(window, 16'h4000), data, resp);
      expect_value("undecoded offset", 32'(resp), 32'(RESP_SLVERR));
      expect_value("undecoded offset data", data, 32'd0);
    end

    axil_read(address(WINDOW_HOST, HOST_ID), data, resp);
    expect_value("host ID", data, ID_VALUE);
    axil_read(address(WINDOW_PORT0 + NUM_PORTS, 0), data, resp);
    expect_value("absent port window", 32'(resp), 32'(RESP_SLVERR));
    axil_write(address(WINDOW_TIME + 1, 0), 32'd1, 4'b1111, resp);
    expect_value("spare window", 32'(resp), 32'(RESP_SLVERR));
    check_late_count(0);
  endtask

  // Answers after the time-out land while the host is idle, during the next access to the
  // same window, in the request cycle of that access, and during an access to another window.
  task automatic test_late();
    logic   [31:0] data;
    logic   [ 1:0] resp;
    longint        due;

    // Next access on the same window waits past the late answer.
    read_timeout(WINDOW_FDB, 7, "fdb read timed out");
    window_delay[WINDOW_FDB] = 600;
    read_check(WINDOW_FDB, 8, "fdb read after a late answer");
    window_delay[WINDOW_FDB] = 0;
    checks++;
    if (window_answers[WINDOW_FDB] < 2) fail("fdb late answer never came");

    // Late write answered while the host is idle.
    window_delay[WINDOW_PORT0] = LATE_DELAY;
    axil_write(address(WINDOW_PORT0, 4 * 2), 32'h1234_5678, 4'b1111, resp);
    window_delay[WINDOW_PORT0] = 0;
    timeouts++;
    expect_value("port write timed out", 32'(resp), 32'(RESP_SLVERR));
    wait_answers();
    read_check(WINDOW_PORT0, 2, "port read after a late write");

    // Late answer during an access to another window.
    read_timeout(WINDOW_BM, 4, "bm read timed out");
    window_delay[WINDOW_CLASSIFIER] = 600;
    read_check(WINDOW_CLASSIFIER, 4, "classifier read during a late bm answer");
    window_delay[WINDOW_CLASSIFIER] = 0;

    // Late answer in the request cycle of the next access to its window. The read is
    // offered two cycles ahead, because the host takes it one cycle after it sees it.
    read_timeout(WINDOW_SCHED, 11, "sched read timed out");
    due = window_next_due[WINDOW_SCHED];
    while (cycle != due - 2) @(posedge core_clk);
    read_check(WINDOW_SCHED, 12, "sched read in the cycle of a late answer");
    checks++;
    if (request_cycle_answers != 1) fail("late sched answer missed the request cycle");

    // Two time-outs in a row on one window, then a read after both answers.
    read_timeout(WINDOW_PORT0 + 1, 20, "port 1 first read timed out");
    read_timeout(WINDOW_PORT0 + 1, 21, "port 1 second read timed out");
    wait_answers();
    read_check(WINDOW_PORT0 + 1, 22, "port 1 read after two late answers");

    wait_answers();
    check_late_count(timeouts);
  endtask

  // Accesses offered in the first cycle after a reset ends, with a late answer cut off by
  // the reset. The write goes first after reset.
  task automatic test_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [ 1:0] write_resp;

    read_check(WINDOW_FDB, 1, "fdb read before reset");
    read_timeout(WINDOW_FDB, 2, "fdb read timed out before reset");
    reset_core();
    checks++;
    if (window_pending[WINDOW_FDB] != 0) fail("responder kept a request through reset");

    core_rst_n <= 1'b1;
    fork
      axil_write(address(WINDOW_FDB, 4 * 6), 32'hC0DE_0006, 4'b1111, write_resp);
      axil_read(address(WINDOW_FDB, 4 * 6), data, resp);
    join
    expect_value("write in the first cycle after reset", 32'(write_resp), 32'(RESP_OKAY));
    expect_value("read in the first cycle after reset", 32'(resp), 32'(RESP_OKAY));
    expect_value("read after the write of the first cycle", data, 32'hC0DE_0006);
    expect_value("written word after reset", window_mem[WINDOW_FDB][6], 32'hC0DE_0006);
    check_late_count(0);

    // A read alone in the first cycle, then a late answer counted after the reset.
    reset_core();
    core_rst_n <= 1'b1;
    read_check(WINDOW_BM, 3, "bm read in the first cycle after reset");
    read_timeout(WINDOW_BM, 4, "bm read timed out after reset");
    read_check(WINDOW_BM, 5, "bm read after the time-out");
    wait_answers();
    check_late_count(1);
  endtask

  // CPU FRAME MODEL
  // Each frame sent from the CPU queues the words expected on the injection side. A frame of
  // fewer than 14 octets is a runt, one of 14 to 59 octets is padded with zero words to 60,
  // and a control beat with tlast is an empty runt. A frame may start no sooner than
  // CPU_START_GAP cycles after the third word of the frame before, or its last word if it
  // has fewer, by which the classifier has written that frame's header record.
  localparam int unsigned CPU_START_GAP = 4 * MAX_PORTS + 6;
  localparam int unsigned HEADER_OCTETS = 14;
  localparam int unsigned PADDED_OCTETS = 60;

  typedef struct {
    logic               sof;
    logic               eof;
    logic [WORD_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;
    rx_status_e         status;
  } cpu_word_t;

  cpu_word_t   cpu_expected        [$];
  int unsigned cpu_wait            [$];  // exact start distance of a frame held by the gap, or 0
  int unsigned cpu_frames_sent = 0;
  int unsigned cpu_frames_seen;
  int unsigned cpu_word_index;
  longint      cpu_header_cycle;
  longint      cpu_min_gap;

  function automatic logic [WORD_W-1:0] cpu_data(int unsigned frame, int unsigned word);
    return {16'(frame), 16'(word), 32'hC0DE_0000 | 32'(frame * 37 + word)};
  endfunction

  function automatic void cpu_expect(int unsigned frame, int unsigned octets);
    int unsigned data_words;
    int unsigned words;
    data_words = (octets + WORD_BYTES - 1) / WORD_BYTES;
    words = data_words;
    if (octets >= HEADER_OCTETS && octets < PADDED_OCTETS) begin
      words = (PADDED_OCTETS + WORD_BYTES - 1) / WORD_BYTES;
    end
    if (octets == 0) begin
      cpu_expected.push_back('{1'b1, 1'b1, '0, '0, RX_RUNT});
      return;
    end
    for (int unsigned word = 0; word < words; word++) begin
      cpu_word_t   expected;
      int unsigned left;
      left            = octets - WORD_BYTES * word;
      expected.sof    = (word == 0);
      expected.eof    = (word == words - 1);
      expected.data   = '0;
      expected.bytes  = BYTES_W'(WORD_BYTES);
      expected.status = RX_GOOD;
      if (word < data_words) begin
        expected.data = cpu_data(frame, word);
        for (int lane = left; lane < WORD_BYTES; lane++) expected.data[8*lane+:8] = 8'h00;
      end
      if (expected.eof) begin
        if (octets < HEADER_OCTETS) begin
          expected.bytes  = BYTES_W'(left);
          expected.status = RX_RUNT;
        end else if (octets < PADDED_OCTETS) begin
          expected.bytes = BYTES_W'(PADDED_OCTETS - WORD_BYTES * (words - 1));
        end else begin
          expected.bytes = BYTES_W'(left);
        end
      end
      cpu_expected.push_back(expected);
    end
  endfunction

  task automatic cpu_beat(logic [WORD_W-1:0] data, int unsigned octets, logic last);
    s_axis_cpu_tvalid <= 1'b1;
    s_axis_cpu_tdata  <= data;
    s_axis_cpu_tkeep  <= WORD_BYTES'((1 << octets) - 1);
    s_axis_cpu_tlast  <= last;
    // tready does not depend on tvalid, so its settled value before the edge decides
    @(negedge core_clk);
    while (!s_axis_cpu_tready) @(negedge core_clk);
    @(posedge core_clk);
    s_axis_cpu_tvalid <= 1'b0;
  endtask

  // A frame held by the gap has its control beat taken when the gap runs out, and its first
  // word follows one cycle later unless the control beat ends the frame.
  task automatic cpu_send(int unsigned octets, bit held, int unsigned stall_word = 0,
                          int unsigned stall = 0);
    int unsigned frame;
    int unsigned data_words;
    frame = cpu_frames_sent;
    cpu_frames_sent++;
    cpu_expect(frame, octets);
    data_words = (octets + WORD_BYTES - 1) / WORD_BYTES;
    cpu_wait.push_back(held ? CPU_START_GAP + ((data_words == 0) ? 0 : 1) : 0);
    cpu_beat(64'h0000_0000_0003_0003, WORD_BYTES, data_words == 0);
    for (int unsigned word = 0; word < data_words; word++) begin
      int unsigned left;
      left = octets - WORD_BYTES * word;
      if (word == stall_word && stall != 0) repeat (stall) @(posedge core_clk);
      cpu_beat(cpu_data(frame, word), (left > WORD_BYTES) ? WORD_BYTES : left,
               word == data_words - 1);
    end
  endtask

  /* verilator lint_off BLKSEQ */  // testbench monitor
  always @(posedge core_clk) begin
    if (core_rst_n && cpu_inject.valid) begin
      cpu_word_t expected;
      if (cpu_inject.sof) cpu_word_index = 0;
      if (cpu_expected.size() == 0) begin
        fail("CPU word injected with none expected");
      end else begin
        expected = cpu_expected.pop_front();
        checks++;
        // An empty word carries no octets, so its data is not compared.
        if (cpu_inject.sof !== expected.sof || cpu_inject.eof !== expected.eof ||
            cpu_inject.bytes !== expected.bytes ||
            (expected.bytes != 0 && cpu_inject.data !== expected.data) ||
            (expected.eof && cpu_inject.status !== expected.status)) begin
          fail($sformatf(
               "CPU frame %0d word %0d: sof %b eof %b bytes %0d status %0d data %h",
               cpu_frames_seen,
               cpu_word_index,
               cpu_inject.sof,
               cpu_inject.eof,
               cpu_inject.bytes,
               cpu_inject.status,
               cpu_inject.data
               ));
          fail($sformatf(
               "  expected sof %b eof %b bytes %0d status %0d data %h",
               expected.sof,
               expected.eof,
               expected.bytes,
               expected.status,
               expected.data
               ));
        end
      end
      if (cpu_inject.sof && cpu_header_cycle >= 0) begin
        longint      gap;
        int unsigned wanted;
        gap    = cycle - cpu_header_cycle;
        wanted = cpu_wait[cpu_frames_seen];
        checks++;
        if (gap < longint'(CPU_START_GAP) || (wanted != 0 && gap != longint'(wanted))) begin
          fail($sformatf(
               "CPU frame %0d starts %0d cycles after the header before, expected %0d",
               cpu_frames_seen,
               gap,
               (wanted != 0) ? wanted : CPU_START_GAP
               ));
        end
        if (gap < cpu_min_gap) cpu_min_gap = gap;
      end
      if (cpu_word_index <= 2) cpu_header_cycle = cycle;
      cpu_word_index++;
      if (cpu_inject.eof) cpu_frames_seen++;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Back-to-back empty frames and one-beat runts, each held by the gap. Then a padded frame,
  // a runt of two beats, a 60-octet frame whose third word comes late, and a long frame,
  // each followed at once by an empty frame.
  task automatic test_cpu_pace();
    cpu_frames_seen  = 0;
    cpu_word_index   = 0;
    cpu_header_cycle = -1;
    cpu_min_gap      = 1 << 30;
    for (int frame = 0; frame < 8; frame++) cpu_send(0, frame != 0);
    for (int frame = 0; frame < 6; frame++) cpu_send(1 + frame, 1'b1);
    cpu_send(14, 1'b1);
    cpu_send(0, 1'b1);
    cpu_send(12, 1'b1);
    cpu_send(0, 1'b1);
    cpu_send(60, 1'b1, 2, 50);
    cpu_send(0, 1'b1);
    cpu_send(200, 1'b1);
    cpu_send(0, 1'b1);
    cpu_send(0, 1'b1);
    repeat (2 * CPU_START_GAP) @(posedge core_clk);
    checks++;
    if (cpu_frames_seen != cpu_frames_sent || cpu_expected.size() != 0) begin
      fail($sformatf(
           "%0d CPU frames sent, %0d injected, %0d words left",
           cpu_frames_sent,
           cpu_frames_seen,
           cpu_expected.size()
           ));
    end
    $display("CPU frames: %0d sent, %0d injected, closest start %0d cycles after a header",
             cpu_frames_sent, cpu_frames_seen, cpu_min_gap);
  endtask

  // CPU STREAM MODEL
  // The cell driver stands in for the buffer manager. It spends a credit on every cell, none
  // on an abort, and queues the beats that each cell must give on m_axis_cpu. A frame cut by
  // an abort after some of its cells ends with one beat that has tkeep zero and tlast set.
  localparam int unsigned HOST_IRQ_STATUS = 'h0020;
  localparam int unsigned HOST_CPU_RX_FRAMES = 'h0100;
  localparam int unsigned HOST_CPU_RX_OCTETS = 'h0108;
  localparam int unsigned HOST_CPU_RX_ABORTS = 'h0110;
  localparam int unsigned IRQ_CPU_RX = 16;
  localparam int unsigned IRQ_CPU_RX_ABORT = 17;
  localparam int unsigned STREAM_TIMEOUT = 2000;

  typedef struct {
    logic [WORD_W-1:0]     data;
    logic [WORD_BYTES-1:0] keep;
    logic                  last;
    int unsigned           frame;
  } out_beat_t;

  out_beat_t   out_expected  [$];
  int unsigned stream_frames = 0;  // frames sent whole or aborted on the cell stream
  int unsigned stream_whole = 0;
  int unsigned stream_aborts = 0;
  longint      stream_octets = 0;
  int unsigned cell_credits = TX_CELL_CREDITS;
  int unsigned done_seen = 0;
  int unsigned beats_seen = 0;
  int unsigned null_beats_seen = 0;
  int unsigned frame_next = 0;

  // Meets of an abort with a frame end, probed inside the design only to show that the
  // stimulus reaches them.
  int unsigned meets = 0;
  longint      meet_cycle = -1;
  longint      meet_dones [$];  // cycles of the done pulses near the last meet

  function automatic logic [7:0] frame_octet(int unsigned frame, int unsigned octet);
    return 8'(frame * 41 + octet * 7 + (octet >> 8));
  endfunction

  function automatic logic [WORD_W-1:0] frame_meta(int unsigned frame, int unsigned octets);
    logic [WORD_W-1:0] meta;
    meta        = '0;
    meta[3:0]   = 4'(frame % NUM_PORTS);
    meta[11:8]  = 4'(frame % 7);
    meta[18:16] = 3'(frame);
    meta[42:32] = 11'(octets);
    return meta;
  endfunction

  // Second metadata beat, the frame's meta word on its first cell.
  function automatic logic [WORD_W-1:0] frame_stamp(int unsigned frame);
    return {32'(frame) * 32'h2545_F491, ~32'(frame * 977)};
  endfunction

  function automatic int unsigned frame_cells(int unsigned octets);
    return (octets + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  task automatic cell_send(int unsigned frame, int unsigned octets, int unsigned index);
    int unsigned       cells;
    int unsigned       bytes;
    int unsigned       words;
    logic [CELL_W-1:0] data;
    logic [WORD_W-1:0] meta;
    cells = frame_cells(octets);
    bytes = octets - CELL_BYTES * index;
    if (bytes > CELL_BYTES) bytes = CELL_BYTES;
    words = (bytes + WORD_BYTES - 1) / WORD_BYTES;
    data  = '0;
    for (int unsigned octet = 0; octet < bytes; octet++) begin
      data[8*octet+:8] = frame_octet(frame, CELL_BYTES * index + octet);
    end
    meta = frame_meta(frame, octets);

    // Expected beats
    if (index == 0) begin
      out_expected.push_back('{meta, '1, 1'b0, frame});
      out_expected.push_back('{frame_stamp(frame), '1, 1'b0, frame});
    end
    for (int unsigned word = 0; word < words; word++) begin
      out_beat_t beat;
      int unsigned left;
      left       = bytes - WORD_BYTES * word;
      beat.data  = data[WORD_W*word+:WORD_W];
      beat.keep  = (left >= WORD_BYTES) ? '1 : WORD_BYTES'((1 << left) - 1);
      beat.last  = (index == cells - 1) && (word == words - 1);
      beat.frame = frame;
      out_expected.push_back(beat);
    end

    while (cell_credits == 0) @(posedge core_clk);
    cell_credits--;
    cell_valid     <= 1'b1;
    cell_abort     <= 1'b0;
    cell_first     <= (index == 0);
    cell_last      <= (index == cells - 1);
    cell_bytes     <= CELL_BYTES_W'(bytes);
    cell_frame_len <= LEN_W'(octets);
    cell_src_port  <= meta[0+:PORT_W];
    cell_tclass    <= meta[18:16];
    cell_reason    <= reason_e'(meta[11:8]);
    cell_meta      <= (index == 0) ? frame_stamp(frame) : {$urandom, $urandom};
    cell_data      <= data;
    @(posedge core_clk);
    cell_valid <= 1'b0;
  endtask

  task automatic frame_send(int unsigned octets);
    int unsigned frame;
    frame = frame_next++;
    for (int unsigned index = 0; index < frame_cells(octets); index++) begin
      cell_send(frame, octets, index);
    end
    stream_frames++;
    stream_whole++;
    stream_octets += octets;
  endtask

  // The first cells of a frame, the abort to follow separately.
  task automatic frame_start(int unsigned octets, int unsigned cells);
    int unsigned frame;
    frame = frame_next;
    for (int unsigned index = 0; index < cells; index++) cell_send(frame, octets, index);
  endtask

  task automatic abort_send(int unsigned cells_sent);
    if (cells_sent != 0) out_expected.push_back('{'0, '0, 1'b1, frame_next});
    frame_next++;
    stream_frames++;
    stream_aborts++;
    cell_valid     <= 1'b1;
    cell_abort     <= 1'b1;
    cell_first     <= 1'b0;
    cell_last      <= 1'b0;
    cell_bytes     <= '0;
    cell_frame_len <= '0;
    cell_meta      <= {$urandom, $urandom};
    cell_data      <= '0;
    @(posedge core_clk);
    cell_valid <= 1'b0;
    cell_abort <= 1'b0;
  endtask

  /* verilator lint_off BLKSEQ */  // testbench monitor
  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (cpu_stream.credit) begin
        cell_credits++;
        checks++;
        if (cell_credits > TX_CELL_CREDITS) fail("credit returned for no cell");
      end

      if (u_host.u_cpu_out.current_valid_q && u_host.u_cpu_out.current_q.marker &&
          u_host.u_cpu_out.frame_end_fire) begin
        meets++;
        meet_cycle = cycle;
        meet_dones.delete();
      end
      if (cpu_stream.done) begin
        done_seen++;
        if (meet_cycle >= 0 && cycle - meet_cycle <= 3) meet_dones.push_back(cycle);
      end

      if (m_axis_cpu_tvalid && cpu_ready) begin
        out_beat_t   expected;
        logic [WORD_W-1:0] lanes;
        beats_seen++;
        if (m_axis_cpu_tkeep == '0) null_beats_seen++;
        if (out_expected.size() == 0) begin
          fail($sformatf("beat to the CPU with none expected: data %h keep %h last %b",
                         m_axis_cpu_tdata, m_axis_cpu_tkeep, m_axis_cpu_tlast));
        end else begin
          expected = out_expected.pop_front();
          lanes = '0;
          for (int lane = 0; lane < WORD_BYTES; lane++) begin
            if (expected.keep[lane]) lanes[8*lane+:8] = 8'hFF;
          end
          checks++;
          if (m_axis_cpu_tkeep !== expected.keep || m_axis_cpu_tlast !== expected.last ||
              (m_axis_cpu_tdata & lanes) !== (expected.data & lanes)) begin
            fail($sformatf("frame %0d beat: data %h keep %h last %b", expected.frame,
                           m_axis_cpu_tdata, m_axis_cpu_tkeep, m_axis_cpu_tlast));
            fail($sformatf("  expected data %h keep %h last %b", expected.data, expected.keep,
                           expected.last));
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Waits until every expected beat has left and every frame has its done, then checks
  // that no more come and that every credit is back.
  task automatic stream_settle(string what);
    int unsigned waited;
    waited = 0;
    while ((out_expected.size() != 0 || done_seen < stream_frames) && waited < STREAM_TIMEOUT) begin
      @(posedge core_clk);
      waited++;
    end
    repeat (8) @(posedge core_clk);
    checks++;
    if (out_expected.size() != 0) begin
      fail($sformatf("%s: %0d beats to the CPU never came", what, out_expected.size()));
    end
    expect_value({what, ": done pulses"}, done_seen, stream_frames);
    expect_value({what, ": credits back"}, cell_credits, TX_CELL_CREDITS);
  endtask

  task automatic counter_check(int unsigned offset, longint wanted, string what,
                               int unsigned hold = 0);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(address(WINDOW_HOST, offset), data, resp, hold);
    expect_value({what, " low response"}, 32'(resp), 32'(RESP_OKAY));
    expect_value({what, " low"}, data, wanted[31:0]);
    axil_read(address(WINDOW_HOST, offset + 4), data, resp, hold);
    expect_value({what, " high response"}, 32'(resp), 32'(RESP_OKAY));
    expect_value({what, " high"}, data, wanted[63:32]);
  endtask

  task automatic stream_counters_check(int unsigned hold);
    counter_check(HOST_CPU_RX_FRAMES, stream_whole, "CPU_RX_FRAMES", hold);
    counter_check(HOST_CPU_RX_OCTETS, stream_octets, "CPU_RX_OCTETS", hold);
    counter_check(HOST_CPU_RX_ABORTS, stream_aborts, "CPU_RX_ABORTS", hold);
  endtask

  // Aborts in the middle of a frame, after its first beats have left and while its cells are
  // still held, before any cell of a frame, and across a stall of m_axis_cpu. Whole frames
  // around them must leave intact. The counters and the interrupt bits are read with the
  // response ready held low.
  task automatic test_cpu_abort();
    logic [31:0] data;
    logic [ 1:0] resp;

    frame_send(100);
    stream_settle("frame before any abort");

    // Abort after the first beats of the frame have left
    frame_start(300, 2);
    stream_settle("first cells of a frame");
    abort_send(2);
    frame_send(70);
    stream_settle("abort after the first beats left");

    // Abort with cells of the frame still held
    frame_start(500, 3);
    abort_send(3);
    frame_send(64);
    stream_settle("abort with cells held");

    // Abort of a frame with one cell sent, then a short frame
    frame_start(65, 1);
    abort_send(1);
    frame_send(1);
    stream_settle("abort after one cell");

    // Abort before any cell, at idle and after a settled frame
    abort_send(0);
    frame_send(128);
    stream_settle("abort before any cell");
    abort_send(0);
    repeat (20) @(posedge core_clk);
    abort_send(0);
    frame_send(129);
    stream_settle("two aborts before any cell");

    // Stall across an abort of an open frame
    cpu_ready <= 1'b0;
    frame_start(230, 3);
    repeat (5) @(posedge core_clk);
    abort_send(3);
    repeat (40) @(posedge core_clk);
    checks++;
    if (out_expected.size() == 0) fail("beats left while tready was low");
    cpu_ready <= 1'b1;
    frame_send(190);
    stream_settle("abort across a stall");

    // Stall with a whole frame waiting and the next frame aborted behind it
    cpu_ready <= 1'b0;
    frame_send(60);
    repeat (6) @(posedge core_clk);
    frame_start(200, 2);
    abort_send(2);
    repeat (30) @(posedge core_clk);
    cpu_ready <= 1'b1;
    frame_send(1518);
    stream_settle("abort behind a stalled frame");

    // Release of tready in the cycle the abort is sent
    cpu_ready <= 1'b0;
    frame_start(90, 1);
    repeat (3) @(posedge core_clk);
    cpu_ready <= 1'b1;
    abort_send(1);
    frame_send(90);
    stream_settle("abort as tready rises");

    checks++;
    if (null_beats_seen != 6) fail($sformatf("%0d null beats, expected 6", null_beats_seen));
    stream_counters_check(9);

    // Interrupt bits, cleared with bready held low
    axil_read(address(WINDOW_HOST, HOST_IRQ_STATUS), data, resp, 5);
    expect_value("IRQ_STATUS CPU_RX", 32'(data[IRQ_CPU_RX]), 32'(stream_whole != 0));
    expect_value("IRQ_STATUS CPU_RX_ABORT", 32'(data[IRQ_CPU_RX_ABORT]), 32'(stream_aborts != 0));
    axil_write(address(WINDOW_HOST, HOST_IRQ_STATUS),
               32'((1 << IRQ_CPU_RX) | (1 << IRQ_CPU_RX_ABORT)), 4'b1111, resp, 7);
    expect_value("IRQ_STATUS clear response", 32'(resp), 32'(RESP_OKAY));
    axil_read(address(WINDOW_HOST, HOST_IRQ_STATUS), data, resp);
    expect_value("IRQ_STATUS CPU bits after clear", 32'(data[IRQ_CPU_RX_ABORT:IRQ_CPU_RX]), 0);
    $display("CPU stream: %0d frames, %0d whole, %0d aborted, %0d beats, %0d null beats",
             stream_frames, stream_whole, stream_aborts, beats_seen, null_beats_seen);
  endtask

  // The frame's done and the abort's must be two pulses, the abort's one cycle later.
  task automatic meet_check(int unsigned meets_before, string what);
    if (meets == meets_before) return;
    expect_value({what, ": done pulses at the meet"}, meet_dones.size(), 2);
    if (meet_dones.size() == 2) begin
      expect_value({what, ": cycles between the done pulses"},
                   32'(meet_dones[1] - meet_dones[0]), 1);
    end
  endtask

  // An abort before any cell of its frame, sent right after the last cell of a frame or
  // queued behind a stalled frame, is handled in the cycle of that frame's end.
  task automatic test_cpu_abort_meet();
    for (int unsigned delay = 0; delay < 6; delay++) begin
      int unsigned meets_before;
      string       what;
      meets_before = meets;
      what = $sformatf("abort %0d cycles after a frame", delay);
      frame_send(130);
      repeat (delay) @(posedge core_clk);
      abort_send(0);
      frame_send(61);
      stream_settle(what);
      meet_check(meets_before, what);
    end

    for (int unsigned delay = 0; delay < 6; delay++) begin
      int unsigned meets_before;
      string       what;
      meets_before = meets;
      what = $sformatf("tready up %0d cycles after an abort", delay);
      cpu_ready <= 1'b0;
      frame_send(60);
      repeat (4) @(posedge core_clk);
      abort_send(0);
      repeat (delay) @(posedge core_clk);
      cpu_ready <= 1'b1;
      frame_send(75);
      stream_settle(what);
      meet_check(meets_before, what);
    end

    // Aborts with and without cells behind a stalled frame
    begin
      int unsigned meets_before;
      meets_before = meets;
      cpu_ready <= 1'b0;
      frame_send(60);
      repeat (6) @(posedge core_clk);
      abort_send(0);
      frame_start(200, 2);
      abort_send(2);
      repeat (30) @(posedge core_clk);
      cpu_ready <= 1'b1;
      frame_send(1518);
      stream_settle("aborts behind a stalled frame");
      meet_check(meets_before, "aborts behind a stalled frame");
    end

    checks++;
    if (meets == 0) fail("no abort met the end of a frame");
    stream_counters_check(4);
    $display("CPU stream: %0d frames, %0d aborted, %0d aborts met a frame end", stream_frames,
             stream_aborts, meets);
  endtask

  // TIME UNIT EVENTS
  // Each event of the time window sets its IRQ_STATUS bit, raises irq only while enabled,
  // and is cleared by writing 1.
  localparam int unsigned HOST_IRQ_ENABLE = 'h0024;
  localparam int unsigned IRQ_TIME = 20;

  task automatic test_irq_time();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      string what;
      what = $sformatf("time event %0d", bit_index);
      axil_read(address(WINDOW_HOST, HOST_IRQ_STATUS), data, resp);
      expect_value({what, ": status before"}, 32'(data[IRQ_TIME+:4]), 0);

      window_events[WINDOW_TIME] = 4'(1 << bit_index);
      repeat (2) @(posedge core_clk);
      window_events[WINDOW_TIME] = '0;
      repeat (4) @(posedge core_clk);
      axil_read(address(WINDOW_HOST, HOST_IRQ_STATUS), data, resp);
      expect_value({what, ": status"}, 32'(data[IRQ_TIME+:4]), 32'(1 << bit_index));
      expect_value({what, ": irq while disabled"}, 32'(irq), 0);

      axil_write(address(WINDOW_HOST, HOST_IRQ_ENABLE), 32'(1 << (IRQ_TIME + bit_index)),
                 4'b1111, resp);
      repeat (2) @(posedge core_clk);
      expect_value({what, ": irq while enabled"}, 32'(irq), 1);

      axil_write(address(WINDOW_HOST, HOST_IRQ_STATUS), 32'(1 << (IRQ_TIME + bit_index)),
                 4'b1111, resp);
      repeat (2) @(posedge core_clk);
      expect_value({what, ": irq after clear"}, 32'(irq), 0);
      axil_read(address(WINDOW_HOST, HOST_IRQ_STATUS), data, resp);
      expect_value({what, ": status after clear"}, 32'(data[IRQ_TIME+:4]), 0);
      axil_write(address(WINDOW_HOST, HOST_IRQ_ENABLE), 32'd0, 4'b1111, resp);
    end
  endtask

  // TIMED APPLY
  localparam int unsigned HOST_CFG_APPLY = 'h0010;
  localparam int unsigned HOST_APPLY_TIME_NS = 'h0030;
  localparam int unsigned HOST_APPLY_TIME_SEC_LO = 'h0034;
  localparam int unsigned HOST_APPLY_TIME_SEC_HI = 'h0038;
  localparam int unsigned HOST_APPLY_STATUS = 'h003C;
  localparam logic [31:0] CFG_APPLY_NOW = 32'h1;
  localparam logic [31:0] CFG_APPLY_ARM = 32'h2;
  localparam logic [31:0] CFG_APPLY_CANCEL = 32'h4;
  localparam logic [31:0] STATUS_ARMED = 32'h1;
  localparam logic [31:0] STATUS_ERR_PAST = 32'h2;
  localparam int unsigned APPLY_SETTLE = 16;  // cycles watched after a pulse for another

  longint apply_edges[$];  // edge n of each apply pulse, seen in the cycle after it
  longint cfg_write_edge = -1;  // handshake edge of the last CFG_APPLY write
  int unsigned exact_edges = 0;  // timed pulses on the reach edge itself
  int unsigned timed_pulses = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && sched_regs.apply) apply_edges.push_back(cycle);
    if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready
        && s_axil_awaddr == address(WINDOW_HOST, HOST_CFG_APPLY)) begin
      cfg_write_edge = cycle + 1;
    end
  end

  function automatic bit time_reached(ptp_time_t value, ptp_time_t target);
    return value.sec > target.sec || (value.sec == target.sec && value.ns >= target.ns);
  endfunction

  // Whole nanoseconds of the current time plus an offset, without fraction.
  function automatic ptp_time_t time_from_now(longint offset);
    ptp_time_t value;
    longint    total;
    total = longint'(time_t0.sec) * longint'(NS_PER_SECOND) + longint'(time_t0.ns) + offset;
    value.sec = SEC_W'(total / longint'(NS_PER_SECOND));
    value.ns = NS_W'(total % longint'(NS_PER_SECOND));
    value.frac = '0;
    return value;
  endfunction

  // First edge after a given one at which the testbench's clock reaches a time.
  function automatic longint reach_edge(longint after, ptp_time_t target);
    for (longint edge_index = after + 1; edge_index < cycle; edge_index++) begin
      if (time_at.exists(edge_index) && time_reached(time_at[edge_index], target)) begin
        return edge_index;
      end
    end
    return -1;
  endfunction

  task automatic host_write(int unsigned offset, logic [31:0] data, string what);
    logic [1:0] resp;
    axil_write(address(WINDOW_HOST, offset), data, 4'b1111, resp);
    expect_value({what, " response"}, 32'(resp), 32'(RESP_OKAY));
  endtask

  task automatic host_read(int unsigned offset, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(address(WINDOW_HOST, offset), data, resp);
    checks++;
    if (resp !== RESP_OKAY) fail($sformatf("host read of 0x%04h answered %0d", offset, resp));
  endtask

  task automatic apply_time_write(ptp_time_t target);
    host_write(HOST_APPLY_TIME_NS, 32'(target.ns), "APPLY_TIME_NS");
    host_write(HOST_APPLY_TIME_SEC_LO, target.sec[31:0], "APPLY_TIME_SEC_LO");
    host_write(HOST_APPLY_TIME_SEC_HI, 32'(target.sec[SEC_W-1:32]), "APPLY_TIME_SEC_HI");
  endtask

  task automatic arm(ptp_time_t target);
    apply_time_write(target);
    host_write(HOST_CFG_APPLY, CFG_APPLY_ARM, "arming write");
  endtask

  task automatic expect_status(logic [31:0] wanted, string what);
    logic [31:0] data;
    host_read(HOST_APPLY_STATUS, data);
    expect_value({what, ": APPLY_STATUS"}, data, wanted);
  endtask

  task automatic jump(longint unsigned sec, longint unsigned ns,
                      logic [FRAC_W-1:0] frac = 32'h1234_5678);
    jump_to.sec   <= SEC_W'(sec);
    jump_to.ns    <= NS_W'(ns);
    jump_to.frac  <= frac;
    jump_requests <= jump_requests + 1;
    repeat (8) @(posedge core_clk);
  endtask

  task automatic set_increment(logic [INC_NS_W-1:0] ns, logic [FRAC_W-1:0] frac);
    inc_ns   <= ns;
    inc_frac <= frac;
    repeat (8) @(posedge core_clk);
  endtask

  // Pulses on edges after a given one, once the clock has passed a time and settled.
  task automatic pulses_after(longint after, ptp_time_t limit, output longint edges[$]);
    while (!time_reached(time_t0, limit)) @(posedge core_clk);
    repeat (APPLY_SETTLE) @(posedge core_clk);
    edges = apply_edges.find(edge_index) with (edge_index > after);
  endtask

  // One pulse within a cycle of the edge at which the time is reached, and none other. A
  // step past the time may be later by the given number of cycles.
  longint last_pulse_edge = -1;

  task automatic expect_timed_pulse(longint after, ptp_time_t target, string what,
                                    int unsigned late = 1);
    longint edges[$];
    longint reach;
    pulses_after(after, target, edges);
    reach = reach_edge(after, target);
    checks++;
    if (edges.size() != 1) begin
      fail($sformatf("%s: %0d pulses after edge %0d, one expected", what, edges.size(), after));
    end else if (edges[0] < reach - 1 || edges[0] > reach + longint'(late)) begin
      fail($sformatf("%s: pulse after edge %0d, time reached at edge %0d", what, edges[0],
                     reach));
    end else begin
      timed_pulses++;
      if (edges[0] == reach) exact_edges++;
      else $display("%s: pulse %0d cycles from the reach edge", what, edges[0] - reach);
    end
    if (edges.size() != 0) last_pulse_edge = edges[0];
  endtask

  task automatic expect_no_pulse(longint after, ptp_time_t limit, string what);
    longint edges[$];
    pulses_after(after, limit, edges);
    checks++;
    if (edges.size() != 0) fail($sformatf("%s: pulse after edge %0d", what, edges[0]));
  endtask

  task automatic report_edges();
    $display("timed pulses: %0d, %0d on the reach edge itself", timed_pulses, exact_edges);
  endtask

  // Times in one second and across a second, several increments, a time on an exact edge.
  task automatic timed_case(longint unsigned sec, longint unsigned ns, longint offset,
                            logic [INC_NS_W-1:0] ns_step, logic [FRAC_W-1:0] frac_step,
                            string what);
    ptp_time_t target;
    longint    start;
    set_increment(ns_step, frac_step);
    jump(sec, ns);
    start  = cycle;
    target = time_from_now(offset);
    arm(target);
    expect_status(STATUS_ARMED, {what, " armed"});
    expect_timed_pulse(start, target, what);
    expect_status(0, {what, " after the pulse"});
  endtask

  task automatic test_timed_apply();
    ptp_time_t target;
    longint    start;

    timed_case(1, 0, 400, 8'd2, 32'hC71C_71C7, "within a second");
    timed_case(2, 999_999_800, 700, 8'd2, 32'hC71C_71C7, "next second");
    timed_case(3, 999_999_700, 300, 8'd2, 32'hC71C_71C7, "start of the next second");
    timed_case(4, 500_000_000, 20_000, 8'd2, 32'hC71C_71C7, "20 us ahead");
    timed_case(5, 999_999_000, 1_600, 8'd4, 32'h0000_0000, "4 ns steps");
    timed_case(6, 999_999_000, 1_337, 8'd6, 32'h6666_6666, "6.4 ns steps");
    timed_case(7, 999_990_000, 12_345, 8'd255, 32'hFFFF_FFFF, "largest increment");
    timed_case(8, 100, 333, 8'd0, 32'h4000_0000, "0.25 ns steps");
    timed_case(9, 999_999_990, 1_000, 8'd3, 32'h8000_0000, "3.5 ns steps");

    // 4 ns steps from a whole nanosecond hit the time exactly.
    set_increment(8'd4, 32'h0);
    jump(10, 0, 32'h0);
    target = time_from_now(1_000);
    start  = cycle;
    arm(target);
    expect_timed_pulse(start, target, "time on an exact edge");
    checks++;
    if (time_at[reach_edge(start, target)] != target) fail("exact case did not hit the time");
    report_edges();
  endtask

  // Arming at or after the time is refused. Around the arming write, the refusal and the
  // pulse must agree with the reach edge.
  task automatic test_timed_past();
    ptp_time_t target;
    longint    start;
    longint    edges[$];
    longint    reach;
    int unsigned refused = 0;
    int unsigned fired = 0;
    logic [31:0] data;

    jump(20, 500_000_000);
    target = time_from_now(-100);
    start  = cycle;
    arm(target);
    expect_status(STATUS_ERR_PAST, "time in the past");
    expect_no_pulse(start, time_from_now(1_000), "time in the past");
    target = time_from_now(-2 * longint'(NS_PER_SECOND));
    arm(target);
    expect_status(STATUS_ERR_PAST, "time two seconds back");
    host_write(HOST_APPLY_STATUS, 32'h0, "APPLY_STATUS write of zero");
    expect_status(STATUS_ERR_PAST, "ERR_PAST kept by a write of zero");
    host_write(HOST_APPLY_STATUS, STATUS_ERR_PAST, "ERR_PAST clear");
    expect_status(0, "ERR_PAST cleared");

    // Sweep the time over the arming write.
    for (longint offset = 0; offset <= 80; offset += 2) begin
      target = time_from_now(offset);
      apply_time_write(target);
      start = cycle;
      host_write(HOST_CFG_APPLY, CFG_APPLY_ARM, "sweep arming");
      host_read(HOST_APPLY_STATUS, data);
      pulses_after(start, time_from_now(200), edges);
      reach = reach_edge(start, target);
      checks++;
      if (data == STATUS_ERR_PAST) begin
        refused++;
        if (edges.size() != 0) fail($sformatf("offset %0d: refused and fired", offset));
        if (reach > cfg_write_edge + 3) begin
          fail($sformatf("offset %0d: refused, reached at W+%0d", offset, reach - cfg_write_edge));
        end
        host_write(HOST_APPLY_STATUS, STATUS_ERR_PAST, "ERR_PAST clear");
      end else if (data == STATUS_ARMED || data == 0) begin
        fired++;
        if (reach <= cfg_write_edge + 3) begin
          fail($sformatf("offset %0d: armed, reached at W+%0d", offset, reach - cfg_write_edge));
        end
        if (edges.size() != 1) begin
          fail($sformatf("offset %0d: %0d pulses", offset, edges.size()));
        end else if (edges[0] < reach - 1 || edges[0] > reach + 1) begin
          fail($sformatf("offset %0d: pulse after edge %0d, reached at %0d", offset, edges[0],
                         reach));
        end else begin
          timed_pulses++;
          if (edges[0] == reach) exact_edges++;
        end
      end else begin
        fail($sformatf("offset %0d: APPLY_STATUS 0x%08h", offset, data));
      end
    end
    $display("sweep: %0d refused, %0d fired", refused, fired);
    checks++;
    if (refused == 0 || fired == 0) fail("the sweep did not cross the arming write");
    report_edges();
  endtask

  // Arming while armed replaces the time, and the apply time may be rewritten once armed.
  task automatic test_timed_rearm();
    ptp_time_t first;
    ptp_time_t second;
    longint    start;

    jump(30, 999_998_000);
    first  = time_from_now(3_000);
    second = time_from_now(1_500);
    start  = cycle;
    arm(first);
    arm(second);
    expect_status(STATUS_ARMED, "re-armed earlier");
    expect_timed_pulse(start, second, "re-armed earlier");
    expect_no_pulse(last_pulse_edge, first, "first time after re-arming earlier");

    first  = time_from_now(1_000);
    second = time_from_now(2_500);
    start  = cycle;
    arm(first);
    arm(second);
    expect_no_pulse(start, first, "first time after re-arming later");
    expect_timed_pulse(start, second, "re-armed later");

    first = time_from_now(1_200);
    start = cycle;
    arm(first);
    apply_time_write(time_from_now(400));
    expect_status(STATUS_ARMED, "apply time rewritten");
    expect_timed_pulse(start, first, "armed copy kept");
    report_edges();
  endtask

  // A cancel clears an armed apply, and bit 2 wins over bit 1 in one write.
  task automatic test_timed_cancel();
    ptp_time_t target;
    longint    start;

    jump(40, 0);
    target = time_from_now(1_500);
    start  = cycle;
    arm(target);
    host_write(HOST_CFG_APPLY, CFG_APPLY_CANCEL, "cancel");
    expect_status(0, "cancelled");
    expect_no_pulse(start, time_from_now(2_000), "cancelled");

    target = time_from_now(600);
    start  = cycle;
    apply_time_write(target);
    host_write(HOST_CFG_APPLY, CFG_APPLY_ARM | CFG_APPLY_CANCEL, "arm and cancel");
    expect_status(0, "arm and cancel");
    expect_no_pulse(start, time_from_now(1_000), "arm and cancel");

    target = time_from_now(5 * longint'(NS_PER_SECOND));
    start  = cycle;
    arm(target);
    repeat (2_000) @(posedge core_clk);
    expect_status(STATUS_ARMED, "five seconds ahead");
    host_write(HOST_CFG_APPLY, CFG_APPLY_CANCEL, "cancel of a far time");
    expect_status(0, "far time cancelled");
    expect_no_pulse(start, time_from_now(100), "far time");

    start = cycle;
    host_write(HOST_CFG_APPLY, CFG_APPLY_CANCEL, "cancel while idle");
    expect_status(0, "cancel while idle");
    expect_no_pulse(start, time_from_now(200), "cancel while idle");
  endtask

  // A write of bit 0 meeting the timed apply gives one pulse. The write is swept over the
  // reach edge, so one trial lands in the same cycle.
  task automatic test_timed_meet();
    ptp_time_t   target;
    longint      start;
    longint      edges[$];
    longint      reach;
    longint      wanted[$];
    int unsigned meetings = 0;

    jump(50, 0);
    for (int delay = 0; delay < 24; delay++) begin
      string what;
      what   = $sformatf("write %0d cycles late", delay);
      target = time_from_now(800);
      start  = cycle;
      arm(target);
      while (!time_reached(time_from_now(60), target)) @(posedge core_clk);
      repeat (delay) @(posedge core_clk);
      host_write(HOST_CFG_APPLY, CFG_APPLY_NOW, "apply write");
      pulses_after(start, time_from_now(100), edges);
      reach  = reach_edge(start, target);
      wanted = '{cfg_write_edge + 1};
      if (cfg_write_edge + 1 != reach) wanted.push_back(reach);
      wanted.sort();
      checks++;
      if (edges.size() != wanted.size() || edges[0] != wanted[0]
          || edges[edges.size()-1] != wanted[wanted.size()-1]) begin
        fail($sformatf("%s: pulses after edges %p, expected %p", what, edges, wanted));
      end
      if (wanted.size() == 1) meetings++;
    end
    $display("%0d trials with the write in the cycle of the timed apply", meetings);
    checks++;
    if (meetings == 0) fail("no trial met the timed apply");
  endtask

  // A step does not cancel an armed apply. It fires when the stepped time reaches it.
  task automatic test_timed_step();
    ptp_time_t target;
    longint    start;

    jump(60, 0);
    target = time_from_now(20_000);
    start  = cycle;
    arm(target);
    jump(60, 15_000);
    expect_status(STATUS_ARMED, "after a step forward");
    expect_timed_pulse(start, target, "step forward");

    target = time_from_now(1_500);
    start  = cycle;
    arm(target);
    jump(59, 999_998_000);
    expect_status(STATUS_ARMED, "after a step back");
    expect_timed_pulse(start, target, "step back");

    target = time_from_now(3_000);
    start  = cycle;
    arm(target);
    jump(61, 0);
    expect_timed_pulse(start, target, "step past the time", 5);
    expect_status(0, "after a step past the time");
    report_edges();
  endtask

  // SEQUENCE
  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "access";
    fill_windows(32'h5EED_0001);
    repeat (10) @(posedge core_clk);
    core_rst_n <= 1'b1;
    repeat (2) @(posedge core_clk);

    case (test_name)
      "access": test_access();
      "late": test_late();
      "reset": test_reset();
      "cpu_pace": test_cpu_pace();
      "cpu_abort": test_cpu_abort();
      "cpu_abort_meet": test_cpu_abort_meet();
      "irq_time": test_irq_time();
      "timed_apply": test_timed_apply();
      "timed_past": test_timed_past();
      "timed_rearm": test_timed_rearm();
      "timed_cancel": test_timed_cancel();
      "timed_meet": test_timed_meet();
      "timed_step": test_timed_step();
      default: fail({"unknown test ", test_name});
    endcase

    repeat (10) @(posedge core_clk);
    if (errors == 0 && checks != 0) begin
      $display("TEST PASSED %s: %0d checks, %0d time-outs", test_name, checks, timeouts);
    end else begin
      $display("TEST FAILED %s: %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

  initial begin
    #(WATCHDOG * 2.778);
    $display("TEST FAILED %s: no end after %0d cycles", test_name, WATCHDOG);
    $finish;
  end

endmodule

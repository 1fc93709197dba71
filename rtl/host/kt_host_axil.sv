// AXI4-Lite slave that runs one register access at a time on the unit windows.
module kt_host_axil
  import kt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 6,
    localparam int unsigned NUM_WINDOWS = 16,
    localparam int unsigned WINDOW_W = 4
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

    // REGISTER BUS
    output logic [ NUM_WINDOWS-1:0]       window_req,
    output logic                          bus_we,
    output logic [REG_OFFSET_W-1:0]       bus_addr,
    output logic [            31:0]       bus_wdata,
    output logic [             3:0]       bus_wstrb,
    output logic                          bus_tag,
    input  logic [ NUM_WINDOWS-1:0]       window_ack,
    input  logic [ NUM_WINDOWS-1:0]       window_err,
    input  logic [ NUM_WINDOWS-1:0][31:0] window_rdata,
    input  logic [ NUM_WINDOWS-1:0]       window_ack_tag,
    output logic                          late_answer      // an answer was discarded
);

  localparam int unsigned TIMEOUT_W = 10;  // 1,024 cycles from the request
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Windows that answer: host, present ports, classifier, database, buffer, scheduler, time.
  localparam logic [NUM_WINDOWS-1:0] PORT_WINDOWS =
      NUM_WINDOWS'(((1 << NUM_PORTS) - 1) << UNIT_PORT0);
  localparam logic [NUM_WINDOWS-1:0] WINDOW_MAP = PORT_WINDOWS
      | (NUM_WINDOWS'(1) << UNIT_HOST)
      | (NUM_WINDOWS'(1) << UNIT_CLASSIFIER)
      | (NUM_WINDOWS'(1) << UNIT_FDB)
      | (NUM_WINDOWS'(1) << UNIT_BM)
      | (NUM_WINDOWS'(1) << UNIT_SCHED)
      | (NUM_WINDOWS'(1) << UNIT_TIME);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ACCEPT_WRITE,
    ST_ACCEPT_READ,
    ST_WAIT,
    ST_WRITE_RESP,
    ST_READ_RESP
  } state_e;

  state_e                    state_q;
  logic                      last_write_q;
  logic                      req_q;
  logic   [ NUM_WINDOWS-1:0] select_q;
  logic                      we_q;
  logic   [REG_OFFSET_W-1:0] addr_q;
  logic   [            31:0] wdata_q;
  logic   [             3:0] wstrb_q;
  logic   [ NUM_WINDOWS-1:0] tag_q;  // tag of the last request to each window
  logic                      bus_tag_q;
  logic                      late_q;
  logic   [   TIMEOUT_W-1:0] timer_q;
  logic                      resp_err_q;
  logic   [            31:0] rdata_q;

  logic                      write_pending;
  logic                      read_pending;
  logic                      accept;
  logic   [  REG_ADDR_W-1:0] accept_addr;
  logic   [    WINDOW_W-1:0] accept_window;
  logic                      accept_mapped;
  logic   [ NUM_WINDOWS-1:0] ack_current;
  logic                      ack_seen;
  logic                      ack_err;
  logic                      timeout;
  logic   [            31:0] ack_rdata;

  // Protection attributes are not checked and registers are word aligned, so the byte
  // address bits are dropped.
  logic                      unused_address;
  assign unused_address = ^{s_axil_awprot, s_axil_arprot, accept_addr[1:0]};

  // ARBITRATION
  // When both are waiting, the kind not served last goes first, so neither starves.
  assign write_pending  = s_axil_awvalid && s_axil_wvalid;
  assign read_pending   = s_axil_arvalid;

  // DECODE
  assign accept         = (state_q == ST_ACCEPT_WRITE) || (state_q == ST_ACCEPT_READ);
  assign accept_addr    = (state_q == ST_ACCEPT_WRITE) ? s_axil_awaddr : s_axil_araddr;
  assign accept_window  = accept_addr[REG_ADDR_W-1-:WINDOW_W];
  assign accept_mapped  = WINDOW_MAP[accept_window];

  // ACK AND TIMEOUT
  // Only an ack with the tag of the outstanding request is taken. Any other is a late answer
  // to an access that timed out, and is discarded and counted. An ack in the request cycle
  // can only be such an answer.
  assign ack_current    = window_ack & select_q & ~(window_ack_tag ^{NUM_WINDOWS{bus_tag_q}});
  assign ack_seen       = (state_q == ST_WAIT) && !req_q && |ack_current;
  assign ack_err        = |(window_err & select_q);
  assign timeout        = &timer_q;

  always_comb begin
    ack_rdata = '0;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      if (select_q[window]) ack_rdata |= window_rdata[window];
    end
  end

  // STATE
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      state_q      <= ST_IDLE;
      last_write_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (write_pending && (!read_pending || !last_write_q)) begin
            state_q <= ST_ACCEPT_WRITE;
          end else if (read_pending) begin
            state_q <= ST_ACCEPT_READ;
          end
        end
        ST_ACCEPT_WRITE, ST_ACCEPT_READ: begin
          last_write_q <= (state_q == ST_ACCEPT_WRITE);
          if (!accept_mapped) begin
            state_q <= (state_q == ST_ACCEPT_WRITE) ? ST_WRITE_RESP : ST_READ_RESP;
          end else begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (ack_seen || timeout) begin
            state_q <= we_q ? ST_WRITE_RESP : ST_READ_RESP;
          end
        end
        ST_WRITE_RESP: begin
          if (s_axil_bready) state_q <= ST_IDLE;
        end
        ST_READ_RESP: begin
          if (s_axil_rready) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // REQUEST
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      req_q    <= 1'b0;
      select_q <= '0;
    end else if (accept || req_q) begin
      req_q <= accept && accept_mapped;
      if (accept) select_q <= accept_mapped ? (NUM_WINDOWS'(1) << accept_window) : '0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      we_q    <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
      wstrb_q <= '0;
    end else if (accept) begin
      we_q   <= (state_q == ST_ACCEPT_WRITE);
      addr_q <= {accept_addr[REG_OFFSET_W-1:2], 2'b00};
      if (state_q == ST_ACCEPT_WRITE) begin
        wdata_q <= s_axil_wdata;
        wstrb_q <= s_axil_wstrb;
      end else begin
        wstrb_q <= '0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      timer_q <= '0;
    end else if (accept || state_q == ST_WAIT) begin
      timer_q <= accept ? '0 : timer_q + TIMEOUT_W'(1);
    end
  end

  // TAGS
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      tag_q     <= '0;
      bus_tag_q <= 1'b0;
    end else if (accept && accept_mapped) begin
      tag_q[accept_window] <= !tag_q[accept_window];
      bus_tag_q            <= !tag_q[accept_window];
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      late_q <= 1'b0;
    end else if (|window_ack || late_q) begin
      late_q <= |window_ack && !ack_seen;
    end
  end

  // RESPONSE
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      resp_err_q <= 1'b0;
      rdata_q    <= '0;
    end else if (accept && !accept_mapped) begin
      resp_err_q <= 1'b1;
      rdata_q    <= '0;
    end else if (state_q == ST_WAIT && (ack_seen || timeout)) begin
      resp_err_q <= !ack_seen || ack_err;
      rdata_q    <= (ack_seen && !ack_err) ? ack_rdata : '0;
    end
  end

  // OUTPUTS
  // Readies and valids are masked by the reset so that no transfer completes in its first cycle.
  assign s_axil_awready = core_rst_n && (state_q == ST_ACCEPT_WRITE);
  assign s_axil_wready  = core_rst_n && (state_q == ST_ACCEPT_WRITE);
  assign s_axil_arready = core_rst_n && (state_q == ST_ACCEPT_READ);
  assign s_axil_bvalid  = core_rst_n && (state_q == ST_WRITE_RESP);
  assign s_axil_rvalid  = core_rst_n && (state_q == ST_READ_RESP);
  assign s_axil_bresp   = resp_err_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rresp   = resp_err_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rdata   = rdata_q;

  assign window_req     = req_q ? select_q : '0;
  assign bus_we         = we_q;
  assign bus_addr       = addr_q;
  assign bus_wdata      = wdata_q;
  assign bus_wstrb      = wstrb_q;
  assign bus_tag        = bus_tag_q;
  assign late_answer    = late_q;

endmodule

// Register window of the egress scheduler.
module kt_egress_sched_regs #(
    parameter  int unsigned NUM_PORTS  = 6,
    localparam int unsigned NUM_QUEUES = kt_pkg::NUM_CLASSES * (NUM_PORTS + 1)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
           kt_reg_if.unit                                           regs,
    output logic          [ NUM_PORTS-1:0][kt_pkg::NUM_CLASSES-1:0] preemptable,     // active copy
    output logic          [ NUM_PORTS-1:0]                          hold,
    input  logic          [NUM_QUEUES-1:0]                          queue_nonempty,
    input  logic          [NUM_QUEUES-1:0][      kt_pkg::LEN_W-1:0] queue_head_len,
    input  logic          [NUM_QUEUES-1:0]                          queue_waiting,
    input  logic          [ NUM_PORTS-1:0]                          port_up
);

  import kt_pkg::*;

  // OFFSETS
  localparam logic [REG_OFFSET_W-1:0] QUEUE_MODE_BASE = 16'h0000;  // + 4 x port
  localparam logic [REG_OFFSET_W-1:0] MM_CTL_BASE = 16'h0040;  // + 4 x port
  localparam logic [REG_OFFSET_W-1:0] LINK_STATUS = 16'h0080;
  localparam logic [REG_OFFSET_W-1:0] QUEUE_STATUS_BASE = 16'h0100;  // + 4 x queue

  logic [   NUM_PORTS-1:0][NUM_CLASSES-1:0] mode_shadow_q;
  logic [   NUM_PORTS-1:0][NUM_CLASSES-1:0] mode_active_q;
  logic [   NUM_PORTS-1:0]                  hold_q;
  logic                                     ack_q;
  logic                                     err_q;
  logic [            31:0]                  rdata_q;
  logic                                     ack_tag_q;

  // DECODE
  logic [REG_OFFSET_W-3:0]                  word;
  logic [REG_OFFSET_W-3:0]                  mode_word;
  logic [REG_OFFSET_W-3:0]                  hold_word;
  logic [REG_OFFSET_W-3:0]                  status_word;
  logic                                     is_mode;
  logic                                     is_hold;
  logic                                     is_link;
  logic                                     is_status;
  logic                                     aligned;
  logic                                     hit;
  logic [            31:0]                  read_value;

  assign word = regs.addr[REG_OFFSET_W-1:2];
  assign aligned = regs.addr[1:0] == 2'b00;
  assign mode_word = word - QUEUE_MODE_BASE[REG_OFFSET_W-1:2];
  assign hold_word = word - MM_CTL_BASE[REG_OFFSET_W-1:2];
  assign status_word = word - QUEUE_STATUS_BASE[REG_OFFSET_W-1:2];
  assign is_mode = mode_word < (REG_OFFSET_W - 2)'(NUM_PORTS);  // base offset is zero
  assign is_hold     = (word >= MM_CTL_BASE[REG_OFFSET_W-1:2]) &&
      (hold_word < (REG_OFFSET_W - 2)'(NUM_PORTS));
  assign is_link = word == LINK_STATUS[REG_OFFSET_W-1:2];
  assign is_status   = (word >= QUEUE_STATUS_BASE[REG_OFFSET_W-1:2]) &&
      (status_word < (REG_OFFSET_W - 2)'(NUM_QUEUES));
  assign hit = aligned && (is_mode || is_hold || is_link || is_status);

  always_comb begin
    read_value = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (is_mode && (mode_word == (REG_OFFSET_W - 2)'(port))) begin
        read_value[NUM_CLASSES-1:0] = mode_shadow_q[port];
      end
      if (is_hold && (hold_word == (REG_OFFSET_W - 2)'(port))) begin
        read_value[0] = hold_q[port];
      end
    end
    if (is_link) begin
      read_value[NUM_PORTS-1:0] = port_up;
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (is_status && (status_word == (REG_OFFSET_W - 2)'(queue))) begin
        read_value[0]         = queue_nonempty[queue];
        read_value[1]         = queue_waiting[queue];
        read_value[16+:LEN_W] = queue_nonempty[queue] ? queue_head_len[queue] : '0;
      end
    end
  end

  // WRITES
  // Only octet 0 of either writable register holds fields.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_shadow_q <= '0;
      hold_q        <= '0;
    end else if (regs.req && regs.we && aligned && regs.wstrb[0]) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (is_mode && (mode_word == (REG_OFFSET_W - 2)'(port))) begin
          mode_shadow_q[port] <= regs.wdata[NUM_CLASSES-1:0];
        end
        if (is_hold && (hold_word == (REG_OFFSET_W - 2)'(port))) begin
          hold_q[port] <= regs.wdata[0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_active_q <= '0;
    end else if (regs.apply) begin
      mode_active_q <= mode_shadow_q;
    end
  end

  // ANSWER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
    end else if (regs.req || ack_q) begin
      ack_q <= regs.req;
      err_q <= regs.req && !hit;
    end
  end

  always_ff @(posedge clk) begin
    if (regs.req && !regs.we) begin
      rdata_q <= hit ? read_value : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_tag_q <= 1'b0;
    end else if (regs.req) begin
      ack_tag_q <= regs.tag;
    end
  end

  assign regs.ack    = ack_q;
  assign regs.err    = err_q;
  assign regs.rdata  = rdata_q;
  assign regs.ack_tag = ack_tag_q;
  assign regs.events = '0;
  assign preemptable = mode_active_q;
  assign hold        = hold_q;

endmodule

// The two credit-based shapers of one port with their registers.
module kt_egress_sched_cbs
  import kt_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      apply,
    input  logic                      req,
    input  logic                      we,
    input  logic    [            3:0] word,            // shaper in bit 3, register in bits 2:0
    input  logic    [           31:0] wdata,
    input  logic    [            3:0] wstrb,
    output logic                      ack,
    output logic                      err,
    output logic    [           31:0] rdata,
    input  logic                      sent_busy,
    input  tclass_t                   sent_class,
    input  logic    [    BYTES_W-1:0] sent_octets,
    input  logic    [NUM_CLASSES-1:0] queue_nonempty,
    input  logic    [NUM_CLASSES-1:0] gates,
    output logic    [NUM_CLASSES-1:0] eligible         // class not held back by its shaper
);

  localparam int unsigned CREDIT_W = CBS_CREDIT_W;
  localparam int unsigned SUM_W = CREDIT_W + BYTES_W + 2;

  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // REGISTER WORDS
  localparam logic [2:0] CTL_WORD = 3'd0;
  localparam logic [2:0] IDLE_WORD = 3'd1;
  localparam logic [2:0] SEND_WORD = 3'd2;
  localparam logic [2:0] HI_WORD = 3'd3;
  localparam logic [2:0] LO_WORD = 3'd4;
  localparam logic [2:0] CREDIT_WORD = 3'd5;

  typedef struct packed {
    logic                enable;
    tclass_t             class_index;
    logic [CREDIT_W-1:0] idle_slope;
    logic [CREDIT_W-1:0] send_slope;
    credit_t             hi_credit;
    credit_t             lo_credit;
  } settings_t;

  function automatic logic [31:0] merged(input logic [31:0] old_value, input logic [31:0] value,
                                         input logic [3:0] strobes);
    logic [31:0] result;
    result = old_value;
    for (int octet = 0; octet < 4; octet++) begin
      if (strobes[octet]) result[8*octet+:8] = value[8*octet+:8];
    end
    return result;
  endfunction

  settings_t [CBS_PER_PORT-1:0] shadow_q;
  settings_t [CBS_PER_PORT-1:0] active_q;
  credit_t                      credit_q      [CBS_PER_PORT];
  logic                         shaper;
  logic      [             2:0] register_word;
  logic                         hit;

  assign shaper = word[3];
  assign register_word = word[2:0];
  assign hit = register_word <= CREDIT_WORD;

  // SHADOW WRITES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (req && we && hit) begin
      for (int index = 0; index < CBS_PER_PORT; index++) begin
        if (shaper == 1'(index)) begin
          case (register_word)
            CTL_WORD: begin
              if (wstrb[0]) shadow_q[index].class_index <= wdata[CLASS_W-1:0];
              if (wstrb[1]) shadow_q[index].enable <= wdata[8];
            end
            IDLE_WORD:
            shadow_q[index].idle_slope <= merged(shadow_q[index].idle_slope, wdata, wstrb);
            SEND_WORD:
            shadow_q[index].send_slope <= merged(shadow_q[index].send_slope, wdata, wstrb);
            HI_WORD: shadow_q[index].hi_credit <= merged(shadow_q[index].hi_credit, wdata, wstrb);
            LO_WORD: shadow_q[index].lo_credit <= merged(shadow_q[index].lo_credit, wdata, wstrb);
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (apply) begin
      active_q <= shadow_q;
    end
  end

  // ANSWER
  logic [31:0] read_value;

  always_comb begin
    read_value = '0;
    for (int index = 0; index < CBS_PER_PORT; index++) begin
      if (shaper == 1'(index)) begin
        case (register_word)
          CTL_WORD: begin
            read_value[CLASS_W-1:0] = shadow_q[index].class_index;
            read_value[8] = shadow_q[index].enable;
          end
          IDLE_WORD: read_value = shadow_q[index].idle_slope;
          SEND_WORD: read_value = shadow_q[index].send_slope;
          HI_WORD: read_value = shadow_q[index].hi_credit;
          LO_WORD: read_value = shadow_q[index].lo_credit;
          CREDIT_WORD: read_value = credit_q[index];
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack <= 1'b0;
      err <= 1'b0;
    end else if (req || ack) begin
      ack <= req;
      err <= req && !hit;
    end
  end

  always_ff @(posedge clk) begin
    if (req && !we) begin
      rdata <= hit ? read_value : '0;
    end
  end

  // STAGE 1: WHAT THE CLASS DID THIS CYCLE
  logic [CBS_PER_PORT-1:0]            sending_q;
  logic [CBS_PER_PORT-1:0]            open_q;
  logic [CBS_PER_PORT-1:0]            backlog_q;
  logic [CBS_PER_PORT-1:0][SUM_W-1:0] drop_q;

  // Always enabled, the credits follow the port at every edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending_q <= '0;
      open_q    <= '0;
      backlog_q <= '0;
      drop_q    <= '0;
    end else begin
      for (int index = 0; index < CBS_PER_PORT; index++) begin
        sending_q[index] <= sent_busy && (sent_class == active_q[index].class_index);
        open_q[index]    <= gates[active_q[index].class_index];
        backlog_q[index] <= queue_nonempty[active_q[index].class_index];
        drop_q[index]    <= SUM_W'(active_q[index].send_slope) * SUM_W'(sent_octets);
      end
    end
  end

  // STAGE 2: CREDIT
  function automatic credit_t next_credit(
      input credit_t credit, input logic [CREDIT_W-1:0] idle, input credit_t hi, input credit_t lo,
      input logic sending, input logic open, input logic backlog, input logic [SUM_W-1:0] drop);
    sum_t value;
    sum_t risen;
    value = SUM_W'(credit);
    risen = SUM_W'(credit) + sum_t'(idle);
    if (sending) begin
      value = SUM_W'(credit) - sum_t'(drop);
    end else if (!open) begin
      value = SUM_W'(credit);
    end else if (backlog || credit < 0) begin
      value = (!backlog && risen > 0) ? '0 : risen;
    end else begin
      value = '0;
    end
    if (value > SUM_W'(hi)) value = SUM_W'(hi);
    if (value < SUM_W'(lo)) value = SUM_W'(lo);
    return CREDIT_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < CBS_PER_PORT; index++) begin
        credit_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < CBS_PER_PORT; index++) begin
        if (!active_q[index].enable) begin
          credit_q[index] <= '0;
        end else begin
          credit_q[index] <= next_credit(
              credit_q[index],
              active_q[index].idle_slope,
              active_q[index].hi_credit,
              active_q[index].lo_credit,
              sending_q[index],
              open_q[index],
              backlog_q[index],
              drop_q[index]
          );
        end
      end
    end
  end

  // ELIGIBILITY
  // Shaper 0 governs a class that both shapers name.
  always_comb begin
    eligible = '1;
    for (int index = CBS_PER_PORT - 1; index >= 0; index--) begin
      if (active_q[index].enable) begin
        eligible[active_q[index].class_index] = !credit_q[index][CREDIT_W-1];
      end
    end
  end

endmodule

// Register window of the buffer manager: status, reserve, thresholds, drop and refusal counters.
module kt_bm_regs
  import kt_pkg::*;
  import kt_bm_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 6,
    parameter  int unsigned NUM_CELLS = 16384,
    parameter  int unsigned NUM_DESC  = 16384,
    localparam int unsigned DESC_ID_W = $clog2(NUM_DESC),
    localparam int unsigned NUM_CTX   = 2 * NUM_PORTS + 1,
    localparam int unsigned NUM_DEST  = NUM_PORTS + 1
) (
    input logic clk,
    input logic rst_n,

    kt_reg_if.unit regs,

    // STATUS
    input logic                                              init_done,
    input logic [ COUNT_W-1:0]                               free_cells,
    input logic [ DESC_ID_W:0]                               desc_free_count,
    input logic [ DESC_ID_W:0]                               desc_reserved,
    input logic [NUM_DEST-1:0][    COUNT_W-1:0]              port_cells,
    input logic [NUM_DEST-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] class_cells,

    // DROP EVENTS
    input logic    [ NUM_CTX-1:0][NUM_DROP_REASONS-1:0] drop_pulse,
    input logic    [NUM_DEST-1:0]                       refuse_dest,
    input tclass_t                                      refuse_tclass,
    input logic    [NUM_DEST-1:0]                       egress_drop,

    // REFUSALS AT START, stream 2p eMAC and 2p+1 pMAC
    input logic [2*NUM_PORTS-1:0] tx_refuse,

    // ACTIVE CONFIGURATION
    output logic [ COUNT_W-1:0]                               reserve,
    output logic [NUM_DEST-1:0][    COUNT_W-1:0]              port_threshold,
    output logic [NUM_DEST-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] class_threshold,
    output logic                                              threshold_change
);

  localparam int unsigned CTR_W = 64;
  localparam int unsigned INC_W = 2;
  localparam int unsigned DEST_W = 4;
  localparam logic [COUNT_W-1:0] RESERVE_RESET = COUNT_W'(NUM_CTX * DEFAULT_RESERVE_PER_CTX);
  localparam logic [COUNT_W-1:0] THRESHOLD_RESET = COUNT_W'(NUM_CELLS);

  // OFFSETS
  localparam logic [15:0] ADDR_STATUS = 16'h0000;
  localparam logic [15:0] ADDR_FREE_CELLS = 16'h0004;
  localparam logic [15:0] ADDR_FREE_DESC = 16'h0008;
  localparam logic [15:0] ADDR_RESERVED_DESC = 16'h000C;
  localparam logic [15:0] ADDR_RESERVE = 16'h0010;
  localparam logic [5:0] PAGE_PORT_THRESHOLD = 6'h04;  // 0x0100 + 4 x port
  localparam logic [5:0] PAGE_PORT_CELLS = 6'h08;  // 0x0200 + 4 x port
  localparam logic [2:0] PAGE_CLASS_THRESHOLD = 3'h4;  // 0x0800 + 0x20 x port + 4 x class
  localparam logic [2:0] PAGE_CLASS_CELLS = 3'h6;  // 0x0C00 + 0x20 x port + 4 x class
  localparam logic [5:0] PAGE_DROP = 6'h04;  // 0x1000 + 0x40 x port + 8 x reason
  localparam logic [5:0] PAGE_ADMIT = 6'h08;  // 0x2000 + 0x40 x port + 8 x class
  localparam logic [5:0] PAGE_TX_REFUSE = 6'h0C;  // 0x3000 + 0x40 x port + 8 x stream kind
  localparam int unsigned NUM_REFUSE_KINDS = 3;  // both streams, eMAC, pMAC

  // LOCAL RESET
  // The increment registers and the active configuration are cleared by a registered copy
  // of the reset. The core reset reaches its last flops late through its tree, and here it
  // would then still pass the enables of these wide registers. They clear a cycle after the
  // rest of the block, which a reset of several cycles covers, and nothing is counted or
  // applied in the first cycle after a reset.
  logic local_rst_n_q;

  // Always enabled: a copy of the reset
  always_ff @(posedge clk) begin
    local_rst_n_q <= rst_n;
  end

  // DROP COUNTERS
  // Increments are registered first, and each counter carries into its high half one cycle
  // later, so no add is wider than 32 bits.
  logic [NUM_DEST-1:0][NUM_DROP_REASONS-1:0][INC_W-1:0] drop_inc;
  logic [NUM_DEST-1:0][NUM_DROP_REASONS-1:0][INC_W-1:0] drop_inc_q;
  logic [NUM_DEST-1:0][NUM_DROP_REASONS-1:0][CTR_W-1:0] drop_count;
  logic [NUM_DEST-1:0][NUM_DROP_REASONS-1:0]            drop_carry;
  logic [NUM_DEST-1:0][     NUM_CLASSES-1:0]            admit_inc_q;
  logic [NUM_DEST-1:0][     NUM_CLASSES-1:0][CTR_W-1:0] admit_count;
  logic [NUM_DEST-1:0][     NUM_CLASSES-1:0]            admit_carry;
  logic                                                 drop_any;

  always_comb begin
    for (int dest = 0; dest < NUM_DEST; dest++) begin
      for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
        if (reason == int'(DROP_DRAIN)) begin
          drop_inc[dest][reason] = INC_W'(egress_drop[dest]);
        end else if (dest == NUM_PORTS) begin
          drop_inc[dest][reason] = INC_W'(drop_pulse[NUM_CTX-1][reason]);
        end else begin
          drop_inc[dest][reason] = INC_W'(drop_pulse[2*dest][reason]) +
              INC_W'(drop_pulse[2*dest+1][reason]);
        end
      end
    end
  end

  assign drop_any = (drop_pulse != '0) || (refuse_dest != '0) || (egress_drop != '0);

  always_ff @(posedge clk) begin
    if (!local_rst_n_q) begin
      drop_inc_q  <= '0;
      admit_inc_q <= '0;
    end else if (drop_any || (drop_inc_q != '0) || (admit_inc_q != '0)) begin
      drop_inc_q <= drop_inc;
      for (int dest = 0; dest < NUM_DEST; dest++) begin
        for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
          admit_inc_q[dest][tclass] <= refuse_dest[dest] && (refuse_tclass == CLASS_W'(tclass));
        end
      end
    end
  end

  // REFUSAL COUNTERS
  logic [        NUM_PORTS-1:0][NUM_REFUSE_KINDS-1:0][INC_W-1:0] refuse_inc;
  logic [        NUM_PORTS-1:0][NUM_REFUSE_KINDS-1:0][CTR_W-1:0] refuse_count;
  logic [        NUM_PORTS-1:0][NUM_REFUSE_KINDS-1:0]            refuse_carry;
  logic [      2*NUM_PORTS-1:0]                                  tx_refuse_q;

  // Read index, kept in range by the decode
  logic [$clog2(NUM_PORTS)-1:0]                                  refuse_port;
  logic [                  1:0]                                  refuse_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_refuse_q <= '0;
    end else if ((tx_refuse != '0) || (tx_refuse_q != '0)) begin
      tx_refuse_q <= tx_refuse;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      refuse_inc[port][0] = INC_W'(tx_refuse_q[2*port]) + INC_W'(tx_refuse_q[2*port+1]);
      refuse_inc[port][1] = INC_W'(tx_refuse_q[2*port]);
      refuse_inc[port][2] = INC_W'(tx_refuse_q[2*port+1]);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_refuse
    for (genvar kind = 0; kind < NUM_REFUSE_KINDS; kind++) begin : g_kind
      kt_bm_counter #(
          .INC_W(INC_W)
      ) u_refuse (
          .clk          (clk),
          .rst_n        (rst_n),
          .increment    (refuse_inc[port][kind]),
          .value        (refuse_count[port][kind]),
          .carry_pending(refuse_carry[port][kind])
      );
    end
  end

  for (genvar dest = 0; dest < NUM_DEST; dest++) begin : g_counter
    for (genvar reason = 0; reason < NUM_DROP_REASONS; reason++) begin : g_drop
      kt_bm_counter #(
          .INC_W(INC_W)
      ) u_drop (
          .clk          (clk),
          .rst_n        (rst_n),
          .increment    (drop_inc_q[dest][reason]),
          .value        (drop_count[dest][reason]),
          .carry_pending(drop_carry[dest][reason])
      );
    end
    for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_admit
      kt_bm_counter #(
          .INC_W(1)
      ) u_admit (
          .clk          (clk),
          .rst_n        (rst_n),
          .increment    (admit_inc_q[dest][tclass]),
          .value        (admit_count[dest][tclass]),
          .carry_pending(admit_carry[dest][tclass])
      );
    end
  end

  // REQUEST STAGE
  logic               req_q;
  logic               we_q;
  logic [       15:0] addr_q;
  logic [COUNT_W-1:0] wdata_q;  // registers are at most COUNT_W bits wide
  logic [        1:0] wstrb_q;
  logic               tag_q;

  // A counter read waits one cycle while that counter's high half takes its carry.
  logic               read_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else if (regs.req || req_q) begin
      req_q <= regs.req || read_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (regs.req) begin
      we_q    <= regs.we;
      addr_q  <= regs.addr;
      wdata_q <= regs.wdata[COUNT_W-1:0];
      wstrb_q <= regs.wstrb[1:0];
      tag_q   <= regs.tag;
    end
  end

  // DECODE
  logic [DEST_W-1:0] port_index;  // of the per-port tables
  logic [DEST_W-1:0] counter_port;
  logic [       2:0] counter_item;  // reason or class
  logic [       2:0] class_index;
  logic              port_ok;
  logic              counter_port_ok;
  logic              hit_status;
  logic              hit_free_cells;
  logic              hit_free_desc;
  logic              hit_reserved_desc;
  logic              hit_reserve;
  logic              hit_port_threshold;
  logic              hit_port_cells;
  logic              hit_class_threshold;
  logic              hit_class_cells;
  logic              hit_drop;
  logic              hit_admit;
  logic              hit_tx_refuse;
  logic              hit_any;

  assign port_index = addr_q[5:2];
  assign class_index = addr_q[4:2];
  assign counter_port = addr_q[9:6];
  assign counter_item = addr_q[5:3];
  assign refuse_port = counter_port[$clog2(NUM_PORTS)-1:0];
  assign refuse_kind = counter_item[1:0];
  assign port_ok = 32'(port_index) < NUM_DEST;
  assign counter_port_ok = 32'(counter_port) < NUM_DEST;

  assign hit_status = addr_q == ADDR_STATUS;
  assign hit_free_cells = addr_q == ADDR_FREE_CELLS;
  assign hit_free_desc = addr_q == ADDR_FREE_DESC;
  assign hit_reserved_desc = addr_q == ADDR_RESERVED_DESC;
  assign hit_reserve = addr_q == ADDR_RESERVE;
  assign hit_port_threshold  = (addr_q[15:6] == {4'h0, PAGE_PORT_THRESHOLD}) && (addr_q[1:0] == '0) &&
      port_ok;
  assign hit_port_cells      = (addr_q[15:6] == {4'h0, PAGE_PORT_CELLS}) && (addr_q[1:0] == '0) &&
      port_ok;
  assign hit_class_threshold = (addr_q[15:9] == {4'h0, PAGE_CLASS_THRESHOLD}) &&
      (addr_q[1:0] == '0) && (32'(addr_q[8:5]) < NUM_DEST);
  assign hit_class_cells     = (addr_q[15:9] == {4'h0, PAGE_CLASS_CELLS}) && (addr_q[1:0] == '0) &&
      (32'(addr_q[8:5]) < NUM_DEST);
  assign hit_drop = (addr_q[15:10] == PAGE_DROP) && (addr_q[1:0] == '0) && counter_port_ok;
  assign hit_admit = (addr_q[15:10] == PAGE_ADMIT) && (addr_q[1:0] == '0) && counter_port_ok;
  assign hit_tx_refuse = (addr_q[15:10] == PAGE_TX_REFUSE) && (addr_q[1:0] == '0) &&
      (32'(counter_port) < NUM_PORTS) && (32'(counter_item) < NUM_REFUSE_KINDS);
  assign hit_any = hit_status || hit_free_cells || hit_free_desc || hit_reserved_desc ||
      hit_reserve || hit_port_threshold || hit_port_cells || hit_class_threshold ||
      hit_class_cells || hit_drop || hit_admit || hit_tx_refuse;

  // SHADOW AND ACTIVE CONFIGURATION
  logic [ COUNT_W-1:0]                               reserve_shadow_q;
  logic [NUM_DEST-1:0][    COUNT_W-1:0]              port_shadow_q;
  logic [NUM_DEST-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] class_shadow_q;
  logic                                              write_go;

  assign write_go = req_q && we_q;

  function automatic logic [COUNT_W-1:0] strobe_write(input logic [COUNT_W-1:0] old_value,
                                                      input logic [COUNT_W-1:0] data,
                                                      input logic [1:0] strobe);
    logic [COUNT_W-1:0] value;
    value = old_value;
    if (strobe[0]) value[7:0] = data[7:0];
    if (strobe[1]) value[COUNT_W-1:8] = data[COUNT_W-1:8];
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_shadow_q <= RESERVE_RESET;
    end else if (write_go && hit_reserve) begin
      reserve_shadow_q <= strobe_write(reserve_shadow_q, wdata_q, wstrb_q);
    end
  end

  for (genvar dest = 0; dest < NUM_DEST; dest++) begin : g_shadow
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_shadow_q[dest] <= THRESHOLD_RESET;
      end else if (write_go && hit_port_threshold && port_index == DEST_W'(dest)) begin
        port_shadow_q[dest] <= strobe_write(port_shadow_q[dest], wdata_q, wstrb_q);
      end
    end
    for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_class
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          class_shadow_q[dest][tclass] <= THRESHOLD_RESET;
        end else if (write_go && hit_class_threshold && addr_q[8:5] == DEST_W'(dest) &&
                     class_index == CLASS_W'(tclass)) begin
          class_shadow_q[dest][tclass] <=
              strobe_write(class_shadow_q[dest][tclass], wdata_q, wstrb_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!local_rst_n_q) begin
      reserve         <= RESERVE_RESET;
      port_threshold  <= {NUM_DEST{THRESHOLD_RESET}};
      class_threshold <= {(NUM_DEST * NUM_CLASSES) {THRESHOLD_RESET}};
    end else if (regs.apply) begin
      reserve         <= reserve_shadow_q;
      port_threshold  <= port_shadow_q;
      class_threshold <= class_shadow_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold_change <= 1'b0;
    end else if (regs.apply || threshold_change) begin
      threshold_change <= regs.apply;
    end
  end

  // READ DATA
  logic [CTR_W-1:0] counter_value;
  logic [     31:0] read_data;
  logic [     31:0] high_latch_q;
  logic             counter_hit;

  assign counter_hit = hit_drop || hit_admit || hit_tx_refuse;

  logic counter_carry;

  always_comb begin
    counter_value = '0;
    counter_carry = 1'b0;
    if (hit_drop) begin
      counter_value = drop_count[counter_port][counter_item];
      counter_carry = drop_carry[counter_port][counter_item];
    end
    if (hit_admit) begin
      counter_value = admit_count[counter_port][counter_item];
      counter_carry = admit_carry[counter_port][counter_item];
    end
    if (hit_tx_refuse) begin
      counter_value = refuse_count[refuse_port][refuse_kind];
      counter_carry = refuse_carry[refuse_port][refuse_kind];
    end
  end

  assign read_hold = req_q && !we_q && counter_carry;

  always_comb begin
    read_data = '0;
    if (hit_status) read_data[0] = init_done;
    if (hit_free_cells) read_data = 32'(free_cells);
    if (hit_free_desc) read_data = 32'(desc_free_count);
    if (hit_reserved_desc) read_data = 32'(desc_reserved);
    if (hit_reserve) read_data = 32'(reserve_shadow_q);
    if (hit_port_threshold) read_data = 32'(port_shadow_q[port_index]);
    if (hit_port_cells) read_data = 32'(port_cells[port_index]);
    if (hit_class_threshold) read_data = 32'(class_shadow_q[addr_q[8:5]][class_index]);
    if (hit_class_cells) read_data = 32'(class_cells[addr_q[8:5]][class_index]);
    if (counter_hit) read_data = addr_q[2] ? high_latch_q : counter_value[31:0];
  end

  // A low-word read latches the high word, which the next high-word read returns.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_latch_q <= '0;
    end else if (req_q && !we_q && counter_hit && !addr_q[2] && !read_hold) begin
      high_latch_q <= counter_value[63:32];
    end
  end

  // RESPONSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack <= 1'b0;
      regs.err <= 1'b0;
    end else if (req_q || regs.ack) begin
      regs.ack <= req_q && !read_hold;
      regs.err <= req_q && !read_hold && !hit_any;
    end
  end

  always_ff @(posedge clk) begin
    if (req_q && !read_hold) begin
      regs.rdata   <= we_q ? '0 : read_data;
      regs.ack_tag <= tag_q;
    end
  end

  // EVENTS
  logic [3:0] events_d;
  logic [3:0] events_q;

  always_comb begin
    events_d = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (drop_pulse[ctx][DROP_RESERVE] || drop_pulse[ctx][DROP_PENDING] ||
          drop_pulse[ctx][DROP_TRUNCATE]) begin
        events_d[0] = 1'b1;
      end
    end
    events_d[1] = refuse_dest != '0;
    events_d[2] = egress_drop != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
    end else if ((events_d != '0) || (events_q != '0)) begin
      events_q <= events_d;
    end
  end

  assign regs.events = events_q;

endmodule

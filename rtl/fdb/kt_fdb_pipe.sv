// Table read and compare pipeline of the forwarding database, with the way RAMs and the CAM.
module kt_fdb_pipe
  import kt_pkg::*;
  import kt_fdb_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // OPERATION IN
    input logic op_valid,
    input op_t  op,

    // WRITES FROM THE ENGINE
    input  entry_write_t entry_write,
    input  age_write_t   age_write,
    output logic         read_active,
    input  cam_write_t   cam_write,

    // OPERATIONS IN FLIGHT
    output logic  [FLIGHT_STAGES-1:0] flight_writer,
    output rows_t [FLIGHT_STAGES-1:0] flight_rows,

    // STAGE 4 VIEW FOR THE ENGINE
    output logic                   view_valid,
    output op_t                    view_op,
    output entry_t [ NUM_WAYS-1:0] view_entries,
    output logic   [ NUM_WAYS-1:0] view_ages,
    output logic   [ NUM_WAYS-1:0] view_way_match,
    output logic   [CAM_DEPTH-1:0] view_cam_match,
    output entry_t [CAM_DEPTH-1:0] cam_entries,
    output logic   [CAM_DEPTH-1:0] cam_ages,

    // LOOKUP RESULT
    output logic                   rsp_valid,
    output logic       [TAG_W-1:0] rsp_tag,
    output logic                   rsp_hit,
    output port_mask_t             rsp_dest,
    output logic                   rsp_static,
    output logic                   rsp_aged
);

  // STAGE 1: TABLE READ
  logic p1_valid;
  op_t  p1_op;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      p1_valid <= 1'b0;
    end else if (op_valid || p1_valid) begin
      p1_valid <= op_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (op_valid) begin
      p1_op <= op;
    end
  end

  entry_t [NUM_WAYS-1:0] p2_entries;
  logic   [NUM_WAYS-1:0] p2_ages;

  assign read_active = p1_valid;

  // The engine writes an entry only in a cycle without a read, except while the table
  // is cleared after reset, when every lookup misses anyway.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    logic select;
    row_t address;

    assign select  = p1_valid || entry_write.write[way];
    assign address = entry_write.write[way] ? entry_write.rows[way] : p1_op.rows[way];

    kt_ram_sp #(
        .DEPTH(NUM_ROWS),
        .WIDTH($bits(entry_t))
    ) u_entry_ram (
        .clk   (core_clk),
        .select(select),
        .write (entry_write.write[way]),
        .addr  (address),
        .wdata (entry_write.entry),
        .rdata (p2_entries[way])
    );

    // Age bits sit in their own array, so setting one never rewrites an entry.
    kt_ram_1r1w #(
        .DEPTH(NUM_ROWS),
        .WIDTH(1)
    ) u_age_ram (
        .clk       (core_clk),
        .read      (p1_valid),
        .read_addr (p1_op.rows[way]),
        .read_data (p2_ages[way]),
        .write     (age_write.write[way]),
        .write_addr(age_write.rows[way]),
        .write_data(age_write.age)
    );
  end

  // STAGE 2: WAY COMPARE
  logic                p2_valid;
  op_t                 p2_op;
  logic [NUM_WAYS-1:0] p2_way_match;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      p2_valid <= 1'b0;
    end else if (p1_valid || p2_valid) begin
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (p1_valid) begin
      p2_op <= p1_op;
    end
  end

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      p2_way_match[way] = p2_entries[way].valid && p2_entries[way].mac == p2_op.mac &&
                          p2_entries[way].vid == p2_op.vid;
    end
  end

  // STAGE 3: CAM COMPARE
  logic                   p3_valid;
  op_t                    p3_op;
  entry_t [ NUM_WAYS-1:0] p3_entries;
  logic   [ NUM_WAYS-1:0] p3_ages;
  logic   [ NUM_WAYS-1:0] p3_way_match;
  logic   [CAM_DEPTH-1:0] p3_cam_match;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      p3_valid <= 1'b0;
    end else if (p2_valid || p3_valid) begin
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (p2_valid) begin
      p3_op        <= p2_op;
      p3_entries   <= p2_entries;
      p3_ages      <= p2_ages;
      p3_way_match <= p2_way_match;
    end
  end

  // The CAM is compared late, one cycle before the engine decides, so only the
  // write of the cycle just before can make a match stale.
  logic   [CAM_DEPTH-1:0] cam_valid;
  entry_t [CAM_DEPTH-1:0] cam_data;

  always_comb begin
    for (int index = 0; index < CAM_DEPTH; index++) begin
      p3_cam_match[index] = cam_valid[index] && cam_data[index].mac == p3_op.mac &&
                            cam_data[index].vid == p3_op.vid;
    end
  end

  // STAGE 4: CAM MATCH AND ENGINE VIEW
  logic                   p4_valid;
  op_t                    p4_op;
  entry_t [ NUM_WAYS-1:0] p4_entries;
  logic   [ NUM_WAYS-1:0] p4_ages;
  logic   [ NUM_WAYS-1:0] p4_way_match;
  logic   [CAM_DEPTH-1:0] p4_cam_match;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      p4_valid <= 1'b0;
    end else if (p3_valid || p4_valid) begin
      p4_valid <= p3_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (p3_valid) begin
      p4_op        <= p3_op;
      p4_entries   <= p3_entries;
      p4_ages      <= p3_ages;
      p4_way_match <= p3_way_match;
      p4_cam_match <= p3_cam_match;
    end
  end

  // CAM slot that changed key at the last edge
  // The slot is registered one-hot, so the mask in front of the engine needs no decode.
  logic [CAM_DEPTH-1:0] stale_mask;
  logic                 stale_next;

  assign stale_next = cam_write.entry_write && cam_write.key_changed;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      stale_mask <= '0;
    end else if (stale_next || stale_mask != '0) begin
      stale_mask <= stale_next ? CAM_DEPTH'(1) << cam_write.index : '0;
    end
  end

  assign view_valid = p4_valid;
  assign view_op = p4_op;
  assign view_entries = p4_entries;
  assign view_ages = p4_ages;
  assign view_way_match = p4_way_match;
  assign view_cam_match = p4_cam_match & ~stale_mask;

  assign flight_writer = {
    p4_valid && writes_table(p4_op.kind),
    p3_valid && writes_table(p3_op.kind),
    p2_valid && writes_table(p2_op.kind),
    p1_valid && writes_table(p1_op.kind)
  };
  assign flight_rows = {p4_op.rows, p3_op.rows, p2_op.rows, p1_op.rows};

  // CAM STORAGE
  logic [CAM_DEPTH-1:0] cam_age;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      cam_valid <= '0;
    end else if (cam_write.entry_write) begin
      cam_valid[cam_write.index] <= cam_write.entry.valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (cam_write.entry_write) begin
      cam_data[cam_write.index] <= cam_write.entry;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      cam_age <= '0;
    end else if (cam_write.age_write) begin
      cam_age[cam_write.index] <= cam_write.age;
    end
  end

  always_comb begin
    for (int index = 0; index < CAM_DEPTH; index++) begin
      cam_entries[index]       = cam_data[index];
      cam_entries[index].valid = cam_valid[index];
    end
  end
  assign cam_ages = cam_age;

  // STAGE 5: WAY AND CAM SELECT
  typedef struct packed {
    logic       hit;
    port_mask_t dest;
    logic       is_static;
    logic       age;
  } found_t;

  logic               p4_lookup;
  found_t             way_found;
  found_t             cam_found;
  logic               p5_valid;
  logic   [TAG_W-1:0] p5_tag;
  logic               p5_ready;
  found_t             p5_way;
  found_t             p5_cam;

  assign p4_lookup = p4_valid && p4_op.kind == OP_LOOKUP;

  always_comb begin
    way_found = '0;
    cam_found = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (p4_way_match[way]) begin
        way_found.hit       = 1'b1;
        way_found.dest      = way_found.dest | p4_entries[way].dest;
        way_found.is_static = way_found.is_static | p4_entries[way].is_static;
        way_found.age       = way_found.age | p4_ages[way];
      end
    end
    for (int index = 0; index < CAM_DEPTH; index++) begin
      if (view_cam_match[index]) begin
        cam_found.hit       = 1'b1;
        cam_found.dest      = cam_found.dest | cam_data[index].dest;
        cam_found.is_static = cam_found.is_static | cam_data[index].is_static;
        cam_found.age       = cam_found.age | cam_age[index];
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      p5_valid <= 1'b0;
    end else if (p4_lookup || p5_valid) begin
      p5_valid <= p4_lookup;
    end
  end

  always_ff @(posedge core_clk) begin
    if (p4_lookup) begin
      p5_tag   <= p4_op.tag;
      p5_ready <= p4_op.ready;
      p5_way   <= way_found;
      p5_cam   <= cam_found;
    end
  end

  // STAGE 6: RESULT
  found_t found;
  logic   hit;

  assign found = p5_way.hit ? p5_way : p5_cam;
  assign hit   = p5_ready && found.hit;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      rsp_valid <= 1'b0;
    end else if (p5_valid || rsp_valid) begin
      rsp_valid <= p5_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (p5_valid) begin
      rsp_tag    <= p5_tag;
      rsp_hit    <= hit;
      rsp_dest   <= hit ? found.dest : '0;
      rsp_static <= hit && found.is_static;
      rsp_aged   <= hit && !found.is_static && !found.age;
    end
  end

endmodule

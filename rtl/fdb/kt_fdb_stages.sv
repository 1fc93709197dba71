// Pipeline stages of the forwarding database around its four ways.
module kt_fdb_stages
  import kt_pkg::*;
  import kt_fdb_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // OPERATION IN
    input logic op_valid,
    input op_t  op,

    // WAYS
    output logic                  read,
    output rows_t                 read_rows,
    output logic                  compare,
    output mac_t                  compare_mac,
    output vid_t                  compare_vid,
    input  entry_t [NUM_WAYS-1:0] way_entries,
    input  logic   [NUM_WAYS-1:0] way_ages,
    input  logic   [NUM_WAYS-1:0] way_match,

    // CAM, HELD BY THE ENGINE
    input entry_t [CAM_DEPTH-1:0] cam_entries,
    input logic   [CAM_DEPTH-1:0] cam_ages,
    input logic   [CAM_DEPTH-1:0] cam_stale,    // key changed at the last edge

    // STAGE 3 FOR THE ENGINE
    output logic compare_valid,
    output op_t  compare_op,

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

  assign read      = p1_valid;
  assign read_rows = p1_op.rows;

  // STAGE 2: WAY COMPARE
  logic p2_valid;
  op_t  p2_op;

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

  assign compare     = p2_valid;
  assign compare_mac = p2_op.mac;
  assign compare_vid = p2_op.vid;

  // STAGE 3: CAM COMPARE
  // The ways hold the entries, age bits and way matches of this stage.
  logic                 p3_valid;
  op_t                  p3_op;
  logic [CAM_DEPTH-1:0] p3_cam_match;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      p3_valid <= 1'b0;
    end else if (p2_valid || p3_valid) begin
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (p2_valid) begin
      p3_op <= p2_op;
    end
  end

  // The CAM is compared late, one cycle before the engine decides, so only the
  // write of the cycle just before can make a match stale.
  always_comb begin
    for (int index = 0; index < CAM_DEPTH; index++) begin
      p3_cam_match[index] = cam_entries[index].valid && cam_entries[index].mac == p3_op.mac &&
                            cam_entries[index].vid == p3_op.vid;
    end
  end

  assign compare_valid = p3_valid;
  assign compare_op    = p3_op;

  // STAGE 4: CAM MATCH
  // Only lookups go on from here, with their way hit already reduced.
  typedef struct packed {
    logic       hit;
    port_mask_t dest;
    logic       is_static;
    logic       age;
  } found_t;

  logic                   p3_lookup;
  found_t                 way_found;
  logic                   p4_valid;
  logic   [    TAG_W-1:0] p4_tag;
  logic                   p4_ready;
  found_t                 p4_way;
  logic   [CAM_DEPTH-1:0] p4_cam_match;

  assign p3_lookup = p3_valid && p3_op.kind == OP_LOOKUP;

  always_comb begin
    way_found = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (way_match[way]) begin
        way_found.hit       = 1'b1;
        way_found.dest      = way_found.dest | way_entries[way].dest;
        way_found.is_static = way_found.is_static | way_entries[way].is_static;
        way_found.age       = way_found.age | way_ages[way];
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      p4_valid <= 1'b0;
    end else if (p3_lookup || p4_valid) begin
      p4_valid <= p3_lookup;
    end
  end

  always_ff @(posedge core_clk) begin
    if (p3_lookup) begin
      p4_tag       <= p3_op.tag;
      p4_ready     <= p3_op.ready;
      p4_way       <= way_found;
      p4_cam_match <= p3_cam_match;
    end
  end

  // STAGE 5: WAY AND CAM SELECT
  logic   [CAM_DEPTH-1:0] cam_match;
  found_t                 cam_found;
  logic                   p5_valid;
  logic   [    TAG_W-1:0] p5_tag;
  logic                   p5_ready;
  found_t                 p5_way;
  found_t                 p5_cam;

  assign cam_match = p4_cam_match & ~cam_stale;

  always_comb begin
    cam_found = '0;
    for (int index = 0; index < CAM_DEPTH; index++) begin
      if (cam_match[index]) begin
        cam_found.hit       = 1'b1;
        cam_found.dest      = cam_found.dest | cam_entries[index].dest;
        cam_found.is_static = cam_found.is_static | cam_entries[index].is_static;
        cam_found.age       = cam_found.age | cam_ages[index];
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      p5_valid <= 1'b0;
    end else if (p4_valid || p5_valid) begin
      p5_valid <= p4_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (p4_valid) begin
      p5_tag   <= p4_tag;
      p5_ready <= p4_ready;
      p5_way   <= p4_way;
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

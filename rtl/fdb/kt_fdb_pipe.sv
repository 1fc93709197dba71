// Table read and compare pipeline of the forwarding database: four ways and the stages around them.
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
    input entry_write_t entry_write,
    input age_write_t   age_write,

    // CAM, HELD BY THE ENGINE
    input entry_t [CAM_DEPTH-1:0] cam_entries,
    input logic   [CAM_DEPTH-1:0] cam_ages,
    input logic   [CAM_DEPTH-1:0] cam_stale,    // key changed at the last edge

    // STAGE 3 FOR THE ENGINE
    output logic                  compare_valid,
    output op_t                   compare_op,
    output entry_t [NUM_WAYS-1:0] compare_entries,
    output logic   [NUM_WAYS-1:0] compare_ages,
    output logic   [NUM_WAYS-1:0] compare_way_match,

    // LOOKUP RESULT
    output logic                   rsp_valid,
    output logic       [TAG_W-1:0] rsp_tag,
    output logic                   rsp_hit,
    output port_mask_t             rsp_dest,
    output logic                   rsp_static,
    output logic                   rsp_aged
);

  // STAGES
  logic  read;
  rows_t read_rows;
  logic  compare;
  mac_t  compare_mac;
  vid_t  compare_vid;

  kt_fdb_stages u_stages (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .op_valid     (op_valid),
      .op           (op),
      .read         (read),
      .read_rows    (read_rows),
      .compare      (compare),
      .compare_mac  (compare_mac),
      .compare_vid  (compare_vid),
      .way_entries  (compare_entries),
      .way_ages     (compare_ages),
      .way_match    (compare_way_match),
      .cam_entries  (cam_entries),
      .cam_ages     (cam_ages),
      .cam_stale    (cam_stale),
      .compare_valid(compare_valid),
      .compare_op   (compare_op),
      .rsp_valid    (rsp_valid),
      .rsp_tag      (rsp_tag),
      .rsp_hit      (rsp_hit),
      .rsp_dest     (rsp_dest),
      .rsp_static   (rsp_static),
      .rsp_aged     (rsp_aged)
  );

  // WAYS
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    kt_fdb_way u_way (
        .core_clk   (core_clk),
        .read       (read),
        .read_row   (read_rows[way]),
        .entry_write(entry_write.write[way]),
        .entry_row  (entry_write.rows[way]),
        .entry      (entry_write.entry),
        .age_write  (age_write.write[way]),
        .age_row    (age_write.rows[way]),
        .age        (age_write.age),
        .compare    (compare),
        .compare_mac(compare_mac),
        .compare_vid(compare_vid),
        .found_entry(compare_entries[way]),
        .found_age  (compare_ages[way]),
        .found_match(compare_way_match[way])
    );
  end

endmodule

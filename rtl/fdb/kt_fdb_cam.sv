// Overflow CAM of the forwarding database, written by the engine's decisions.
module kt_fdb_cam
  import kt_pkg::*;
  import kt_fdb_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // WRITE FROM THE DECISION
    input cam_write_t cam_write,

    // COMPARE, STAGE 3
    input  mac_t                 compare_mac,
    input  vid_t                 compare_vid,
    output logic [CAM_DEPTH-1:0] compare_match,

    // CONTENTS
    output entry_t [CAM_DEPTH-1:0] entries,
    output logic   [CAM_DEPTH-1:0] ages,
    output logic   [CAM_DEPTH-1:0] stale     // key changed at the last edge
);

  // STORAGE
  logic   [CAM_DEPTH-1:0] valid;
  entry_t [CAM_DEPTH-1:0] data;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      valid <= '0;
    end else if (cam_write.entry_write) begin
      valid[cam_write.index] <= cam_write.entry.valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (cam_write.entry_write) begin
      data[cam_write.index] <= cam_write.entry;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      ages <= '0;
    end else if (cam_write.age_write) begin
      ages[cam_write.index] <= cam_write.age;
    end
  end

  always_comb begin
    for (int index = 0; index < CAM_DEPTH; index++) begin
      entries[index]       = data[index];
      entries[index].valid = valid[index];
    end
  end

  // STALE SLOT
  // The match is taken a cycle before the decision, so a slot whose key changed at the
  // last edge is masked, for the decision and for lookups in the pipeline.
  logic stale_next;

  assign stale_next = cam_write.entry_write && cam_write.key_changed;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      stale <= '0;
    end else if (stale_next || stale != '0) begin
      stale <= stale_next ? CAM_DEPTH'(1) << cam_write.index : '0;
    end
  end

  // COMPARE
  always_comb begin
    for (int index = 0; index < CAM_DEPTH; index++) begin
      compare_match[index] = valid[index] && data[index].mac == compare_mac &&
                             data[index].vid == compare_vid;
    end
  end

endmodule

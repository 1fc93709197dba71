// Forwarding database of four hashed ways and an overflow CAM, keyed by MAC and VID.
module kt_fdb
  import kt_pkg::*;
  import kt_fdb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 6
) (
    input logic            core_clk,
    input logic            core_rst_n,
          kt_fdb_if.server lookup,
          kt_reg_if.unit   regs
);

  // LEARN QUEUE
  logic              learn_head_valid;
  mac_t              learn_head_mac;
  vid_t              learn_head_vid;
  logic [PORT_W-1:0] learn_head_port;
  logic              learn_next_valid;
  mac_t              learn_next_mac;
  vid_t              learn_next_vid;
  logic [PORT_W-1:0] learn_next_port;
  logic              learn_pop;
  logic              learn_drop;

  kt_fdb_learn_queue u_learn_queue (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .push      (lookup.learn_valid),
      .push_mac  (lookup.learn_mac),
      .push_vid  (lookup.learn_vid),
      .push_port (lookup.learn_port),
      .drop      (learn_drop),
      .head_valid(learn_head_valid),
      .head_mac  (learn_head_mac),
      .head_vid  (learn_head_vid),
      .head_port (learn_head_port),
      .next_valid(learn_next_valid),
      .next_mac  (learn_next_mac),
      .next_vid  (learn_next_vid),
      .next_port (learn_next_port),
      .pop       (learn_pop)
  );

  // REQUEST MUX
  // Forwarding lookups always win the table read port.
  logic ready;
  logic engine_valid;
  op_t  engine_op;
  op_t  lookup_op;
  logic op_valid;
  op_t  op;

  always_comb begin
    lookup_op       = '0;
    lookup_op.kind  = OP_LOOKUP;
    lookup_op.tag   = lookup.req_tag;
    lookup_op.mac   = lookup.req_mac;
    lookup_op.vid   = lookup.req_vid;
    lookup_op.ready = ready;
    lookup_op.rows  = key_rows(lookup.req_mac, lookup.req_vid);
  end

  assign op_valid = lookup.req_valid || engine_valid;
  assign op       = lookup.req_valid ? lookup_op : engine_op;

  // PIPELINE
  entry_write_t                 entry_write;
  age_write_t                   age_write;
  logic                         writes_pending;
  logic         [CAM_DEPTH-1:0] cam_stale;
  logic                         compare_valid;
  op_t                          compare_op;
  entry_t       [ NUM_WAYS-1:0] compare_entries;
  logic         [ NUM_WAYS-1:0] compare_ages;
  logic         [ NUM_WAYS-1:0] compare_way_match;
  entry_t       [CAM_DEPTH-1:0] cam_entries;
  logic         [CAM_DEPTH-1:0] cam_ages;

  kt_fdb_pipe u_pipe (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .op_valid         (op_valid),
      .op               (op),
      .entry_write      (entry_write),
      .age_write        (age_write),
      .cam_entries      (cam_entries),
      .cam_ages         (cam_ages),
      .cam_stale        (cam_stale),
      .compare_valid    (compare_valid),
      .compare_op       (compare_op),
      .compare_entries  (compare_entries),
      .compare_ages     (compare_ages),
      .compare_way_match(compare_way_match),
      .rsp_valid        (lookup.rsp_valid),
      .rsp_tag          (lookup.rsp_tag),
      .rsp_hit          (lookup.rsp_hit),
      .rsp_dest         (lookup.rsp_dest),
      .rsp_static       (lookup.rsp_static),
      .rsp_aged         (lookup.rsp_aged)
  );

  // WRITE ENGINE
  logic                      host_valid;
  op_t                       host_op;
  logic                      host_load;
  logic                      decision_valid;
  result_e                   decision_code;
  logic     [LOCATION_W-1:0] decision_location;
  row_t                      decision_row;
  entry_t                    decision_entry;
  logic                      decision_age;
  logic                      cmd_start;
  command_e                  cmd_code;
  logic     [LOCATION_W-1:0] cmd_location;
  row_t                      cmd_row;
  logic     [    PORT_W-1:0] cmd_port;
  entry_t                    staged;
  logic                      busy;
  logic                      done;
  logic                      finished;
  result_e                   result_code;
  logic     [LOCATION_W-1:0] result_location;
  row_t                      result_row;
  entry_t                    result_entry;
  logic                      result_age;
  logic                      age_enable;
  logic     [          31:0] age_tick;
  logic                      age_tick_load;
  logic                      count_learned;
  logic                      count_moved;
  logic                      count_table_full;
  logic     [           2:0] count_aged;
  logic     [       CAM_W:0] cam_used;

  kt_fdb_engine u_engine (
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .learn_head_valid (learn_head_valid),
      .learn_head_mac   (learn_head_mac),
      .learn_head_vid   (learn_head_vid),
      .learn_head_port  (learn_head_port),
      .learn_next_valid (learn_next_valid),
      .learn_next_mac   (learn_next_mac),
      .learn_next_vid   (learn_next_vid),
      .learn_next_port  (learn_next_port),
      .learn_pop        (learn_pop),
      .host_valid       (host_valid),
      .host_op          (host_op),
      .host_load        (host_load),
      .decision_valid   (decision_valid),
      .decision_code    (decision_code),
      .decision_location(decision_location),
      .decision_row     (decision_row),
      .decision_entry   (decision_entry),
      .decision_age     (decision_age),
      .age_enable       (age_enable),
      .age_tick         (age_tick),
      .age_tick_load    (age_tick_load),
      .lookup_busy      (lookup.req_valid),
      .engine_valid     (engine_valid),
      .engine_op        (engine_op),
      .compare_valid    (compare_valid),
      .compare_op       (compare_op),
      .compare_entries  (compare_entries),
      .compare_ages     (compare_ages),
      .compare_way_match(compare_way_match),
      .cam_entries      (cam_entries),
      .cam_ages         (cam_ages),
      .cam_stale        (cam_stale),
      .entry_write      (entry_write),
      .age_write        (age_write),
      .writes_pending   (writes_pending),
      .ready            (ready),
      .count_learned    (count_learned),
      .count_moved      (count_moved),
      .count_table_full (count_table_full),
      .count_aged       (count_aged),
      .cam_used         (cam_used)
  );

  // HOST COMMANDS
  kt_fdb_host #(
      .NUM_PORTS(NUM_PORTS)
  ) u_host (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .ready           (ready),
      .cmd_start       (cmd_start),
      .cmd_code        (cmd_code),
      .cmd_location    (cmd_location),
      .cmd_row         (cmd_row),
      .cmd_port        (cmd_port),
      .staged          (staged),
      .host_valid      (host_valid),
      .host_op         (host_op),
      .host_load       (host_load),
      .decided         (decision_valid),
      .decided_code    (decision_code),
      .decided_location(decision_location),
      .decided_row     (decision_row),
      .decided_entry   (decision_entry),
      .decided_age     (decision_age),
      .writes_pending  (writes_pending),
      .busy            (busy),
      .done            (done),
      .finished        (finished),
      .result_code     (result_code),
      .result_location (result_location),
      .result_row      (result_row),
      .result_entry    (result_entry),
      .result_age      (result_age)
  );

  // REGISTERS
  kt_fdb_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_regs (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .regs            (regs),
      .age_enable      (age_enable),
      .age_tick        (age_tick),
      .age_tick_load   (age_tick_load),
      .cmd_start       (cmd_start),
      .cmd_code        (cmd_code),
      .cmd_location    (cmd_location),
      .cmd_row         (cmd_row),
      .cmd_port        (cmd_port),
      .staged          (staged),
      .busy            (busy),
      .done            (done),
      .finished        (finished),
      .result_code     (result_code),
      .result_location (result_location),
      .result_row      (result_row),
      .result_entry    (result_entry),
      .result_age      (result_age),
      .count_learned   (count_learned),
      .count_moved     (count_moved),
      .count_aged      (count_aged),
      .count_learn_drop(learn_drop),
      .count_table_full(count_table_full),
      .cam_used        (cam_used)
  );

endmodule

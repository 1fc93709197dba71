// Assertions on the lookup timing, the learn queue and the write engine of the forwarding database.
module kt_fdb_chk
  import kt_pkg::*;
  import kt_fdb_pkg::*;
(
    input logic                                 core_clk,
    input logic                                 core_rst_n,
    input logic                                 req_valid,
    input logic         [            TAG_W-1:0] req_tag,
    input logic                                 rsp_valid,
    input logic         [            TAG_W-1:0] rsp_tag,
    input logic                                 rsp_hit,
    input logic                                 rsp_static,
    input logic                                 rsp_aged,
    input logic                                 ready,
    input logic         [$clog2(LEARN_DEPTH):0] learn_fill,
    input logic                                 learn_pop,
    input logic                                 learn_head_valid,
    input logic                                 engine_valid,
    input logic                                 lookup_busy,
    input logic                                 host_valid,
    input logic                                 host_load,
    input logic         [    FLIGHT_STAGES-1:0] flight_writer,
    input rows_t        [    FLIGHT_STAGES-1:0] flight_rows,
    input logic         [    FLIGHT_STAGES-1:0] pipe_valid,
    input op_e          [    FLIGHT_STAGES-1:0] pipe_kinds,
    input rows_t        [    FLIGHT_STAGES-1:0] pipe_rows,
    input logic                                 engine_read,
    input logic                                 view_valid,
    // The checker looks at a few fields of the operation and write buses.
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                                  view_op,
    input entry_t       [         NUM_WAYS-1:0] view_entries,
    input logic         [         NUM_WAYS-1:0] view_way_match,
    input logic         [        CAM_DEPTH-1:0] view_cam_match,
    input entry_write_t                         entry_write,
    input age_write_t                           age_write,
    input logic                                 read_active,
    input logic         [$clog2(WRITE_DEPTH):0] write_fill,
    input logic         [         NUM_WAYS-1:0] entry_next_write,
    input cam_write_t                           cam_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input entry_t       [        CAM_DEPTH-1:0] cam_entries,
    input logic         [              CAM_W:0] cam_used,
    input logic                                 busy,
    input logic                                 done,
    input result_e                              result_code,
    input logic         [       LOCATION_W-1:0] result_location,
    input row_t                                 result_row
);

  default clocking cb @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  // LOOKUP TIMING
  assert property (req_valid |-> ##FDB_LOOKUP_LATENCY rsp_valid && rsp_tag == $past(
      req_tag, FDB_LOOKUP_LATENCY
  ))
  else $error("lookup result missing or with the wrong tag");

  assert property (rsp_valid |-> $past(req_valid, FDB_LOOKUP_LATENCY))
  else $error("lookup result without a request");

  // Result fields are don't-care without rsp_valid and are not reset.
  assert property (rsp_valid && (rsp_static || rsp_aged) |-> rsp_hit)
  else $error("result flags without a hit");

  assert property (!ready |-> !rsp_hit || !rsp_valid)
  else $error("hit while the table is cleared");

  // LEARN QUEUE
  assert property (learn_fill <= ($clog2(LEARN_DEPTH) + 1)'(LEARN_DEPTH))
  else $error("learn queue overflow");

  assert property (learn_pop |-> learn_head_valid)
  else $error("learn queue popped while empty");

  assert property (host_load |-> host_valid)
  else $error("host operation popped while none is offered");

  // WRITE ENGINE
  assert property (write_fill <= ($clog2(WRITE_DEPTH) + 1)'(WRITE_DEPTH))
  else $error("entry write queue overflow");

  assert property (engine_valid && !lookup_busy |-> ready)
  else $error("engine operation before the clear finished");

  // The engine's copy of the writers in flight and of the table reads matches the pipeline
  // (stage 4 of an engine operation is held by the engine alone).
  for (genvar stage = 0; stage < FLIGHT_STAGES; stage++) begin : g_copy
    assert property (flight_writer[stage] == (pipe_valid[stage] && writes_table(pipe_kinds[stage])))
    else $error("engine's writer flag of stage %0d differs from the pipeline", stage + 1);

    assert property (flight_writer[stage] |-> flight_rows[stage] == pipe_rows[stage])
    else $error("engine's rows of stage %0d differ from the pipeline", stage + 1);
  end

  assert property (engine_read == read_active)
  else $error("engine's table read flag differs from the pipeline");

  // Two writers in flight never read the same slot.
  for (genvar first = 0; first < FLIGHT_STAGES; first++) begin : g_first
    for (genvar second = first + 1; second < FLIGHT_STAGES; second++) begin : g_second
      for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
        assert property (!(flight_writer[first] && flight_writer[second] &&
                           flight_rows[first][way] == flight_rows[second][way]))
        else $error("two writers in flight on way %0d row %h", way, flight_rows[first][way]);
      end
    end
  end

  // A key is found in one place at most.
  assert property (view_valid |-> $onehot0({view_way_match, view_cam_match}))
  else $error("key held twice");

  // Learning, aging and flushes never write a static entry.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_static
    assert property (view_valid && view_op.kind inside {OP_LEARN, OP_AGE, OP_FLUSH} &&
                     view_entries[way].valid && view_entries[way].is_static |=>
                     !age_write.write[way])
    else $error("static age bit written by learning or aging in way %0d", way);

    assert property (entry_write.write[way] && ready |-> !read_active)
    else $error("entry write and table read in one cycle on way %0d", way);
  end

  // An entry write of a static slot waits in the queue, so it is checked at the decision.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_static_entry
    assert property (view_valid && view_op.kind inside {OP_LEARN, OP_AGE, OP_FLUSH} &&
                     view_entries[way].valid && view_entries[way].is_static |->
                     !entry_next_write[way])
    else $error("static entry written by learning or aging in way %0d", way);
  end

  assert property (cam_write.entry_write && cam_entries[cam_write.index].valid &&
                   cam_entries[cam_write.index].is_static |->
                   view_op.kind inside {OP_COMMIT, OP_DELETE})
  else $error("static CAM entry written by learning or aging");

  function automatic int valid_count(input entry_t [CAM_DEPTH-1:0] entries);
    int count;
    count = 0;
    for (int index = 0; index < CAM_DEPTH; index++) begin
      count += int'(entries[index].valid);
    end
    return count;
  endfunction

  assert property (int'(cam_used) == valid_count(cam_entries))
  else $error("CAM use count differs from the valid entries");

  // HOST STATUS
  assert property (!(busy && done))
  else $error("DONE set while a command runs");

  assert property (!done |-> result_code == RESULT_NONE && result_location == '0 &&
                   result_row == '0)
  else $error("result visible before DONE");

endmodule

bind kt_fdb kt_fdb_chk u_fdb_chk (
    .core_clk(core_clk),
    .core_rst_n(core_rst_n),
    .req_valid(lookup.req_valid),
    .req_tag(lookup.req_tag),
    .rsp_valid(lookup.rsp_valid),
    .rsp_tag(lookup.rsp_tag),
    .rsp_hit(lookup.rsp_hit),
    .rsp_static(lookup.rsp_static),
    .rsp_aged(lookup.rsp_aged),
    .ready(ready),
    .learn_fill(u_learn_queue.fill),
    .learn_pop(learn_pop),
    .learn_head_valid(learn_head_valid),
    .engine_valid(engine_valid),
    .lookup_busy(lookup.req_valid),
    .host_valid(host_valid),
    .host_load(host_load),
    .flight_writer(u_engine.flight_writer),
    .flight_rows(u_engine.flight_rows),
    .pipe_valid({
      u_engine.view_valid,
      u_pipe.u_stages.p3_valid,
      u_pipe.u_stages.p2_valid,
      u_pipe.u_stages.p1_valid
    }),
    .pipe_kinds({
      u_engine.op.kind,
      u_pipe.u_stages.p3_op.kind,
      u_pipe.u_stages.p2_op.kind,
      u_pipe.u_stages.p1_op.kind
    }),
    .pipe_rows({
      u_engine.op.rows,
      u_pipe.u_stages.p3_op.rows,
      u_pipe.u_stages.p2_op.rows,
      u_pipe.u_stages.p1_op.rows
    }),
    .engine_read(u_engine.read_q),
    .view_valid(u_engine.view_valid),
    .view_op(u_engine.op),
    .view_entries(u_engine.view_entries),
    .view_way_match(u_engine.view_way_match),
    .view_cam_match(u_engine.cam_match),
    .entry_write(entry_write),
    .age_write(age_write),
    .read_active(u_pipe.u_stages.p1_valid),
    .write_fill(u_engine.write_fill),
    .entry_next_write(u_engine.entry_next.write),
    .cam_write(u_engine.cam_write),
    .cam_entries(cam_entries),
    .cam_used(cam_used),
    .busy(busy),
    .done(done),
    .result_code(result_code),
    .result_location(result_location),
    .result_row(result_row)
);

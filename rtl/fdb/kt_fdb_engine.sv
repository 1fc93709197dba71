// Single write engine of the forwarding database for learning, aging, host commands and the clear.
module kt_fdb_engine
  import kt_pkg::*;
  import kt_fdb_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // LEARN QUEUE
    input  logic              learn_head_valid,
    input  mac_t              learn_head_mac,
    input  vid_t              learn_head_vid,
    input  logic [PORT_W-1:0] learn_head_port,
    input  logic              learn_next_valid,  // a second request waits behind the head
    input  mac_t              learn_next_mac,
    input  vid_t              learn_next_vid,
    input  logic [PORT_W-1:0] learn_next_port,
    output logic              learn_pop,

    // HOST COMMANDS
    input  logic                     host_valid,
    input  op_t                      host_op,
    output logic                     host_load,
    output logic                     decision_valid,
    output result_e                  decision_code,
    output logic    [LOCATION_W-1:0] decision_location,
    output row_t                     decision_row,
    output entry_t                   decision_entry,
    output logic                     decision_age,

    // AGING
    input logic        age_enable,
    input logic [31:0] age_tick,
    input logic        age_tick_load, // the tick was written

    // PIPELINE
    input  logic                         lookup_busy,
    output logic                         engine_valid,
    output op_t                          engine_op,
    input  logic                         compare_valid,      // stage 3 of the pipeline
    input  op_t                          compare_op,
    input  entry_t       [ NUM_WAYS-1:0] compare_entries,
    input  logic         [ NUM_WAYS-1:0] compare_ages,
    input  logic         [ NUM_WAYS-1:0] compare_way_match,
    output entry_t       [CAM_DEPTH-1:0] cam_entries,
    output logic         [CAM_DEPTH-1:0] cam_ages,
    output logic         [CAM_DEPTH-1:0] cam_stale,          // key changed at the last edge
    output entry_write_t                 entry_write,
    output age_write_t                   age_write,
    output logic                         writes_pending,
    output logic                         ready,

    // COUNTS
    output logic           count_learned,
    output logic           count_moved,
    output logic           count_table_full,
    output logic [    2:0] count_aged,
    output logic [CAM_W:0] cam_used
);

  // TABLE CLEAR AFTER RESET
  // The RAMs power up with random contents, so every row is written empty
  // before the first lookup may hit.
  logic [ROW_W:0] clear_row;

  assign ready = clear_row[ROW_W];

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      clear_row <= '0;
    end else if (!ready) begin
      clear_row <= clear_row + 1'b1;
    end
  end

  // AGING TICK
  logic [31:0] tick_count;
  logic        tick_expired;
  logic        age_pending;
  row_t        age_row;
  logic        age_load;

  assign tick_expired = tick_count[31:1] == '0;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      tick_count <= '0;
    end else if (age_tick_load || (ready && age_enable)) begin
      tick_count <= (tick_expired || age_tick_load) ? age_tick : tick_count - 1'b1;
    end
  end

  // A tick that comes while the last step still waits is lost, so a table
  // kept busy by lookups only ages more slowly.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      age_pending <= 1'b0;
    end else if ((ready && age_enable && tick_expired) || age_load) begin
      age_pending <= ready && age_enable && tick_expired;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      age_row <= '0;
    end else if (age_load) begin
      age_row <= age_row + 1'b1;
    end
  end

  // CANDIDATE OPERATION
  logic e_valid;
  op_t e_op;
  logic e_free;
  logic e_load;
  logic conflict;
  logic host_turn;
  logic host_more;
  logic learn_more;
  logic both_waiting;
  logic others_waiting;
  logic age_turn;
  logic age_yield;
  op_t load_op;
  op_t host_next;
  logic host_take;
  logic learn_take;
  mac_t learn_mac;
  vid_t learn_vid;
  logic [PORT_W-1:0] learn_port;
  logic issue;
  logic [FLIGHT_STAGES-1:0] flight_writer;
  rows_t [FLIGHT_STAGES-1:0] flight_rows;
  logic read_q;  // the way RAMs are read this cycle

  always_comb begin
    conflict = 1'b0;
    for (int stage = 0; stage < FLIGHT_STAGES; stage++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (flight_writer[stage] && flight_rows[stage][way] == e_op.rows[way]) begin
          conflict = 1'b1;
        end
      end
    end
  end

  // Writers wait for an operation on any of their slots to pass the decide stage,
  // so every decision works on the current contents of its slots.
  assign engine_valid = e_valid && !writes_pending && !(writes_table(e_op.kind) && conflict);
  assign engine_op = e_op;
  assign issue = engine_valid && !lookup_busy;
  assign e_free = !e_valid || issue;

  // The pops are registered, so a request taken last cycle is still offered in this
  // one, and the engine takes the one behind it (see REQUESTS BEHIND A POP).
  assign host_more = host_valid && (!host_load || (host_op.kind == OP_FLUSH && !host_op.last));
  assign learn_more = learn_pop ? learn_next_valid : learn_head_valid;

  // An aging step yields to a waiting command or learn right after another aging step,
  // so a tick of every cycle cannot starve them.
  assign both_waiting = host_more && learn_more;
  assign others_waiting = host_more || learn_more;
  assign age_turn = age_pending && !(age_yield && others_waiting);
  assign age_load = e_free && ready && age_turn;
  assign host_take = e_free && ready && !age_turn && host_more && (!learn_more || host_turn);
  assign learn_take = e_free && ready && !age_turn && learn_more && !host_take;
  assign e_load = age_load || host_take || learn_take;

  always_comb begin
    load_op = host_next;
    if (age_load) begin
      load_op       = '0;
      load_op.kind  = OP_AGE;
      load_op.ready = 1'b1;
      load_op.rows  = {NUM_WAYS{age_row}};
    end else if (learn_take) begin
      load_op       = '0;
      load_op.kind  = OP_LEARN;
      load_op.mac   = learn_mac;
      load_op.vid   = learn_vid;
      load_op.dest  = port_mask_t'(1) << learn_port;
      load_op.ready = 1'b1;
      load_op.rows  = key_rows(learn_mac, learn_vid);
    end
  end

  // DECIDE
  // The operation's tag and ready flag are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                           op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          view_valid;
  entry_t       [  NUM_WAYS-1:0] view_entries;
  logic         [  NUM_WAYS-1:0] view_ages;
  logic         [  NUM_WAYS-1:0] view_way_match;
  logic         [ CAM_DEPTH-1:0] view_cam_match;
  logic         [ CAM_DEPTH-1:0] compare_cam_match;
  logic                          decide;
  logic         [ CAM_DEPTH-1:0] cam_match;
  cam_write_t                    cam_write;
  logic                          decided;
  result_e                       decided_code;
  logic         [LOCATION_W-1:0] decided_location;
  row_t                          decided_row;
  entry_t                        decided_entry;
  logic                          decided_age;
  logic                          way_hit;
  logic         [     WAY_W-1:0] hit_way;
  logic                          cam_hit;
  logic         [     CAM_W-1:0] cam_hit_index;
  entry_t                        cam_hit_entry;
  logic                          cam_hit_age;
  logic                          way_free_any;
  logic         [     WAY_W-1:0] way_free;
  logic                          cam_free_any;
  logic         [     CAM_W-1:0] cam_free;
  entry_t                        new_entry;
  entry_t                        hit_entry;
  logic                          hit_age;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                        sweep_cam;  // the key is not needed to age or flush
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          sweep_cam_valid;
  logic         [     CAM_W-1:0] sweep_index;
  entry_write_t                  entry_next;
  age_write_t                    age_next;
  logic                          learned_next;
  logic                          moved_next;
  logic                          full_next;
  logic         [           2:0] aged_next;

  assign decide    = view_valid;
  assign cam_match = view_cam_match & ~cam_stale;

  always_comb begin
    way_hit      = |view_way_match;
    hit_way      = '0;
    way_free_any = 1'b0;
    way_free     = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (view_way_match[way]) begin
        hit_way = WAY_W'(way);
      end
      if (!view_entries[way].valid) begin
        way_free_any = 1'b1;
        way_free     = WAY_W'(way);
      end
    end

    // The CAM match is one-hot (kt_fdb_chk), so the hit is an OR of the matching slot's
    // number and contents. A priority select here is too slow for the CAM write.
    cam_hit       = |cam_match;
    cam_hit_index = '0;
    cam_hit_entry = '0;
    cam_hit_age   = 1'b0;
    cam_free_any  = 1'b0;
    cam_free      = '0;
    for (int index = CAM_DEPTH - 1; index >= 0; index--) begin
      if (cam_match[index]) begin
        cam_hit_index = cam_hit_index | CAM_W'(index);
        cam_hit_entry = cam_hit_entry | cam_entries[index];
        cam_hit_age   = cam_hit_age | cam_ages[index];
      end
      if (!cam_entries[index].valid) begin
        cam_free_any = 1'b1;
        cam_free     = CAM_W'(index);
      end
    end
  end

  assign new_entry = '{
          valid: 1'b1,
          is_static: op.is_static,
          vid: op.vid,
          mac: op.mac,
          dest: op.dest
      };
  assign hit_entry = way_hit ? view_entries[hit_way] : cam_hit_entry;
  assign hit_age = way_hit ? view_ages[hit_way] : cam_hit_age;
  assign sweep_index = op.rows[0][CAM_W-1:0];
  assign sweep_cam_valid = op.rows[0] < row_t'(CAM_DEPTH);
  assign sweep_cam = cam_entries[sweep_index];

  always_comb begin
    entry_next       = '0;
    age_next         = '0;
    cam_write        = '0;
    learned_next     = 1'b0;
    moved_next       = 1'b0;
    full_next        = 1'b0;
    aged_next        = '0;
    decided          = 1'b0;
    decided_code     = RESULT_NONE;
    decided_location = '0;
    decided_row      = '0;
    decided_entry    = '0;
    decided_age      = 1'b0;
    entry_next.rows  = op.rows;
    entry_next.entry = new_entry;
    age_next.rows    = op.rows;
    age_next.age     = 1'b1;
    cam_write.entry  = new_entry;
    cam_write.age    = 1'b1;

    if (decide) begin
      unique case (op.kind)
        OP_LEARN: begin
          if (way_hit || cam_hit) begin
            if (!hit_entry.is_static && (hit_entry.dest != op.dest || !hit_age)) begin
              moved_next = hit_entry.dest != op.dest;
              if (way_hit) begin
                entry_next.write[hit_way] = hit_entry.dest != op.dest;
                age_next.write[hit_way]   = 1'b1;
              end else begin
                cam_write.index       = cam_hit_index;
                cam_write.entry_write = hit_entry.dest != op.dest;
                cam_write.age_write   = 1'b1;
              end
            end
          end else if (way_free_any) begin
            entry_next.write[way_free] = 1'b1;
            age_next.write[way_free]   = 1'b1;
            learned_next               = 1'b1;
          end else if (cam_free_any) begin
            cam_write.index       = cam_free;
            cam_write.entry_write = 1'b1;
            cam_write.age_write   = 1'b1;
            cam_write.key_changed = 1'b1;
            learned_next          = 1'b1;
          end else begin
            full_next = 1'b1;
          end
        end

        OP_AGE, OP_FLUSH: begin
          entry_next.entry = '0;
          age_next.age     = 1'b0;
          for (int way = 0; way < NUM_WAYS; way++) begin
            if (view_entries[way].valid && !view_entries[way].is_static) begin
              if (op.kind == OP_FLUSH) begin
                entry_next.write[way] = op.flush_all || |(view_entries[way].dest & op.dest);
              end else if (view_ages[way]) begin
                age_next.write[way] = 1'b1;
              end else begin
                entry_next.write[way] = 1'b1;
              end
            end
          end
          cam_write.index = sweep_index;
          cam_write.entry = '0;
          cam_write.age   = 1'b0;
          if (sweep_cam_valid && sweep_cam.valid && !sweep_cam.is_static) begin
            if (op.kind == OP_FLUSH) begin
              cam_write.entry_write = op.flush_all || |(sweep_cam.dest & op.dest);
            end else if (cam_ages[sweep_index]) begin
              cam_write.age_write = 1'b1;
            end else begin
              cam_write.entry_write = 1'b1;
            end
          end
          cam_write.key_changed = cam_write.entry_write;
          if (op.kind == OP_AGE) begin
            aged_next = 3'($countones(entry_next.write)) + 3'(cam_write.entry_write);
          end
          decided = op.kind == OP_FLUSH && op.last;
          decided_code = RESULT_FLUSHED;
        end

        OP_COMMIT: begin
          decided = 1'b1;
          decided_entry  = new_entry;
          decided_age    = 1'b1;
          decided_code   = (way_hit || cam_hit) ? RESULT_REPLACED : RESULT_INSERTED;
          if (way_hit) begin
            entry_next.write[hit_way] = 1'b1;
            age_next.write[hit_way]   = 1'b1;
            decided_location          = LOCATION_W'(hit_way);
            decided_row               = op.rows[hit_way];
          end else if (cam_hit) begin
            cam_write.index       = cam_hit_index;
            cam_write.entry_write = 1'b1;
            cam_write.age_write   = 1'b1;
            decided_location      = LOCATION_CAM;
            decided_row           = row_t'(cam_hit_index);
          end else if (way_free_any) begin
            entry_next.write[way_free] = 1'b1;
            age_next.write[way_free]   = 1'b1;
            decided_location           = LOCATION_W'(way_free);
            decided_row                = op.rows[way_free];
          end else if (cam_free_any) begin
            cam_write.index       = cam_free;
            cam_write.entry_write = 1'b1;
            cam_write.age_write   = 1'b1;
            cam_write.key_changed = 1'b1;
            decided_location      = LOCATION_CAM;
            decided_row           = row_t'(cam_free);
          end else begin
            decided_code  = RESULT_FULL;
            decided_entry = '0;
            decided_age   = 1'b0;
          end
        end

        OP_DELETE, OP_FIND: begin
          decided = 1'b1;
          decided_entry  = hit_entry;
          decided_age    = hit_age;
          if (way_hit) begin
            decided_location = LOCATION_W'(hit_way);
            decided_row      = op.rows[hit_way];
          end else begin
            decided_location = LOCATION_CAM;
            decided_row      = row_t'(cam_hit_index);
          end
          if (!way_hit && !cam_hit) begin
            decided_code     = RESULT_NOT_FOUND;
            decided_location = '0;
            decided_row      = '0;
            decided_entry    = '0;
            decided_age      = 1'b0;
          end else if (op.kind == OP_FIND) begin
            decided_code = RESULT_FOUND;
          end else begin
            decided_code              = RESULT_DELETED;
            entry_next.entry          = '0;
            entry_next.write[hit_way] = way_hit;
            cam_write.index           = cam_hit_index;
            cam_write.entry           = '0;
            cam_write.entry_write     = !way_hit;
            cam_write.key_changed     = !way_hit;
          end
        end

        OP_READ: begin
          decided          = 1'b1;
          decided_code     = RESULT_READ;
          decided_location = op.location;
          if (op.location == LOCATION_CAM) begin
            decided_row   = op.rows[0];
            decided_entry = cam_entries[sweep_index];
            decided_age   = cam_ages[sweep_index];
          end else begin
            decided_row   = op.rows[op.location[WAY_W-1:0]];
            decided_entry = view_entries[op.location[WAY_W-1:0]];
            decided_age   = view_ages[op.location[WAY_W-1:0]];
          end
        end

        default: begin
        end
      endcase
    end
  end

  // AGE WRITES
  // Age bits have their own write port and are written the cycle after the decision.
  age_write_t age_q;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      age_q.write <= '0;
    end else if (decide || age_q.write != '0) begin
      age_q.write <= age_next.write;
    end
  end

  always_ff @(posedge core_clk) begin
    if (decide) begin
      age_q.rows <= age_next.rows;
      age_q.age  <= age_next.age;
    end
  end

  always_comb begin
    age_write = age_q;
    if (!ready) begin
      age_write.write = '1;
      age_write.rows  = {NUM_WAYS{clear_row[ROW_W-1:0]}};
      age_write.age   = 1'b0;
    end
  end

  // ENTRY WRITES
  // The way RAMs have one port, so an entry write waits for a cycle without a table
  // read. No operation starts while one waits, which bounds the queue to the
  // operations in flight.
  localparam int unsigned WRITE_POINTER_W = $clog2(WRITE_DEPTH);

  entry_write_t                       write_slots   [WRITE_DEPTH];
  logic         [WRITE_POINTER_W-1:0] write_head;
  logic         [WRITE_POINTER_W-1:0] write_tail;
  logic         [  WRITE_POINTER_W:0] write_fill;
  logic                               write_push;
  logic                               write_pop;

  // The decision is registered before it enters the queue, to keep the decide stage
  // off the queue pointers.
  entry_write_t                       entry_q;
  logic                               entry_q_valid;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      entry_q_valid <= 1'b0;
    end else if (decide || entry_q_valid) begin
      entry_q_valid <= decide && entry_next.write != '0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (decide) begin
      entry_q <= entry_next;
    end
  end

  assign write_push     = entry_q_valid;
  assign write_pop      = ready && write_fill != '0 && !read_q;
  assign writes_pending = write_fill != '0 || entry_q_valid;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      write_tail <= '0;
    end else if (write_push) begin
      write_tail <= write_tail + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      write_head <= '0;
    end else if (write_pop) begin
      write_head <= write_head + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      write_fill <= '0;
    end else if (write_push != write_pop) begin
      write_fill <= write_push ? write_fill + 1'b1 : write_fill - 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (write_push) begin
      write_slots[write_tail] <= entry_q;
    end
  end

  always_comb begin
    entry_write       = write_slots[write_head];
    entry_write.write = write_pop ? write_slots[write_head].write : '0;
    if (!ready) begin
      entry_write.write = '1;
      entry_write.rows  = {NUM_WAYS{clear_row[ROW_W-1:0]}};
      entry_write.entry = '0;
    end
  end

  // REQUESTS BEHIND A POP
  // The next row of a flush, or the learn queue's second entry.
  always_comb begin
    host_next = host_op;
    if (host_load) begin
      host_next.rows = {NUM_WAYS{host_op.rows[0] + 1'b1}};
      host_next.last = host_op.rows[0] == row_t'(NUM_ROWS - 2);
    end
  end

  assign learn_mac  = learn_pop ? learn_next_mac : learn_head_mac;
  assign learn_vid  = learn_pop ? learn_next_vid : learn_head_vid;
  assign learn_port = learn_pop ? learn_next_port : learn_head_port;

  // CANDIDATE REGISTERS
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      host_load <= 1'b0;
      learn_pop <= 1'b0;
    end else if (e_load || host_load || learn_pop) begin
      host_load <= host_take;
      learn_pop <= learn_take;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      host_turn <= 1'b0;
    end else if ((host_take || learn_take) && both_waiting) begin
      host_turn <= !host_turn;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      age_yield <= 1'b0;
    end else if (e_load) begin
      age_yield <= age_load;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      e_valid <= 1'b0;
    end else if (e_free) begin
      e_valid <= e_load;
    end
  end

  always_ff @(posedge core_clk) begin
    if (e_load) begin
      e_op <= load_op;
    end
  end

  // OPERATIONS IN FLIGHT
  // A copy of the pipeline's writers and reads, so that starting an operation and
  // popping a request depend on no input of the engine.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      flight_writer <= '0;
    end else if (issue || flight_writer != '0) begin
      flight_writer <= {flight_writer[FLIGHT_STAGES-2:0], issue && writes_table(engine_op.kind)};
    end
  end

  always_ff @(posedge core_clk) begin
    if (issue) begin
      flight_rows[0] <= engine_op.rows;
    end
  end

  for (genvar stage = 1; stage < FLIGHT_STAGES; stage++) begin : g_flight
    always_ff @(posedge core_clk) begin
      if (flight_writer[stage-1]) begin
        flight_rows[stage] <= flight_rows[stage-1];
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      read_q <= 1'b0;
    end else if (lookup_busy || engine_valid || read_q) begin
      read_q <= lookup_busy || engine_valid;
    end
  end

  // STAGE 4 VIEW
  // The engine keeps its own copy of the pipeline's stage 4 and compares the CAM
  // itself, so that the decision starts from registers of the engine.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      view_valid <= 1'b0;
    end else if (compare_valid || view_valid) begin
      view_valid <= compare_valid && compare_op.kind != OP_LOOKUP;
    end
  end

  always_ff @(posedge core_clk) begin
    if (compare_valid && compare_op.kind != OP_LOOKUP) begin
      op             <= compare_op;
      view_entries   <= compare_entries;
      view_ages      <= compare_ages;
      view_way_match <= compare_way_match;
      view_cam_match <= compare_cam_match;
    end
  end

  // COUNTS
  logic cam_insert;
  logic cam_remove;

  assign cam_insert = cam_write.entry_write && cam_write.key_changed && cam_write.entry.valid;
  assign cam_remove = cam_write.entry_write && cam_write.key_changed && !cam_write.entry.valid;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      count_learned    <= 1'b0;
      count_moved      <= 1'b0;
      count_table_full <= 1'b0;
      count_aged       <= '0;
    end else if (decide || count_learned || count_moved || count_table_full || |count_aged) begin
      count_learned    <= learned_next;
      count_moved      <= moved_next;
      count_table_full <= full_next;
      count_aged       <= aged_next;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      cam_used <= '0;
    end else if (cam_insert || cam_remove) begin
      cam_used <= cam_insert ? cam_used + 1'b1 : cam_used - 1'b1;
    end
  end

  // CAM
  // Written at the end of the decision cycle, so the next decision sees the write.
  kt_fdb_cam u_cam (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .cam_write    (cam_write),
      .compare_mac  (compare_op.mac),
      .compare_vid  (compare_op.vid),
      .compare_match(compare_cam_match),
      .entries      (cam_entries),
      .ages         (cam_ages),
      .stale        (cam_stale)
  );

  // DECISION FOR THE HOST
  // Registered, so the decide stage does not run on into the host sequencer.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      decision_valid <= 1'b0;
    end else if (decided || decision_valid) begin
      decision_valid <= decided;
    end
  end

  always_ff @(posedge core_clk) begin
    if (decided) begin
      decision_code     <= decided_code;
      decision_location <= decided_location;
      decision_row      <= decided_row;
      decision_entry    <= decided_entry;
      decision_age      <= decided_age;
    end
  end

endmodule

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
    output logic              learn_pop,

    // HOST COMMANDS
    input  logic                     host_valid,
    input  op_t                      host_op,
    output logic                     host_load,
    output logic                     decided,
    output result_e                  decided_code,
    output logic    [LOCATION_W-1:0] decided_location,
    output row_t                     decided_row,
    output entry_t                   decided_entry,
    output logic                     decided_age,

    // AGING
    input logic        age_enable,
    input logic [31:0] age_tick,
    input logic        age_tick_load, // the tick was written

    // PIPELINE
    input  logic                             lookup_busy,
    output logic                             engine_valid,
    output op_t                              engine_op,
    input  logic         [FLIGHT_STAGES-1:0] flight_writer,
    input  rows_t        [FLIGHT_STAGES-1:0] flight_rows,
    input  logic                             view_valid,
    input  op_t                              view_op,
    input  entry_t       [     NUM_WAYS-1:0] view_entries,
    input  logic         [     NUM_WAYS-1:0] view_ages,
    input  logic         [     NUM_WAYS-1:0] view_way_match,
    input  logic         [    CAM_DEPTH-1:0] view_cam_match,
    input  entry_t       [    CAM_DEPTH-1:0] cam_entries,
    input  logic         [    CAM_DEPTH-1:0] cam_ages,
    input  logic                             read_active,     // the way RAMs are read this cycle
    output entry_write_t                     entry_write,
    output age_write_t                       age_write,
    output logic                             writes_pending,
    output cam_write_t                       cam_write,
    output logic                             ready,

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
  op_t  e_op;
  logic e_free;
  logic e_load;
  logic conflict;
  logic host_turn;
  logic both_waiting;
  logic others_waiting;
  logic age_turn;
  logic age_yield;
  op_t  load_op;
  logic learn_load;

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
  assign e_free = !e_valid || (engine_valid && !lookup_busy);

  // An aging step yields to a waiting command or learn right after another aging step,
  // so a tick of every cycle cannot starve them.
  assign both_waiting = host_valid && learn_head_valid;
  assign others_waiting = host_valid || learn_head_valid;
  assign age_turn = age_pending && !(age_yield && others_waiting);
  assign age_load = e_free && ready && age_turn;
  assign host_load = e_free && ready && !age_turn && host_valid && (!learn_head_valid || host_turn);
  assign learn_load = e_free && ready && !age_turn && learn_head_valid && !host_load;
  assign learn_pop = learn_load;
  assign e_load = age_load || host_load || learn_load;

  always_comb begin
    load_op = host_op;
    if (age_load) begin
      load_op       = '0;
      load_op.kind  = OP_AGE;
      load_op.ready = 1'b1;
      load_op.rows  = {NUM_WAYS{age_row}};
    end else if (learn_load) begin
      load_op       = '0;
      load_op.kind  = OP_LEARN;
      load_op.mac   = learn_head_mac;
      load_op.vid   = learn_head_vid;
      load_op.dest  = port_mask_t'(1) << learn_head_port;
      load_op.ready = 1'b1;
      load_op.rows  = key_rows(learn_head_mac, learn_head_vid);
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      host_turn <= 1'b0;
    end else if ((host_load || learn_load) && both_waiting) begin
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

  // DECIDE
  // Lookups carry the tag and the ready flag, which the engine does not need.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                      op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     decide;
  logic                     way_hit;
  logic         [WAY_W-1:0] hit_way;
  logic                     cam_hit;
  logic         [CAM_W-1:0] cam_hit_index;
  entry_t                   cam_hit_entry;
  logic                     cam_hit_age;
  logic                     way_free_any;
  logic         [WAY_W-1:0] way_free;
  logic                     cam_free_any;
  logic         [CAM_W-1:0] cam_free;
  entry_t                   new_entry;
  entry_t                   hit_entry;
  logic                     hit_age;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                   sweep_cam;  // the key is not needed to age or flush
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     sweep_cam_valid;
  logic         [CAM_W-1:0] sweep_index;
  entry_write_t             entry_next;
  age_write_t               age_next;
  logic                     learned_next;
  logic                     moved_next;
  logic                     full_next;
  logic         [      2:0] aged_next;

  assign op     = view_op;
  assign decide = view_valid && view_op.kind != OP_LOOKUP;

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
    cam_hit       = |view_cam_match;
    cam_hit_index = '0;
    cam_hit_entry = '0;
    cam_hit_age   = 1'b0;
    cam_free_any  = 1'b0;
    cam_free      = '0;
    for (int index = CAM_DEPTH - 1; index >= 0; index--) begin
      if (view_cam_match[index]) begin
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
  assign write_pop      = ready && write_fill != '0 && !read_active;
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

endmodule

// Directed and random tests of the buffer manager testbench, included in its top.

// TESTS
task automatic test_random(int per_ctx);
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  for (int port = 0; port < MAX_PORTS; port++) modes[port] = NUM_CLASSES'($urandom());
  apply_marking(modes);
  random_traffic(per_ctx, 6, 30, 4, 4);
  finish_test();
endtask

// Reserve, pending full, truncation, thresholds, drop decision, receive error and drain,
// each with an outcome the model knows exactly.
task automatic test_drop_reasons();
  int id;
  logic [31:0] value;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 60;
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_idle_percent[ctx] = 0;

  // reserve: RESERVE above the buffer refuses every start
  reg_write(BM, BM_RESERVE, 32'h7FFF);
  cfg_apply();
  for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
    id = add_frame(ctx, 200, port_mask_t'(1) << ((ingress_port(ctx) + 1) % NUM_PORTS), 1, 10);
    frames[id].expect_refused = 1'b1;
    frames[id].refuse_reason = DROP_RESERVE;
  end
  wait_quiet();
  reg_read(BM, BM_RESERVE, value);
  if (value[14:0] != 15'h7FFF) fail($sformatf("RESERVE reads %h", value));
  reg_write(BM, BM_RESERVE, 24 * (2 * NUM_PORTS + 1));
  cfg_apply();

  // pending full: decisions held back, so the ninth and tenth starts find no slot
  for (int index = 0; index < 10; index++) begin
    id = add_frame(0, 64, port_mask_t'(1) << 2, 3, 4, 3000);
    if (index >= FRAME_SLOTS) begin
      frames[id].expect_refused = 1'b1;
      frames[id].refuse_reason  = DROP_PENDING;
    end
  end
  wait_quiet();

  // Pending full behind a held slot: a flagged frame keeps its slot until its verdict, 400
  // cycles after its end, so the eighth short frame after it finds that slot, which is next
  // in turn, still busy.
  id = add_stream_frame(0, 64, port_mask_t'(1) << 2, 3, 0, 2, 400, 1'b0);
  for (int index = 0; index < FRAME_SLOTS; index++) begin
    id = add_frame(0, 64, port_mask_t'(1) << 2, 3, 0, 2);
    if (index == FRAME_SLOTS - 1) begin
      frames[id].expect_refused = 1'b1;
      frames[id].refuse_reason  = DROP_PENDING;
    end
  end
  void'(add_frame(0, 64, port_mask_t'(1) << 2, 3, 500, 2));
  wait_quiet();

  // truncation: a 25th cell
  void'(add_frame(
      2, MAX_FRAME_CELLS * CELL_BYTES + 40, port_mask_t'(1) << 3, 2, 10, 2, RX_OVERSIZE
  ));
  void'(add_frame(2, 300, port_mask_t'(1) << 3, 2, 10, 2));
  wait_quiet();

  // drop decision, and receive errors with the decision before and after the end
  void'(add_frame(4, 100, '0, 0, 10, 2));
  void'(add_frame(4, 100, port_mask_t'(1) << 0, 0, 10, 40, RX_FCS));
  void'(add_frame(5, 100, port_mask_t'(1) << 0, 0, 10, 40, RX_ASSEMBLY));
  void'(add_frame(CPU_CTX, 100, port_mask_t'(1) << 1, 0, 10, 2, RX_CODE));
  wait_quiet();

  // port and class thresholds of zero
  reg_write(BM, BM_PORT_THRESHOLD + 4 * 1, 0);
  reg_write(BM, BM_CLASS_THRESHOLD + 'h20 * 2 + 4 * 5, 0);
  cfg_apply();
  port_threshold[1] = 0;
  class_threshold[2][5] = 0;
  void'(add_frame(0, 100, port_mask_t'(1) << 1, 4, 10, 2));
  void'(add_frame(0, 100, port_mask_t'('b110), 5, 10, 2));
  void'(add_frame(0, 100, port_mask_t'('b1110), 5, 10, 2));
  void'(add_frame(6, 100, port_mask_t'(1) << 2, 5, 10, 2));
  void'(add_frame(6, 100, port_mask_t'(1) << 2, 4, 10, 2));
  void'(add_frame(CPU_CTX, 100, port_mask_t'('b110), 5, 10, 2));
  wait_quiet();
  reg_write(BM, BM_PORT_THRESHOLD + 4 * 1, NUM_CELLS);
  reg_write(BM, BM_CLASS_THRESHOLD + 'h20 * 2 + 4 * 5, NUM_CELLS);
  cfg_apply();
  port_threshold[1] = NUM_CELLS;
  class_threshold[2][5] = NUM_CELLS;

  // down port at admission, and a drain of queued frames
  drain_case(3);

  // thresholds read back
  reg_read(BM, BM_PORT_THRESHOLD + 4 * 1, value);
  if (value != NUM_CELLS) fail($sformatf("PORT_THRESHOLD[1] reads %0d", value));
  finish_test();
endtask

// With the reserve at zero and every sink stalled, long frames at line rate fill the
// buffer, and frames in progress are truncated. Outcomes are left to timing and checked
// by accounting.
task automatic test_truncation_reserve();
  logic [31:0] value;
  longint truncated;
  reg_write(BM, BM_RESERVE, 0);
  cfg_apply();
  admit_exact = 1'b0;
  for (int ctx = 0; ctx < NUM_CTX; ctx += 2) ctx_line_rate[ctx] = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) sink_mode[stream] = SINK_STALL;
  for (int index = 0; index < (NUM_CELLS / MAX_FRAME_CELLS) / NUM_PORTS + 4; index++)
    for (int ctx = 0; ctx < NUM_CTX; ctx += 2) begin
      int id;
      id = add_frame(ctx, MAX_STORED_OCTETS, random_dest(ctx, 0, 0, 1'b0), 0, 0, 3);
      frames[id].loose = 1'b1;
    end
  wait_drivers();
  cycles(200);
  reg_read(BM, BM_FREE_CELLS, value);
  $display("free cells with every sink stalled: %0d", value);
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 50;
  end
  // a frame after the buffer drained goes through whole
  wait_quiet();
  reg_write(BM, BM_RESERVE, 24 * (2 * NUM_PORTS + 1));
  cfg_apply();
  for (int ctx = 0; ctx < NUM_CTX; ctx++)
    void'(add_frame(ctx, 1200, random_dest(ctx, 30, 0, 1'b1), 2, 0, 3));
  finish_test();
  truncated = 0;
  for (int port = 0; port <= NUM_PORTS; port++) truncated += drop_count[port][DROP_TRUNC];
  $display("truncated frames: %0d", truncated);
  if (truncated == 0) fail("no frame was truncated");
endtask

task automatic check_occupancy(int port);
  logic [31:0] value;
  reg_read(BM, BM_PORT_CELLS + 4 * port, value);
  if (value != port_cells(port))
    fail($sformatf("PORT_CELLS[%0d] is %0d, the model has %0d", port, value, port_cells(port)));
  for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
    reg_read(BM, BM_CLASS_CELLS + 'h20 * port + 4 * tclass, value);
    if (value != charged[port][tclass] - released[port][tclass])
      fail($sformatf(
           "CLASS_CELLS[%0d][%0d] is %0d, the model has %0d",
           port,
           tclass,
           value,
           charged[port][tclass] - released[port][tclass]
           ));
  end
endtask

// Thresholds between zero and the buffer size against a stalled port. Frames come far
// enough apart that the lag of the occupancy counts does not matter, and the model
// charges each admitted frame's cells and releases the cells its sink has read.
task automatic test_thresholds();
  int port;
  port = 4;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 60;
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_idle_percent[ctx] = 0;
  sink_mode[2*port]   = SINK_STALL;
  sink_mode[2*port+1] = SINK_STALL;
  reg_write(BM, BM_PORT_THRESHOLD + 4 * port, 20);
  reg_write(BM, BM_CLASS_THRESHOLD + 'h20 * port + 4 * 3, 8);
  cfg_apply();
  port_threshold[port] = 20;
  class_threshold[port][3] = 8;

  // port threshold with 5-cell frames of class 2, one context so that no decision comes
  // while another frame to the port is still being written
  for (int index = 0; index < 7; index++)
    void'(add_frame(0, 300, port_mask_t'(1) << port, 2, 150, 2));
  wait_drivers();
  cycles(200);
  check_occupancy(port);

  // class threshold with 3-cell frames of class 3 to this port and port 5
  reg_write(BM, BM_PORT_THRESHOLD + 4 * port, NUM_CELLS);
  cfg_apply();
  port_threshold[port] = NUM_CELLS;
  for (int index = 0; index < 4; index++)
    void'(add_frame(0, 150, port_mask_t'((1 << port) | (1 << 5)), 3, 150, 2));
  void'(add_frame(0, 300, port_mask_t'(1) << port, 2, 150, 2));
  wait_drivers();
  cycles(200);
  check_occupancy(port);
  sink_mode[2*port]   = SINK_RANDOM;
  sink_mode[2*port+1] = SINK_RANDOM;
  finish_test();
endtask

// A start that comes before the end of the frame on its context breaks the frame
// interface rules. The writer counts the open frame as a receive error and frees its cells,
// and the new frame goes on with its own decision. The checker's assertion on such a start
// is switched off here and only here, and start_inside_frame_flagged shows that it fires.
task automatic test_start_inside_frame();
  int lengths[3] = '{16, 160, 1000};
  int delays [3] = '{2, 40, 400};
  int id;
  $assertoff(0, u_bm.g_writer[6].u_writer.u_kt_bm_writer_chk.a_start_outside_frame);
  for (int stream = 0; stream < NUM_CTX; stream++) sink_percent[stream] = 70;
  for (int round = 0; round < 18; round++) begin
    port_mask_t dest;
    dest = (round % 2 == 0) ? port_mask_t'(1) << 0 : '0;
    id = add_frame(6, lengths[round%3], dest, 0, 10, delays[(round/3)%3], RX_CODE);
    frames[id].no_eof = 1'b1;
    void'(add_frame(6, 100, port_mask_t'(1) << 1, 1, 10, 2));
    wait_quiet();
    check_buffer_empty();
  end
  finish_test();
  $asserton(0, u_bm.g_writer[6].u_writer.u_kt_bm_writer_chk.a_start_outside_frame);
endtask

// The same input with every assertion on: the run must stop on a_start_outside_frame of
// the writer of context 6. The make rule checks the stop, so reaching the end is a failure.
task automatic test_start_inside_frame_flagged();
  int id;
  void'(add_frame(6, 100, port_mask_t'(1) << 1, 1, 10, 2));
  wait_quiet();
  check_buffer_empty();
  if (errors != 0) return;
  id = add_frame(6, 160, port_mask_t'(1) << 0, 0, 10, 40, RX_CODE);
  frames[id].no_eof = 1'b1;
  id = add_frame(6, 100, port_mask_t'(1) << 1, 1, 10, 2);
  while (!frames[id].started) @(posedge core_clk);
  $display("[%0d] start inside an open frame on context 6", cycle);
  cycles(50);
  fail("a_start_outside_frame did not stop the run");
endtask

// Port stalled with three 10-cell frames queued, then link down: the first is cut and
// aborted at the sink, the next two are drained from their first cell.
task automatic drain_case(int port);
  int stream;
  int aborts [2];
  int queued [3];
  stream = 2 * port;
  allow_abort = 1'b1;
  sink_mode[stream] = SINK_STALL;
  for (int index = 0; index < 3; index++)
    queued[index] = add_frame(0, 600, port_mask_t'(1) << port, 0, 5, 2);
  wait_drivers();
  cycles(300);
  aborts[0] = sink_aborts[stream];
  aborts[1] = sink_aborts[stream+1];
  port_up[port] <= 1'b0;
  cycles(50);
  void'(add_frame(2, 100, port_mask_t'(1) << port, 0, 5, 2));  // refused, port down
  wait_drivers();
  cycles(300);
  sink_mode[stream] = SINK_RANDOM;
  cycles(300);
  for (int kind = 0; kind < 2; kind++)
    if (sink_aborts[stream+kind] != aborts[kind] + 1)
      fail($sformatf(
           "stream %0d: %0d abort beats at link down, expected 1",
           stream + kind,
           sink_aborts[stream+kind] - aborts[kind]
           ));
  if (!frames[queued[0]].aborted[port])
    fail($sformatf("frame cut by the link drop not aborted at port %0d", port));
  for (int index = 1; index < 3; index++) begin
    frame_c frame;
    frame = frames[queued[index]];
    if (frame.seen_first[port]) fail($sformatf("queued frame %0d reached the down port", frame.id));
    frame.admitted[port] = 1'b0;  // drained
  end
  expect_drain[port] += 2;
  port_up[port] <= 1'b1;
  cycles(20);
  void'(add_frame(2, 700, port_mask_t'(1) << port, 0, 5, 2));
  wait_quiet();
endtask

task automatic wait_drivers();
  while (!drivers_idle()) @(posedge core_clk);
endtask

// Frames into one queue from several contexts with random offsets behind a lead frame,
// so that appends meet dequeues of a queue holding one or two frames.
task automatic test_same_cycle();
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 100;
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_idle_percent[ctx] = 0;
  for (int round = 0; round < 400; round++) begin
    if (round % 4 != 0)
      void'(add_frame(4, 64 * (1 + $urandom_range(9)), port_mask_t'(1) << 1, 0, 0, 1));
    void'(add_frame(0, 60, port_mask_t'(1) << 1, 0, $urandom_range(30), 1));
    void'(add_frame(2, 60 + 8 * $urandom_range(3), port_mask_t'(1) << 1, 0, $urandom_range(40), 1));
    if (round % 2 == 0) void'(add_frame(6, 60, port_mask_t'(1) << 1, 0, $urandom_range(60), 1));
    wait_drivers();
    cycles(120 + $urandom_range(7));
  end
  finish_test();
  if (cover_append_deq_depth1 == 0) fail("no append met a dequeue of a one-frame queue");
  if (cover_append_deq_depth2 == 0) fail("no append met a dequeue of a two-frame queue");
endtask

// A frame that ends before its header, with a late drop decision, and a frame refused
// at its start. The frames after them must carry their own decisions.
task automatic test_short_and_refused();
  int id;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 70;
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_idle_percent[ctx] = 10;
  for (int round = 0; round < 20; round++) begin
    int ctx;
    ctx = round % NUM_CTX;
    id = add_frame(ctx, 10, '0, 0, 5, 30, RX_CODE);  // decision after the end
    frames[id].reason = RSN_DROP_SHORT;
    id = add_frame(ctx, 16, '0, 0, 5, 30, RX_RUNT);
    frames[id].reason = RSN_DROP_SHORT;
    frames[id].zero_tail = 1'b1;
    void'(add_frame(ctx, 200, port_mask_t'(1) << ((ingress_port(ctx) + 1) % NUM_PORTS), 6, 5, 3));
    void'(add_frame(ctx, 90, port_mask_t'(1) << ((ingress_port(ctx) + 2) % NUM_PORTS), 2, 5, 100));
    wait_quiet();

    // refused at start for the reserve while two frames wait for late decisions
    void'(add_frame(ctx, 64, port_mask_t'(1) << ((ingress_port(ctx) + 3) % NUM_PORTS), 1, 3, 600));
    id = add_frame(ctx, 64, port_mask_t'(1) << ((ingress_port(ctx) + 4) % NUM_PORTS), 7, 3, 600);
    while (frames[id].eof_cycle < 0) @(posedge core_clk);
    reg_write(BM, BM_RESERVE, 32'h7FFF);
    cfg_apply();
    id = add_frame(ctx, 64, port_mask_t'(1) << ((ingress_port(ctx) + 5) % NUM_PORTS), 4, 3, 600);
    frames[id].expect_refused = 1'b1;
    frames[id].refuse_reason = DROP_RESERVE;
    while (frames[id].eof_cycle < 0) @(posedge core_clk);
    reg_write(BM, BM_RESERVE, 24 * (2 * NUM_PORTS + 1));
    cfg_apply();
    void'(add_frame(ctx, 300, port_mask_t'(1) << ((ingress_port(ctx) + 1) % NUM_PORTS), 3, 900, 5));
    void'(add_frame(ctx, 100, ALL_PORTS & ~(port_mask_t'(1) << ingress_port(ctx)), 5, 5, 5));
    wait_quiet();
  end
  // refused for the reserve
  reg_write(BM, BM_RESERVE, 32'h7FFF);
  cfg_apply();
  id = add_frame(1, 128, port_mask_t'(1) << 2, 3, 5, 50);
  frames[id].expect_refused = 1'b1;
  frames[id].refuse_reason = DROP_RESERVE;
  wait_drivers();
  reg_write(BM, BM_RESERVE, 24 * (2 * NUM_PORTS + 1));
  cfg_apply();
  void'(add_frame(1, 128, port_mask_t'(1) << 3, 4, 5, 2));
  finish_test();
endtask

// Every frame 1,518 stored octets with a bad FCS at line rate on every context
task automatic test_error_storm(int per_ctx);
  logic [31:0] value;
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) sink_mode[stream] = SINK_LINE;
  for (int index = 0; index < per_ctx; index++)
    for (int ctx = 0; ctx < NUM_CTX; ctx += 2)
      void'(add_frame(
          ctx,
          MAX_STORED_OCTETS,
          random_dest(
              ctx, 50, 0, 1'b1
          ),
          $urandom_range(
              7
          ),
          0,
          1 + $urandom_range(
              150
          ),
          RX_FCS
      ));
  wait_drivers();
  reg_read(BM, BM_FREE_CELLS, value);
  $display("free cells at the end of the storm: %0d", value);
  // the buffer still takes good frames at once
  for (int ctx = 0; ctx < NUM_CTX; ctx++)
    void'(add_frame(ctx, 1000, random_dest(ctx, 50, 0, 1'b1), $urandom_range(7), 0, 5));
  finish_test();
endtask

// Line-rate 64-octet broadcast on every pMAC context with the class held to a threshold,
// and sparse express frames of a high class that must all pass quickly.
task automatic test_broadcast_storm(int per_ctx);
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  longint worst;
  int express_ids[$];
  longint refused;
  for (int port = 0; port < MAX_PORTS; port++) modes[port] = 8'h01;  // class 0 preemptable
  apply_marking(modes);
  for (int port = 0; port <= NUM_PORTS; port++)
    reg_write(BM, BM_CLASS_THRESHOLD + 'h20 * port, NUM_CELLS / 64);
  cfg_apply();
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) sink_mode[stream] = SINK_LINE;
  admit_exact = 1'b0;

  for (int index = 0; index < per_ctx; index++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      int id;
      id = add_frame(
          2 * port + 1,
          60,
          ALL_PORTS & ~(port_mask_t'(1) << port) & ~(port_mask_t'(1) << NUM_PORTS),
          0,
          0,
          2 + $urandom_range(
              8)
      );
      frames[id].loose = 1'b1;
      if (index % 16 == 5) begin
        id = add_frame(2 * port, 128, port_mask_t'(1) << ((port + 1 + index) % NUM_PORTS), 7, 0, 3);
        express_ids.push_back(id);
      end
    end
  end
  finish_test();

  // every express frame delivered, within a bound from its end
  worst = 0;
  foreach (express_ids[index]) begin
    frame_c frame;
    frame = frames[express_ids[index]];
    for (int dest = 0; dest < NUM_PORTS; dest++)
    if (frame.dest[dest] && frame.first_cell_cycle[dest] - frame.eof_cycle > worst)
      worst = frame.first_cell_cycle[dest] - frame.eof_cycle;
  end
  refused = 0;
  for (int port = 0; port < NUM_PORTS; port++)
    refused += drop_count[port][DROP_PENDING] + drop_count[port][DROP_RESERVE] +
          drop_count[port][DROP_ADMIT];
  $display("express frames: %0d, worst end to first cell %0d cycles; broadcast drops %0d",
           express_ids.size(), worst, refused);
  for (int port = 0; port < NUM_PORTS; port++)
    $display(
        "port %0d drops: reserve %0d, pending %0d, admission %0d",
        port,
        drop_count[port][DROP_RESERVE],
        drop_count[port][DROP_PENDING],
        drop_count[port][DROP_ADMIT]
    );
  if (worst > 200) fail($sformatf("an express frame waited %0d cycles", worst));
  if (refused == 0) fail("the storm refused nothing");
endtask

// 69-octet frames at line rate, each port to the next, sinks at line rate
task automatic test_line_rate_69(int per_ctx);
  int behind;
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  for (int port = 0; port < MAX_PORTS; port++) modes[port] = 8'h02;  // class 1 preemptable
  apply_marking(modes);
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) sink_mode[stream] = SINK_LINE;
  for (int index = 0; index < per_ctx; index++)
    for (int port = 0; port < NUM_PORTS; port++)
      void'(add_frame(
          2 * port + (port % 2),
          65,
          port_mask_t'(1) << ((port + 1) % NUM_PORTS),
          (port % 2) ? 1 : 6,
          0,
          2 + $urandom_range(
              10)
      ));
  wait_drivers();
  behind = outstanding();
  $display("frames not yet delivered when the last one ended: %0d", behind);
  for (int port = 0; port < NUM_PORTS; port++) begin
    longint first;
    longint last;
    int count;
    first = -1;
    last  = 0;
    count = 0;
    foreach (frames[index]) begin
      frame_c frame;
      frame = frames[index];
      if (frame.seen_first[port]) begin
        count++;
        if (first < 0 || frame.first_cell_cycle[port] < first) first = frame.first_cell_cycle[port];
        if (frame.first_cell_cycle[port] > last) last = frame.first_cell_cycle[port];
      end
    end
    $display("port %0d: %0d frames out from cycle %0d to %0d, %0d cycles each", port, count, first,
             last, count > 1 ? (last - first) / (count - 1) : 0);
  end
  if (behind > 3 * NUM_PORTS) fail($sformatf("egress fell %0d frames behind", behind));
  finish_test();
endtask

// Multicast frame read by one port that goes down before the others read it
task automatic test_multicast_link_down();
  port_mask_t group;
  allow_abort = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 80;
  end
  group = port_mask_t'((1 << 1) | (1 << 3) | (1 << 5));
  for (int round = 0; round < 6; round++) begin
    int aborts[2];
    int shared[2];
    int after;
    sink_mode[2] = SINK_STALL;
    sink_mode[6] = SINK_STALL;
    sink_mode[10] = (round % 2) ? SINK_STALL : SINK_LINE;
    shared[0] = add_frame(0, 1400, group, 0, 5, 3);
    shared[1] = add_frame(0, 900, group, 0, 5, 3);
    wait_drivers();
    cycles(100 + 40 * round);
    aborts[0] = sink_aborts[10];
    aborts[1] = sink_aborts[11];
    port_up[5] <= 1'b0;
    cycles(60);
    void'(add_frame(0, 500, group, 0, 5, 3));  // port 5 refused at admission
    wait_drivers();
    cycles(200);
    sink_mode[2]  = SINK_RANDOM;
    sink_mode[6]  = SINK_RANDOM;
    sink_mode[10] = SINK_RANDOM;
    cycles(400);
    for (int kind = 0; kind < 2; kind++)
    if (sink_aborts[10+kind] != aborts[kind] + 1)
      fail($sformatf(
           "round %0d: %0d abort beats on stream %0d",
           round,
           sink_aborts[10+kind] - aborts[kind],
           10 + kind
           ));
    if (round % 2 == 1 && !frames[shared[0]].aborted[5])
      fail($sformatf("round %0d: the stalled copy at port 5 was not cut by the link drop", round));
    // a copy for port 5 that has not reached its sink by now was drained from its first cell
    for (int index = 0; index < 2; index++) begin
      frame_c frame;
      frame = frames[shared[index]];
      if (!frame.seen_first[5]) begin
        frame.admitted[5] = 1'b0;
        expect_drain[5]++;
      end
    end
    port_up[5] <= 1'b1;
    cycles(30);
    after = add_frame(2, 1200, port_mask_t'(1) << 5, 0, 5, 3);
    wait_quiet();
    if (!frames[after].delivered[5]) fail("frame after link return lost");
  end
  finish_test();
endtask

// Marking changes under traffic, order checked per queue
task automatic test_marking_change();
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  check_marking = 1'b0;
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_idle_percent[ctx] = 0;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 15 + $urandom_range(30);
  end
  for (int index = 0; index < 120; index++)
    for (int ctx = 0; ctx < 4; ctx++)
      void'(add_frame(
          ctx,
          60 + $urandom_range(
              600
          ),
          port_mask_t'(1) << (2 + ctx % 2),
          $urandom_range(
              3
          ),
          10 + $urandom_range(
              60
          ),
          2
      ));
  for (int change = 0; change < 40; change++) begin
    cycles(150 + $urandom_range(300));
    for (int port = 0; port < MAX_PORTS; port++) modes[port] = NUM_CLASSES'($urandom());
    apply_marking(modes);
  end
  finish_test();
endtask

// An earlier pMAC frame of a class leaves before a later express frame of that class
task automatic test_pmac_express_order();
  int early[$];
  int late [$];
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_idle_percent[ctx] = 0;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 100;
  end
  for (int round = 0; round < 40; round++) begin
    // express broadcast from the other ports keeps the engine busy
    for (int port = 2; port < NUM_PORTS; port++)
    for (int index = 0; index < 3; index++)
    void'(add_frame(2 * port, 60, ALL_PORTS & ~(port_mask_t'(1) << port), 3, 0, 2));
    early.push_back(add_frame(1, 60 + 8 * (round % 5), port_mask_t'(1) << 1, 0, 20 + round % 7, 2));
    late.push_back(add_frame(0, 60, port_mask_t'(1) << 1, 0, 35 + round % 7 + 8 * (round % 5), 2));
    wait_quiet();
  end
  foreach (early[index]) begin
    if (frames[early[index]].first_cell_cycle[1] >= frames[late[index]].first_cell_cycle[1])
      fail($sformatf(
           "round %0d: pMAC frame ended at %0d left after express frame ended at %0d",
           index,
           frames[early[index]].eof_cycle,
           frames[late[index]].eof_cycle
           ));
  end
  finish_test();
endtask

// Strict priority among the non-empty queues of a stream's kind, and HOLD
task automatic test_priority_hold();
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  logic [31:0] value;
  int first_round;
  for (int port = 0; port < MAX_PORTS; port++) modes[port] = 8'b0101_0101;
  apply_marking(modes);
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_idle_percent[ctx] = 0;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 100;
  end
  for (int round = 0; round < 3; round++) begin
    int port;
    port = 1 + round;
    sink_mode[2*port] = SINK_STALL;
    sink_mode[2*port+1] = SINK_STALL;
    first_round = deliveries.size();
    for (int index = 0; index < 3; index++)
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++)
    void'(add_frame(0, 640, port_mask_t'(1) << port, tclass, 4, 2));
    wait_drivers();
    cycles(500);
    sink_mode[2*port]   = SINK_RANDOM;
    sink_mode[2*port+1] = SINK_RANDOM;
    wait_quiet();
    // per stream: after the frame taken before the others were queued, classes fall
    for (int kind = 0; kind < 2; kind++) begin
      int seen;
      int previous;
      seen = 0;
      previous = NUM_CLASSES;
      for (int index = first_round; index < deliveries.size(); index++) begin
        frame_c frame;
        frame = frames[deliveries[index]];
        if (!frame.dest[port] || int'(marking[port][frame.tclass]) != kind) continue;
        seen++;
        if (seen <= 1) continue;
        if (frame.tclass > previous)
          fail($sformatf(
               "port %0d stream kind %0d: class %0d after class %0d",
               port,
               kind,
               frame.tclass,
               previous
               ));
        previous = frame.tclass;
      end
      if (seen != 3 * NUM_CLASSES / 2)
        fail($sformatf("port %0d stream kind %0d: %0d frames seen", port, kind, seen));
    end
  end

  // HOLD from MM_CTL, one port at a time
  for (int port = 0; port < NUM_PORTS; port++) begin
    reg_write(SCHED, SCHED_MM_CTL + 4 * port, 1);
    cycles(2);
    for (int other = 0; other < NUM_PORTS; other++)
    if (hold[other] !== (other == port))
      fail($sformatf("HOLD of port %0d is %b with MM_CTL of port %0d set", other, hold[other], port
           ));
    reg_read(SCHED, SCHED_MM_CTL + 4 * port, value);
    if (value != 1) fail($sformatf("MM_CTL[%0d] reads %h", port, value));
    reg_write(SCHED, SCHED_MM_CTL + 4 * port, 0);
    cycles(2);
    if (hold[port] !== 1'b0) fail($sformatf("HOLD of port %0d stays set", port));
  end
  // frames still flow while HOLD is set
  reg_write(SCHED, SCHED_MM_CTL, 1);
  void'(add_frame(2, 300, port_mask_t'(1) << 0, 0, 4, 2));
  void'(add_frame(2, 300, port_mask_t'(1) << 0, 1, 4, 2));
  wait_quiet();
  reg_write(SCHED, SCHED_MM_CTL, 0);
  reg_read(SCHED, SCHED_LINK_STATUS, value);
  if (value[NUM_PORTS-1:0] != port_up) fail($sformatf("LINK_STATUS reads %h", value));
  finish_test();
endtask

// Core reset in mid-traffic, a register read in the first cycle after it and a frame
// start in the first cycle after init_done
task automatic test_reset();
  logic [31:0] value;
  int id;
  random_traffic(20, 5, 30, 4, 1);
  cycles(3000);
  drivers_on = 1'b0;
  in_reset   = 1'b1;
  core_rst_n <= 1'b0;
  drivers_clear();
  sinks_clear();
  cycles(10);
  reset_model();
  for (int stream = 0; stream < NUM_CTX; stream++) sink_mode[stream] = SINK_RANDOM;

  // first cycle out of reset: register reads of both units
  @(posedge core_clk);
  core_rst_n <= 1'b1;
  in_reset   = 1'b0;
  drivers_on = 1'b1;
  reg_req[BM] <= 1'b1;
  reg_we[BM] <= 1'b0;
  reg_addr[BM] <= REG_OFFSET_W'(BM_FREE_DESC);
  reg_req[SCHED] <= 1'b1;
  reg_we[SCHED] <= 1'b0;
  reg_addr[SCHED] <= REG_OFFSET_W'(SCHED_MM_CTL);
  @(posedge core_clk);
  reg_req[BM] <= 1'b0;
  reg_req[SCHED] <= 1'b0;
  begin
    bit answered[2];
    answered[BM] = 1'b0;
    answered[SCHED] = 1'b0;
    for (int waited = 0; waited < 100 && !(answered[BM] && answered[SCHED]); waited++) begin
      for (int unit = 0; unit < 2; unit++) begin
        if (reg_ack[unit] && !answered[unit]) begin
          answered[unit] = 1'b1;
          if (reg_err[unit]) fail($sformatf("unit %0d answered an error after reset", unit));
          else if (unit == BM && reg_rdata[unit][14:0] != 15'(NUM_DESC))
            fail($sformatf("FREE_DESC reads %0d after reset", reg_rdata[unit]));
          else if (unit == SCHED && reg_rdata[unit] != 0)
            fail($sformatf("MM_CTL reads %h after reset", reg_rdata[unit]));
        end
      end
      @(posedge core_clk);
    end
    for (int unit = 0; unit < 2; unit++)
    if (!answered[unit]) fail($sformatf("unit %0d did not answer a read after reset", unit));
  end
  reg_read(BM, BM_STATUS, value);
  if (value[0] !== 1'b0 && NUM_CELLS > 64) fail("INIT_DONE set right after reset");

  // first cycle after init_done: a frame start, driven by the context driver
  id = add_frame(0, 500, port_mask_t'(1) << 1, 2, 0, 2);
  drivers_on = 1'b0;
  while (!init_done) @(posedge core_clk);
  drivers_on = 1'b1;
  cycles(5);
  if (frames[id].sof_cycle < 0) fail("frame not started after init_done");
  random_traffic(20, 5, 30, 4, 4);
  finish_test();
endtask

// Soak: long random run, outside the CI share
task automatic test_soak();
  for (int block = 0; block < 50; block++) random_traffic(100, 6, 30, 4, 3);
  wait_drivers();
  finish_test();
endtask

// Express broadcast at line rate from every port but port 0 keeps the enqueue engine
// busy, so the pMAC pending FIFO of port 0 fills and its later starts are refused as
// pending full. Outcomes are left to timing, the refusals must be counted under reason 2.
task automatic test_pending_fifo_full(int per_ctx);
  longint other;
  int pmac_ids[$];
  int delivered;
  admit_exact = 1'b0;
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) sink_mode[stream] = SINK_LINE;
  for (int index = 0; index < per_ctx; index++) begin
    for (int port = 1; port < NUM_PORTS; port++) begin
      int id;
      id = add_frame(2 * port, 60, ALL_PORTS & ~(port_mask_t'(1) << port), 0, 0, 3);
      frames[id].loose = 1'b1;
    end
    if (index < per_ctx / 2) begin
      int id;
      id = add_frame(1, 60, port_mask_t'(1) << 1, 1, (index == 0) ? 200 : 0, 3);
      frames[id].loose = 1'b1;
      pmac_ids.push_back(id);
    end
  end
  finish_test();

  delivered = 0;
  foreach (pmac_ids[index]) if (frames[pmac_ids[index]].delivered[1]) delivered++;
  other = 0;
  for (int reason = 0; reason < DROP_DRAIN; reason++)
    if (reason != DROP_PENDING && reason != DROP_ADMIT) other += drop_count[0][reason];
  $display("pMAC frames of port 0: %0d offered, %0d delivered, %0d refused as pending full",
           pmac_ids.size(), delivered, drop_count[0][DROP_PENDING]);
  if (drop_count[0][DROP_PENDING] == 0) fail("no pMAC start of port 0 refused as pending full");
  if (other != 0) fail($sformatf("%0d drops of port 0 under another reason", other));
  if (delivered == 0) fail("no pMAC frame of port 0 delivered");
endtask

// COMMIT AT START
// Counts of the sinks' decisions, and a check that every refused frame came again and
// was delivered whole.
task automatic report_refusals(bit expect_refusals);
  int starts;
  int refusals;
  int whole;
  int multicast;
  int in_flight;
  int gave_back;
  int resent;
  starts = 0;
  refusals = 0;
  whole = 0;
  multicast = 0;
  in_flight = 0;
  gave_back = 0;
  resent = 0;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    starts += sink_starts[stream];
    refusals += sink_refusals[stream];
    whole += sink_refused_whole[stream];
    multicast += sink_refused_multicast[stream];
    in_flight += sink_refused_cells[stream];
    gave_back += sink_link_giveback[stream];
  end
  foreach (frames[index]) begin
    frame_c frame;
    frame = frames[index];
    if (frame.ctx < 0 || frame.loose) continue;
    for (int port = 0; port <= NUM_PORTS; port++) begin
      if (frame.refusals[port] == 0) continue;
      if (frame.resent[port]) resent++;
      if (frame.admitted[port] && !frame.delivered[port] && !frame.aborted[port])
        fail($sformatf("frame %0d refused at port %0d and not delivered", frame.id, port));
    end
  end
  $display(
      "sinks: %0d starts, %0d refusals (%0d with every cell held, %0d multicast, %0d cells in flight after a refusal), %0d given back at a link drop, %0d refused copies sent again",
      starts, refusals, whole, multicast, in_flight, gave_back, resent);
  if (expect_refusals) begin
    if (refusals == 0 || whole == 0 || multicast == 0 || in_flight == 0)
      fail("some kind of refusal never happened");
    if (resent == 0) fail("no refused frame came again");
  end
  check_refusal_counters();
endtask

// TX_REFUSE of every port against the refusals its sinks gave, and SLVERR past its end
task automatic check_refusal_counters();
  for (int port = 0; port < NUM_PORTS; port++) begin
    longint expected[REFUSE_KINDS];
    expected[1] = longint'(sink_refusals[2*port]);
    expected[2] = longint'(sink_refusals[2*port+1]);
    expected[0] = expected[1] + expected[2];
    for (int kind = 0; kind < REFUSE_KINDS; kind++) begin
      longint value;
      counter_read(BM_TX_REFUSE + 'h40 * port + 8 * kind, value);
      if (value != expected[kind])
        fail($sformatf("TX_REFUSE[%0d][%0d] is %0d, expected %0d", port, kind, value,
                       expected[kind]));
    end
  end
  reg_read_error(BM, BM_TX_REFUSE + 8 * REFUSE_KINDS);
  reg_read_error(BM, BM_TX_REFUSE + 'h40 * NUM_PORTS);
  if (NUM_PORTS < MAX_PORTS) reg_read_error(BM, BM_TX_REFUSE + 'h40 * MAX_PORTS + 4);
endtask

// Random traffic with a share of frames refused at the sinks, unicast and multicast
task automatic test_refuse_random(int per_ctx);
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  for (int port = 0; port < MAX_PORTS; port++) modes[port] = NUM_CLASSES'($urandom());
  apply_marking(modes);
  sink_refuse_percent = 25;
  sink_start_delay = 12;
  random_traffic(per_ctx, 4, 40, 2, 4);
  finish_test();
  report_refusals(1'b1);
endtask

// Refusals while ports go down: tentative frames are given back at the link drop and
// drained with the rest of the port's queues, refused frames of the other ports come again
task automatic test_refuse_link_down(int rounds);
  allow_abort = 1'b1;
  sink_refuse_percent = 30;
  sink_start_delay = 10;
  for (int round = 0; round < rounds; round++) begin
    int port;
    logic [31:0] value;
    bit busy;
    port = round % NUM_PORTS;
    for (int stream = 0; stream < NUM_CTX; stream++) begin
      sink_mode[stream] = SINK_RANDOM;
      sink_percent[stream] = 30 + $urandom_range(70);
    end
    // Frames are spaced as in random, because the fetches that refusals repeat take read
    // slots from the cell writes, and closer frames are truncated.
    for (int index = 0; index < 6; index++)
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        int len;
        len = random_len();
        void'(add_frame(ctx, len, random_dest(ctx, 40, 0, 1'b1), $urandom_range(NUM_CLASSES - 1),
                        40 + 4 * ((len + 7) / 8) + $urandom_range(60), 3));
      end
    wait_drivers();
    cycles(20 + $urandom_range(200));
    port_up[port] <= 1'b0;
    // wait until the down port's queues are empty
    busy = 1'b1;
    for (int waited = 0; busy && waited < 200; waited++) begin
      cycles(50);
      busy = 1'b0;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        reg_read(SCHED, SCHED_QUEUE_STATUS + 4 * (NUM_CLASSES * port + tclass), value);
        if (value[0]) busy = 1'b1;
      end
    end
    if (busy) fail($sformatf("round %0d: queues of down port %0d never drained", round, port));
    cycles(200);
    foreach (frames[index]) begin
      frame_c frame;
      frame = frames[index];
      if (frame.ctx < 0 || frame.loose || !frame.admitted[port]) continue;
      if (!frame.seen_first[port] && !frame.delivered[port]) begin
        frame.admitted[port] = 1'b0;
        expect_drain[port]++;
      end
    end
    port_up[port] <= 1'b1;
    cycles(30);
    wait_quiet();
  end
  finish_test();
  report_refusals(1'b0);
endtask

// Loop from a frame's start to the next frame's first two cells at the sink, with one
// queue of each stream backlogged and the sink starting at once
task automatic test_start_loop(int per_stream);
  sink_start_delay = 0;
  sink_refuse_percent = 0;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_LINE;
    loop_worst[stream] = 0;
  end
  for (int len_index = 0; len_index < 2; len_index++) begin
    int len;
    len = (len_index == 0) ? 64 : 128;
    // fill the queue of port 1 class 5 while its link is down, then let it go
    port_up[1] <= 1'b0;
    cycles(20);
    port_up[1] <= 1'b1;
    cycles(5);
    sink_mode[2] = SINK_STALL;
    for (int index = 0; index < per_stream; index++)
      void'(add_frame(0, len, port_mask_t'(1) << 1, 5, 0, 2));
    wait_drivers();
    cycles(50);
    loop_backlog[2] = 1'b1;
    loop_worst[2] = 0;
    loop_prev_start[2] = -1;
    sink_mode[2] = SINK_LINE;
    wait_quiet();
    loop_backlog[2] = 1'b0;
    $display("start loop with %0d-octet frames: worst %0d cycles", len, loop_worst[2]);
    if (loop_worst[2] == 0) fail("start loop not measured");
    if (loop_worst[2] >= 24)
      fail($sformatf("start loop of %0d cycles with %0d-octet frames, limit 24", loop_worst[2],
                     len));
  end
  finish_test();
endtask

// A multicast pMAC frame starts while the express streams of every other port drain their
// queues after a link drop, so that express reads are requested in every cycle. The
// frame's count-only reads and the data reads behind them must reach the line-rate sink
// before the wire needs them.
task automatic test_urgent_multicast(int frames_per_port);
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  port_mask_t down;
  int victim;
  int victim_stream;
  int starts;
  for (int port = 0; port < MAX_PORTS; port++) modes[port] = 8'h7F;
  apply_marking(modes);
  sink_start_delay = 0;
  sink_refuse_percent = 0;
  allow_abort = 1'b1;
  victim = (NUM_PORTS > 2) ? 2 : 1;
  victim_stream = 2 * victim + 1;
  down = ALL_PORTS & ~(port_mask_t'(1) << victim) & ~(port_mask_t'(1) << NUM_PORTS);
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_STALL;
    sink_hold_start[stream] = (stream != CPU_CTX);
  end
  sink_mode[CPU_CTX] = SINK_RANDOM;
  sink_percent[CPU_CTX] = 100;

  // express and pMAC backlog for the ports that go down, then the multicast frames
  for (int index = 0; index < frames_per_port; index++)
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (!down[port]) continue;
    void'(add_frame(2 * victim, 1500, port_mask_t'(1) << port, 7, 0, 2));
    void'(add_frame(2 * victim, 1500, port_mask_t'(1) << port, 7, 0, 2));
    void'(add_frame(CPU_CTX, 1500, port_mask_t'(1) << port, 0, 0, 2));
  end
  for (int index = 0; index < frames_per_port; index++)
    void'(add_frame(2 * victim + 1, 600 + 64 * index,
                    (port_mask_t'(1) << victim) | (port_mask_t'(1) << NUM_PORTS), 0, 0, 2));
  wait_drivers();
  cycles(400);
  if (tentative_cells[victim_stream] < 2) fail("multicast frame not fetched before the drain");

  // drains request a read in every cycle, then the multicast frame starts on the wire
  for (int port = 0; port < NUM_PORTS; port++) if (down[port]) port_up[port] <= 1'b0;
  cycles(40);
  starts = sink_starts[victim_stream];
  sink_check_underrun = 1'b1;
  sink_next_ps[victim_stream] = cycle * CLOCK_PS;
  sink_mode[victim_stream] = SINK_LINE;
  sink_hold_start[victim_stream] = 1'b0;
  cycles(3000);

  // every frame for a port that went down was drained from its first cell
  foreach (frames[index]) begin
    frame_c frame;
    frame = frames[index];
    for (int port = 0; port < NUM_PORTS; port++)
    if (down[port] && frame.admitted[port] && !frame.seen_first[port]) begin
      frame.admitted[port] = 1'b0;
      expect_drain[port]++;
    end
  end
  for (int port = 0; port < NUM_PORTS; port++) port_up[port] <= 1'b1;
  finish_test();
  sink_check_underrun = 1'b0;
  $display("multicast frames started on stream %0d: %0d, underruns %0d",
           victim_stream, sink_starts[victim_stream] - starts, sink_underruns[victim_stream]);
  if (sink_starts[victim_stream] - starts != frames_per_port)
    fail($sformatf("%0d of %0d multicast frames started", sink_starts[victim_stream] - starts,
                   frames_per_port));
endtask

// LOAD CASES
// Every port receives one context at line rate and sends to the next port, whose sinks take
// cells at line rate and refuse half the frames (each up to three times), so refused frames
// are fetched again while the writers are busy. Nothing may be truncated or lost.
task automatic test_refuse_line_rate(int per_port);
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  int cells;
  for (int port = 0; port < MAX_PORTS; port++) modes[port] = 8'h55;
  apply_marking(modes);
  sink_refuse_percent = 50;
  sink_start_delay = 2;
  for (int stream = 0; stream < NUM_CTX; stream++) sink_mode[stream] = SINK_LINE;
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  cells = 0;
  for (int index = 0; index < per_port; index++)
    for (int port = 0; port < NUM_PORTS; port++) begin
      int len;
      int roll;
      roll = $urandom_range(99);
      if (roll < 30) len = 60 + $urandom_range(8);
      else if (roll < 60) len = 193 + $urandom_range(62);
      else len = 600 + $urandom_range(MAX_STORED_OCTETS - 600);
      cells += (len + CELL_BYTES - 1) / CELL_BYTES;
      // one context per port, so the port's wire carries one word each 6.4 ns
      void'(add_frame(2 * port + (port % 2), len, port_mask_t'(1) << ((port + 1) % NUM_PORTS),
                      $urandom_range(NUM_CLASSES - 1), 0, 2 + $urandom_range(40)));
    end
  finish_test();
  report_refusals(1'b0);
  $display("%0d cells written, truncations %0d", cells, drop_count_sum(DROP_TRUNC));
  if (drop_count_sum(DROP_TRUNC) != 0) fail("frames truncated under refusals at line rate");
endtask

function automatic longint drop_count_sum(int reason);
  longint total;
  total = 0;
  for (int port = 0; port <= NUM_PORTS; port++) total += drop_count[port][reason];
  return total;
endfunction

// Streams backlogged with 64-octet frames and their sinks starting in the same cycle, so
// their pops meet. The loop from a start to the next frame's cell must stay below the 24
// cycles of a 64-octet frame on the wire. The CPU stream has no wire, so its loop is only
// reported. With every_stream clear, one stream per port takes part (eMAC on even ports,
// pMAC on odd ones) and the CPU stream, because a transmit MAC Merge starts one frame at a
// time.
task automatic test_start_aligned(int per_stream, bit every_stream);
  logic [NUM_CLASSES-1:0] modes[MAX_PORTS];
  bit in_set[NUM_CTX];
  int members;
  int worst;
  int worst_stream;
  for (int port = 0; port < MAX_PORTS; port++) modes[port] = 8'h02;
  apply_marking(modes);
  sink_start_delay = 0;
  sink_refuse_percent = 0;
  members = 0;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    in_set[stream] = every_stream || (stream == CPU_CTX) ||
        (stream % 2 == stream_port(stream) % 2);
    if (in_set[stream]) members++;
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_STALL;
    sink_align[stream] = in_set[stream];
    loop_worst[stream] = 0;
  end
  for (int index = 0; index < per_stream; index++)
    for (int stream = 0; stream < NUM_CTX; stream++) begin
      int port;
      if (!in_set[stream]) continue;
      port = stream_port(stream);
      void'(add_frame(2 * ((port + 1) % NUM_PORTS) + (index % 2), 64, port_mask_t'(1) << port,
                      (port < NUM_PORTS) ? stream % 2 : 0, 0, 2));
    end
  wait_drivers();
  cycles(300);
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    loop_backlog[stream] = in_set[stream];
    loop_prev_start[stream] = -1;
    sink_next_ps[stream] = cycle * CLOCK_PS;
    sink_mode[stream] = SINK_LINE;
  end
  wait_quiet();
  worst = 0;
  worst_stream = 0;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    loop_backlog[stream] = 1'b0;
    sink_align[stream] = 1'b0;
    if (!in_set[stream]) continue;
    $display("stream %0d: start loop worst %0d cycles", stream, loop_worst[stream]);
    if (loop_worst[stream] == 0) fail($sformatf("start loop of stream %0d not measured", stream));
    if (stream != CPU_CTX && loop_worst[stream] > longint'(worst)) begin
      worst = int'(loop_worst[stream]);
      worst_stream = stream;
    end
  end
  $display("aligned starts of %0d streams: worst loop %0d cycles on port stream %0d, %0d on the CPU stream",
           members, worst, worst_stream, loop_worst[CPU_CTX]);
  if (worst >= 24)
    fail($sformatf("start loop of %0d cycles on stream %0d with aligned starts, limit 24", worst,
                   worst_stream));
  finish_test();
endtask

// STREAM FRAMES
// A frame with verdict_due set, answered delay cycles after its end event at the latest.
function automatic int add_stream_frame(int ctx, int len, port_mask_t dest, int tclass,
                                        int gap, int dec_delay, int verdict_delay,
                                        bit verdict_drop, rx_status_e status = RX_GOOD);
  int id;
  id = add_frame(ctx, len, dest, tclass, gap, dec_delay, status);
  frames[id].flagged = 1'b1;
  frames[id].verdict_delay = (verdict_delay < 1) ? 1 : verdict_delay;
  frames[id].verdict_drop = verdict_drop;
  return id;
endfunction

// DROP[d][7] of every port against the drop verdicts of frames the model had admitted
task automatic check_verdict_drops();
  longint expected[MAX_PORTS+1];
  longint value;
  for (int port = 0; port <= NUM_PORTS; port++) expected[port] = 0;
  foreach (frames[index])
  if (frames[index].ctx >= 0 && !frames[index].loose &&
      frames[index].drop_reasons == (1 << DROP_VERDICT))
    expected[ingress_port(frames[index].ctx)]++;
  for (int port = 0; port <= NUM_PORTS; port++) begin
    counter_read(BM_DROP + 'h40 * port + 8 * DROP_VERDICT, value);
    if (value != expected[port])
      fail($sformatf("DROP[%0d][7] is %0d, expected %0d", port, value, expected[port]));
  end
endtask

// Every delivered flagged frame left after its verdict, and so did the frames behind it.
task automatic check_held_frames();
  foreach (frames[index]) begin
    frame_c frame;
    frame = frames[index];
    if (frame.ctx < 0 || !frame.flagged || frame.delivered == '0) continue;
    if (frame.verdict_cycle < 0) begin
      fail($sformatf("frame %0d delivered without a verdict", frame.id));
      continue;
    end
    for (int port = 0; port <= NUM_PORTS; port++)
    if (frame.seen_first[port] && frame.first_cell_cycle[port] <= frame.verdict_cycle)
      fail($sformatf("frame %0d at port %0d in cycle %0d, its verdict in cycle %0d", frame.id,
                     port, frame.first_cell_cycle[port], frame.verdict_cycle));
  end
endtask

// One event for every start: accepted, refused at the reserve, truncated at the 25th cell,
// longer than 2,047 octets, ended with an error, dropped by its decision or by admission,
// flagged or not. The monitor checks each event's tag, length, good and stored bits.
task automatic test_end_events();
  int id;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 60;
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;

  // accepted, good and bad, decision before and after the end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
    port_mask_t dest;
    dest = port_mask_t'(1) << ((ingress_port(ctx) + 1) % NUM_PORTS);
    void'(add_frame(ctx, 60 + 7 * ctx, dest, 1, 10, 2));
    void'(add_stream_frame(ctx, 300, dest, 2, 10, 80, 20, 1'b0));
    void'(add_frame(ctx, 200, dest, 3, 10, 3, RX_FCS));
    void'(add_stream_frame(ctx, 90, dest, 4, 10, 60, 30, 1'b1, RX_CODE));
    void'(add_frame(ctx, 120, '0, 0, 10, 5));
  end
  wait_quiet();

  // truncated at the 25th cell, and longer than the length field
  void'(add_stream_frame(
      2, MAX_FRAME_CELLS * CELL_BYTES + 40, port_mask_t'(1) << 3, 2, 10, 2, 10, 1'b0, RX_OVERSIZE
  ));
  void'(add_frame(3, 2100, port_mask_t'(1) << 4, 2, 10, 2, RX_OVERSIZE));
  void'(add_frame(2, 300, port_mask_t'(1) << 3, 2, 10, 2));
  wait_quiet();

  // refused at the reserve
  reg_write(BM, BM_RESERVE, 32'h7FFF);
  cfg_apply();
  for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
    id = add_stream_frame(ctx, 150, port_mask_t'(1) << ((ingress_port(ctx) + 1) % NUM_PORTS), 1,
                          10, 4, 25, ctx % 2);
    frames[id].expect_refused = 1'b1;
    frames[id].refuse_reason  = DROP_RESERVE;
  end
  wait_quiet();
  reg_write(BM, BM_RESERVE, 24 * (2 * NUM_PORTS + 1));
  cfg_apply();

  // admission refused at a port threshold of zero
  reg_write(BM, BM_PORT_THRESHOLD + 4 * 1, 0);
  cfg_apply();
  port_threshold[1] = 0;
  void'(add_stream_frame(0, 100, port_mask_t'(1) << 1, 0, 10, 2, 15, 1'b0));
  void'(add_frame(4, 100, port_mask_t'(1) << 1, 0, 10, 2));
  wait_quiet();
  reg_write(BM, BM_PORT_THRESHOLD + 4 * 1, NUM_CELLS);
  cfg_apply();
  port_threshold[1] = NUM_CELLS;

  finish_test();
  check_verdict_drops();
endtask

// Flagged frames with late verdicts, unflagged frames behind them on the same contexts.
// Nothing leaves before its verdict, and nothing behind a flagged frame passes it.
task automatic test_verdict_hold(int per_ctx);
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 80;
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int index = 0; index < per_ctx; index++) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      port_mask_t dest;
      int len;
      len  = 60 + $urandom_range(400);
      dest = random_dest(ctx, 30, 0, 1'b1);
      if ($urandom_range(1)) begin
        void'(add_stream_frame(ctx, len, dest, $urandom_range(NUM_CLASSES - 1), 20,
                               2 + $urandom_range(40), 40 + $urandom_range(150),
                               $urandom_range(3) == 0));
      end else begin
        void'(add_frame(ctx, len, dest, $urandom_range(NUM_CLASSES - 1), 20,
                        2 + $urandom_range(40)));
      end
    end
  end
  wait_drivers();
  finish_test();
  check_held_frames();
  check_ordered_behind_flagged();
  check_verdict_drops();
endtask

// A frame of a context delivered to a port never leaves before an earlier flagged frame of
// that context was given its verdict.
task automatic check_ordered_behind_flagged();
  longint verdict_of[NUM_CTX];
  for (int ctx = 0; ctx < NUM_CTX; ctx++) verdict_of[ctx] = -1;
  foreach (frames[index]) begin
    frame_c frame;
    frame = frames[index];
    if (frame.ctx < 0) continue;
    for (int port = 0; port <= NUM_PORTS; port++)
    if (frame.seen_first[port] && frame.first_cell_cycle[port] <= verdict_of[frame.ctx])
      fail($sformatf("frame %0d at port %0d in cycle %0d, before the verdict of cycle %0d",
                     frame.id, port, frame.first_cell_cycle[port], verdict_of[frame.ctx]));
    if (frame.flagged && frame.end_stored && frame.verdict_cycle > verdict_of[frame.ctx])
      verdict_of[frame.ctx] = frame.verdict_cycle;
  end
endtask

// Drop verdicts on half the flagged frames, unicast and multicast, at random delays. The
// frames must free exactly their cells and reservations, so the buffer is empty at the
// end, and DROP[d][7] counts exactly the frames dropped by a verdict.
task automatic test_verdict_drop(int per_ctx);
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 50 + $urandom_range(50);
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int index = 0; index < per_ctx; index++) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      int len;
      len = random_len();
      void'(add_stream_frame(ctx, len, random_dest(ctx, 40, 0, 1'b1),
                             $urandom_range(NUM_CLASSES - 1), 30 + len / 4,
                             1 + $urandom_range((len + 7) / 8 + 20), 1 + $urandom_range(80),
                             $urandom_range(1)));
    end
  end
  wait_drivers();
  finish_test();
  check_verdict_drops();
endtask

// Verdicts of flagged frames that were refused at the start, ended with an error,
// truncated, or not admitted are consumed without effect, whether pass or drop, and the
// verdicts after them reach their own frames.
task automatic test_verdict_refused();
  int id;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 70;
  end
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;

  // refused at the reserve, then stored frames of the same contexts
  reg_write(BM, BM_RESERVE, 32'h7FFF);
  cfg_apply();
  for (int ctx = 0; ctx < 4; ctx++) begin
    for (int index = 0; index < 3; index++) begin
      id = add_stream_frame(ctx, 100, port_mask_t'(1) << 5, 1, 10, 3, 10 + 10 * index,
                            index == 1);
      frames[id].expect_refused = 1'b1;
      frames[id].refuse_reason  = DROP_RESERVE;
    end
  end
  wait_quiet();
  reg_write(BM, BM_RESERVE, 24 * (2 * NUM_PORTS + 1));
  cfg_apply();
  for (int ctx = 0; ctx < 4; ctx++) begin
    void'(add_stream_frame(ctx, 100, port_mask_t'(1) << 5, 1, 10, 3, 30, 1'b0));
    void'(add_stream_frame(ctx, 100, port_mask_t'(1) << 5, 1, 10, 3, 30, 1'b1));
    void'(add_stream_frame(ctx, 100, port_mask_t'(1) << 5, 1, 10, 3, 30, 1'b0));
  end
  wait_quiet();

  // receive errors with the decision before and after the end, a truncated frame, a frame
  // not admitted, each with a drop and a pass verdict, each followed by a stored frame
  reg_write(BM, BM_PORT_THRESHOLD + 4 * 4, 0);
  cfg_apply();
  port_threshold[4] = 0;
  for (int verdict = 0; verdict < 2; verdict++) begin
    void'(add_stream_frame(6, 300, port_mask_t'(1) << 5, 2, 10, 3, 20, verdict, RX_FCS));
    void'(add_stream_frame(6, 300, port_mask_t'(1) << 5, 2, 10, 80, 20, verdict, RX_CODE));
    void'(add_stream_frame(
        6, MAX_FRAME_CELLS * CELL_BYTES + 40, port_mask_t'(1) << 5, 2, 10, 2, 20, verdict,
        RX_OVERSIZE
    ));
    void'(add_stream_frame(6, 300, port_mask_t'(1) << 4, 2, 10, 2, 20, verdict));
    void'(add_stream_frame(6, 300, port_mask_t'(1) << 5, 2, 10, 2, 20, 1'b0));
  end
  wait_quiet();
  reg_write(BM, BM_PORT_THRESHOLD + 4 * 4, NUM_CELLS);
  cfg_apply();
  port_threshold[4] = NUM_CELLS;

  finish_test();
  check_verdict_drops();
endtask

// RV3-2: 64-octet stream frames at line rate on the express context of every port, with
// aligned ends, each port to the next, sinks at line rate. Decisions come dec_delay cycles
// after the start and every verdict as late as 54 cycles after its end event, a quarter of
// them drops. Nothing may be refused or truncated, and the buffer must be empty at the end.
task automatic test_rv3_2(int per_port, int dec_delay);
  longint value;
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) sink_mode[stream] = SINK_LINE;
  for (int index = 0; index < per_port; index++)
    for (int port = 0; port < NUM_PORTS; port++)
      void'(add_stream_frame(2 * port, 60, port_mask_t'(1) << ((port + 1) % NUM_PORTS), 5, 0,
                             dec_delay, 54, index % 4 == 3));
  wait_drivers();
  finish_test();
  check_verdict_drops();
  check_held_frames();
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int reason = DROP_RESERVE; reason <= DROP_TRUNC; reason++) begin
      counter_read(BM_DROP + 'h40 * port + 8 * reason, value);
      if (value != 0) fail($sformatf("DROP[%0d][%0d] is %0d at line rate", port, reason, value));
    end
  end
  $display("%0d verdicts, the latest %0d cycles after its end event", verdicts_given,
           verdict_worst);
  if (verdict_worst < 54) fail("no verdict came 54 cycles after its end event");
endtask

// Core reset with flagged frames between their decisions and verdicts. A flagged frame
// starts in the first cycle after the reset, and is refused as the free lists are not
// ready, and another in the first cycle after init_done. The counts of decisions, events
// and verdicts restart at zero on both sides, so both verdicts find their own frames.
task automatic test_verdict_reset();
  int refused_id;
  int first_id;
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
    for (int index = 0; index < 10; index++) begin
      void'(add_stream_frame(ctx, 60 + $urandom_range(300), random_dest(ctx, 30, 0, 1'b1),
                             $urandom_range(NUM_CLASSES - 1), 10, 5 + $urandom_range(30),
                             100 + $urandom_range(100), $urandom_range(1)));
    end
  end
  while (verdicts_owed.size() < 8) @(posedge core_clk);
  drivers_on = 1'b0;
  in_reset   = 1'b1;
  core_rst_n <= 1'b0;
  drivers_clear();
  sinks_clear();
  cycles(10);
  reset_model();

  refused_id = add_stream_frame(1, 100, port_mask_t'(1) << 2, 3, 0, 3, 20, 1'b0);
  frames[refused_id].expect_refused = 1'b1;
  frames[refused_id].refuse_reason  = DROP_RESERVE;
  @(posedge core_clk);
  core_rst_n <= 1'b1;
  in_reset   = 1'b0;
  drivers_on = 1'b1;
  cycles(3);
  if (frames[refused_id].sof_cycle < 0) fail("frame not started after the reset");
  while (drive_id[1] >= 0) @(posedge core_clk);

  first_id = add_stream_frame(1, 200, port_mask_t'(1) << 2, 3, 0, 3, 20, 1'b0);
  drivers_on = 1'b0;
  while (!init_done) @(posedge core_clk);
  drivers_on = 1'b1;
  cycles(5);
  if (frames[first_id].sof_cycle < 0) fail("frame not started after init_done");
  for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
    for (int index = 0; index < 10; index++) begin
      void'(add_stream_frame(ctx, 60 + $urandom_range(300), random_dest(ctx, 30, 0, 1'b1),
                             $urandom_range(NUM_CLASSES - 1), 10, 5 + $urandom_range(30),
                             10 + $urandom_range(60), $urandom_range(1)));
    end
  end
  wait_drivers();
  finish_test();
  check_verdict_drops();
  if (frames[first_id].delivered == '0) fail("first frame after init_done not delivered");
endtask

// Stream frames of equal length on every context at line rate, started together, so their
// last cells wait in staging for the write arbiter while the verdicts of the round, one per
// cycle, all come within NUM_CTX cycles of the end events. The verdicts of the last frames
// to be allocated come before those frames are complete, half of them drops.
task automatic test_verdict_early(int rounds);
  for (int ctx = 0; ctx < NUM_CTX; ctx++) ctx_line_rate[ctx] = 1'b1;
  for (int stream = 0; stream < NUM_CTX; stream++) begin
    sink_mode[stream] = SINK_RANDOM;
    sink_percent[stream] = 90;
  end
  for (int round = 0; round < rounds; round++) begin
    int len;
    len = 200 + 8 * $urandom_range(100);
    for (int ctx = 0; ctx < NUM_CTX; ctx++)
      void'(add_stream_frame(ctx, len, port_mask_t'(1) << ((ingress_port(ctx) + 1) % NUM_PORTS),
                             $urandom_range(NUM_CLASSES - 1), 0, 2, NUM_CTX, $urandom_range(1)));
    wait_drivers();
  end
  finish_test();
  check_verdict_drops();
endtask

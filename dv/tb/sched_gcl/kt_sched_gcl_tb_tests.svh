// Test cases of the gate control list testbench, included inside kt_sched_gcl_tb.

localparam logic [1:0] SET = 2'(GCL_SET_GATES);
localparam logic [1:0] SET_HOLD = 2'(GCL_SET_AND_HOLD);
localparam logic [1:0] SET_RELEASE = 2'(GCL_SET_AND_RELEASE);

// Four entries that open the classes in turn, with an express window in the middle.
function automatic int plain_list(longint unsigned cycle_time, longint unsigned first,
                                  longint unsigned second, longint unsigned third,
                                  longint unsigned fourth);
  int list = new_list(cycle_time, 4);
  set_entry(list, 0, 8'h0F, SET, first);
  set_entry(list, 1, 8'h80, SET_HOLD, second);
  set_entry(list, 2, 8'hF0, SET_RELEASE, third);
  set_entry(list, 3, 8'h3C, SET, fourth);
  return list;
endfunction

task automatic start_list(int list, longint unsigned lead, output longint unsigned base);
  logic [31:0] status;
  write_list(list);
  base = time_ns() + lead;
  arm_list(list, base, status);
  expect_status(status, ARMED, 1'b1, "list not armed");
endtask

task automatic test_plain();
  int list;
  longint unsigned base;
  logic [31:0] status;
  list = plain_list(4000, 700, 1100, 900, 1300);
  start_list(list, 6000, base);
  read_back(list);
  wait_until(base + 30 * 4000);
  read_word(GATE_STATUS, status);
  expect_status(status, RUNNING, 1'b1, "list not running");
  expect_status(status, ARMED, 1'b0, "list still armed");
  expect_status(status, OPER_BANK, 1'b1, "operational bank not 1");
  checks++;
  if (status[23:16] != gates) fail("GATE_STATUS gates differ from the output");
endtask

task automatic test_short_sum();
  int list;
  longint unsigned base;
  list = plain_list(6000, 700, 1100, 900, 1300);
  start_list(list, 5000, base);
  wait_until(base + 30 * 6000);
endtask

task automatic test_long_sum();
  int list;
  longint unsigned base;
  list = plain_list(3000, 700, 1100, 900, 1300);
  start_list(list, 5000, base);
  wait_until(base + 30 * 3000);
endtask

task automatic test_zero();
  int list;
  longint unsigned base;
  list = new_list(5000, 7);
  set_entry(list, 0, 8'h00, SET_HOLD, 0);
  set_entry(list, 1, 8'h11, SET, 800);
  set_entry(list, 2, 8'h22, SET_HOLD, 0);
  set_entry(list, 3, 8'h44, SET_HOLD, 900);
  set_entry(list, 4, 8'h88, SET_RELEASE, 0);
  set_entry(list, 5, 8'hFF, SET_RELEASE, 1200);
  set_entry(list, 6, 8'h01, SET, 0);
  start_list(list, 5000, base);
  wait_until(base + 25 * 5000);
endtask

// Intervals that add up to the cycle time before the last entry, so the rest is skipped.
task automatic test_exact_sum();
  int list;
  longint unsigned base;
  list = plain_list(2700, 700, 1100, 900, 1300);
  start_list(list, 5000, base);
  wait_until(base + 30 * 2700);
endtask

// Express windows a few cycles long, and entries that start within one cycle of each other.
task automatic test_short();
  int list;
  longint unsigned base;
  set_guard(224);
  list = new_list(6031, 12);
  set_entry(list, 0, 8'h81, SET_HOLD, 6);
  set_entry(list, 1, 8'h7E, SET_RELEASE, 1000);
  set_entry(list, 2, 8'h82, SET_HOLD, 7);
  set_entry(list, 3, 8'h7D, SET_RELEASE, 1000);
  set_entry(list, 4, 8'h84, SET_HOLD, 9);
  set_entry(list, 5, 8'h7B, SET_RELEASE, 1000);
  set_entry(list, 6, 8'h11, SET, 2);
  set_entry(list, 7, 8'h22, SET, 2);
  set_entry(list, 8, 8'h44, SET, 1000);
  set_entry(list, 9, 8'h88, SET, 1);
  set_entry(list, 10, 8'h99, SET_HOLD, 3);
  set_entry(list, 11, 8'hFF, SET, 1000);
  start_list(list, 5000, base);
  wait_until(base + 40 * 6031);
endtask

// Cycle ends and base times on both sides of a carry into the high 32 bits of the time.
task automatic test_halves();
  int first;
  int second;
  longint unsigned base;
  logic [31:0] status;
  first = plain_list(3000, 700, 1100, 900, 1300);
  start_list(first, 5000, base);
  wait_until(base + 8 * 3000 + 500);
  second = plain_list(2900, 600, 1000, 800, 500);
  write_list(second);
  base = ((time_ns() >> 32) + 1 << 32) - 1000;
  arm_list(second, base, status);
  expect_status(status, ARMED, 1'b1, "list across the carry not armed");
  wait_until(base + 20 * 2900);
endtask

// A running list whose cycle ends cross the carry.
task automatic test_halves_end();
  int list;
  longint unsigned base;
  list = plain_list(3000, 700, 1100, 900, 1300);
  start_list(list, 5000, base);
  wait_until(base + 20 * 3000);
endtask

// A running list, then another armed at a base time inside its cycle.
task automatic test_switchover();
  int first;
  int second;
  longint unsigned base;
  longint unsigned next_base;
  logic [31:0] status;
  first = plain_list(4000, 700, 1100, 900, 1300);
  start_list(first, 5000, base);
  wait_until(base + 5 * 4000 + 300);
  second = new_list(2500, 3);
  set_entry(second, 0, 8'h55, SET, 1000);
  set_entry(second, 1, 8'hAA, SET_HOLD, 700);
  set_entry(second, 2, 8'hFF, SET_RELEASE, 800);
  write_list(second);
  next_base = time_ns() + 6000 + 1234;
  arm_list(second, next_base, status);
  expect_status(status, ARMED, 1'b1, "second list not armed");
  expect_status(status, OPER_BANK, 1'b1, "first list not in bank 1");
  wait_until(next_base + 20 * 2500);
  read_word(GATE_STATUS, status);
  expect_status(status, OPER_BANK, 1'b0, "second list not in bank 0");
  expect_status(status, ARMED, 1'b0, "second list still armed");

  // A third list whose base falls inside a window of the second, with its own window
  // starting less than a guard band after the base, so HOLD stays up across the switch.
  first = new_list(1600, 3);
  set_entry(first, 0, 8'h0F, SET, 100);
  set_entry(first, 1, 8'hF0, SET_HOLD, 500);
  set_entry(first, 2, 8'h3C, SET_RELEASE, 1000);
  write_list(first);
  base = next_base + 5 * 2500;
  while (base < time_ns() + 6000) base += 2500;
  arm_list(first, base + 1300, status);
  wait_until(base + 1300 + 20 * 1600);
  checks++;
  if (dut_switches != 3) fail($sformatf("%0d switchovers, expected 3", dut_switches));
endtask

// A new list that starts with an express window, behind a list with every gate open.
task automatic test_hold_first();
  int first;
  int second;
  longint unsigned base;
  longint unsigned next_base;
  logic [31:0] status;
  set_guard(300);
  first = new_list(3000, 2);
  set_entry(first, 0, 8'hFF, SET, 1000);
  set_entry(first, 1, 8'hFF, SET, 2000);
  start_list(first, 5000, base);
  wait_until(base + 3 * 3000);
  second = new_list(3000, 2);
  set_entry(second, 0, 8'h80, SET_HOLD, 1000);
  set_entry(second, 1, 8'h7F, SET_RELEASE, 2000);
  write_list(second);
  next_base = time_ns() + 5000 + 777;
  arm_list(second, next_base, status);
  wait_until(next_base - 300 - 50);
  checks++;
  if (window_start != next_base) fail($sformatf("window start %0d before the base", window_start));
  if (hold) fail("HOLD up before its guard band");
  wait_until(next_base - 300 + 3);
  checks++;
  if (!hold) fail("HOLD not up a guard band before the base");
  wait_until(next_base + 10 * 3000);
endtask

// A window of guard band 80 ns after a run of 10 ns entries. Seven of them start after
// H - 16.7 ns in hold_bound, so HOLD rises on time, and eight in hold_past, so HOLD rises
// six edges after the entry eight before the window's.
task automatic test_hold_span(int short_entries);
  int list;
  longint unsigned base;
  set_guard(80);
  list = new_list(3000, short_entries + 4);
  set_entry(list, 0, 8'hFF, SET, 1500);
  set_entry(list, 1, 8'h0F, SET, 97 - 10 * short_entries);
  for (int entry = 2; entry < short_entries + 2; entry++) begin
    set_entry(list, entry, 8'(entry * 37), SET, 10);
  end
  set_entry(list, short_entries + 2, 8'h80, SET_HOLD, 300);
  set_entry(list, short_entries + 3, 8'h7F, SET_RELEASE, 1103);
  start_list(list, 5000, base);
  wait_until(base + 20 * 3000);
endtask

// Entries of interval zero between the window's SET_AND_HOLD entry and the entry eight
// before it, which starts 17 ns before H (20 ns with a guard band of 285 ns). HOLD must rise
// at the edge at which H is reached.
task automatic test_zero_hold(longint unsigned band, int zeros);
  int list;
  int index;
  longint unsigned base;
  set_guard(band);
  list = new_list(3805, zeros + 11);
  set_entry(list, 0, 8'h01, SET, 1000);
  set_entry(list, 1, 8'h02, SET, 200);
  for (index = 2; index < 9; index++) begin
    set_entry(list, index, 8'(index * 37), SET, 15);
  end
  for (index = 9; index < zeros + 9; index++) begin
    set_entry(list, index, 8'h77, SET, 0);
  end
  set_entry(list, zeros + 9, 8'h80, SET_HOLD, 300);
  set_entry(list, zeros + 10, 8'h7F, SET_RELEASE, 2000);
  start_list(list, 8000, base);
  wait_until(base + 20 * 3805);
endtask

// A window at the start of each cycle, with the eight entries before it at the end of the
// cycle before and entries of interval zero at the end and the start of the list.
task automatic test_zero_ends();
  int list;
  longint unsigned base;
  set_guard(288);
  list = new_list(2105, 12);
  set_entry(list, 0, 8'h55, SET_HOLD, 0);
  set_entry(list, 1, 8'h80, SET_HOLD, 300);
  set_entry(list, 2, 8'h7F, SET_RELEASE, 1500);
  set_entry(list, 3, 8'h02, SET, 195);
  for (int index = 4; index < 11; index++) begin
    set_entry(list, index, 8'(index * 37), SET, 15);
  end
  set_entry(list, 11, 8'hAA, SET_RELEASE, 0);
  start_list(list, 8000, base);
  wait_until(base + 30 * 2105);
endtask

// A list whose last entry has interval zero, switched over to one that opens with two such
// entries and a window at its base, whose eight entries before are those of the old list.
task automatic test_zero_switch();
  int first;
  int second;
  longint unsigned base;
  longint unsigned next_base;
  logic [31:0] status;
  set_guard(288);
  first = new_list(1305, 10);
  set_entry(first, 0, 8'hFF, SET, 1000);
  set_entry(first, 1, 8'h02, SET, 195);
  for (int index = 2; index < 9; index++) begin
    set_entry(first, index, 8'(index * 37), SET, 15);
  end
  set_entry(first, 9, 8'h33, SET_HOLD, 0);
  start_list(first, 6000, base);
  wait_until(base + 3 * 1305);
  second = new_list(1500, 4);
  set_entry(second, 0, 8'h11, SET_HOLD, 0);
  set_entry(second, 1, 8'h22, SET_RELEASE, 0);
  set_entry(second, 2, 8'h80, SET_HOLD, 300);
  set_entry(second, 3, 8'h7F, SET_RELEASE, 1000);
  write_list(second);
  next_base = base;
  while (next_base < time_ns() + 6000) next_base += 1305;
  arm_list(second, next_base, status);
  expect_status(status, ARMED, 1'b1, "second list not armed");
  wait_until(next_base + 20 * 1500);
  checks++;
  if (dut_switches != 2) fail($sformatf("%0d switchovers, expected 2", dut_switches));
endtask

// Entries of interval zero only: the banks swap at the base, the list runs, the switchover
// event is raised, the gates keep their states and the list RAM is not read again.
function automatic int zero_list();
  int list = new_list(1000, 3);
  set_entry(list, 0, 8'h0F, SET, 0);
  set_entry(list, 1, 8'hF0, SET_HOLD, 0);
  set_entry(list, 2, 8'h33, SET_RELEASE, 0);
  return list;
endfunction

task automatic expect_idle_times();
  checks++;
  for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
    if (close_time[class_index] != SCHED_TIME_NEVER) begin
      fail($sformatf("close time of class %0d is %0d under a list without an interval",
                     class_index, close_time[class_index]));
    end
  end
  if (window_start != SCHED_TIME_NEVER || hold_time != SCHED_TIME_NEVER) begin
    fail("window or HOLD time set under a list without an interval");
  end
endtask

task automatic test_all_zero();
  int list;
  int reads;
  longint unsigned base;
  logic [31:0] status;
  @(negedge clk);
  blackout_until = cycle + 8;
  model_default = 8'h3C;
  write_word(GATE_DEFAULT, 32'h3C);
  list = zero_list();
  write_list(list);
  reads = list_reads;
  base = time_ns() + 8000;
  arm_list(list, base, status);
  expect_status(status, ARMED, 1'b1, "list not armed");
  wait_until(base - 100);
  read_word(GATE_STATUS, status);
  expect_status(status, RUNNING, 1'b0, "running before the base");
  wait_until(base + 3000);
  read_word(GATE_STATUS, status);
  checks++;
  if (status != 32'h003C_0005) fail($sformatf("GATE_STATUS %08x, expected 003c0005", status));
  checks++;
  if (dut_switches != 1) fail($sformatf("%0d switchovers, expected 1", dut_switches));
  checks++;
  if (list_reads != reads) fail($sformatf("%0d list reads since the arming", list_reads - reads));
  expect_idle_times();

  // GATE_DEFAULT no longer reaches the gates, and STOP ends the list.
  write_word(GATE_DEFAULT, 32'hC3);
  wait_edges(4);
  checks++;
  if (gates != 8'h3C) fail($sformatf("gates %02x, expected 3c", gates));
  model_default = 8'hC3;
  stop_list();
  wait_edges(8);
  read_word(GATE_STATUS, status);
  checks++;
  if (status != 32'h00C3_0004) fail($sformatf("GATE_STATUS %08x after STOP, expected 00c30004",
                                               status));
endtask

// The same list armed behind a running list, at a base inside its express window, then a
// list with intervals armed behind it.
task automatic test_all_zero_running();
  int first;
  int second;
  int third;
  int reads;
  longint unsigned base;
  longint unsigned next_base;
  logic [31:0] status;
  first = plain_list(4000, 700, 1100, 900, 1300);
  start_list(first, 6000, base);
  wait_until(base + 2 * 4000 + 300);
  second = zero_list();
  write_list(second);
  next_base = base + 4 * 4000 + 1200;
  arm_list(second, next_base, status);
  expect_status(status, ARMED, 1'b1, "list without an interval not armed");
  wait_until(next_base + 3000);
  reads = list_reads;
  read_word(GATE_STATUS, status);
  checks++;
  if (status != 32'h0080_0001) fail($sformatf("GATE_STATUS %08x, expected 00800001", status));
  expect_idle_times();
  wait_until(next_base + 6000);
  checks++;
  if (list_reads != reads) fail($sformatf("%0d list reads under a list without an interval",
                                           list_reads - reads));
  third = plain_list(2500, 400, 600, 700, 500);
  write_list(third);
  base = time_ns() + 5000;
  arm_list(third, base, status);
  expect_status(status, ARMED, 1'b1, "list after the one without an interval not armed");
  wait_until(base + 10 * 2500);
  read_word(GATE_STATUS, status);
  expect_status(status, OPER_BANK, 1'b1, "third list not in bank 1");
  checks++;
  if (dut_switches != 3) fail($sformatf("%0d switchovers, expected 3", dut_switches));
endtask

task automatic test_errors();
  int list;
  longint unsigned base;
  logic [31:0] status;
  list = plain_list(4000, 700, 1100, 900, 1300);
  write_list(list);

  // Base too close
  arm_list(list, time_ns() + 1000, status, 1'b0);
  expect_status(status, ERR_PAST, 1'b1, "ERR_PAST not set");
  expect_status(status, ARMED, 1'b0, "armed in the past");
  clear_flags();

  // Cycle time zero, length zero and length above the depth
  pool_cycle[list] = 0;
  arm_list(list, time_ns() + 20000, status, 1'b0);
  expect_status(status, ERR_CONFIG, 1'b1, "ERR_CONFIG not set for cycle 0");
  clear_flags();
  pool_cycle[list] = 4000;
  pool_length[list] = 0;
  arm_list(list, time_ns() + 20000, status, 1'b0);
  expect_status(status, ERR_CONFIG, 1'b1, "ERR_CONFIG not set for length 0");
  clear_flags();
  pool_length[list] = GCL_DEPTH + 1;
  arm_list(list, time_ns() + 20000, status, 1'b0);
  expect_status(status, ERR_CONFIG, 1'b1, "ERR_CONFIG not set for length above depth");
  expect_status(status, ARMED, 1'b0, "armed with a bad length");
  clear_flags();
  read_word(GATE_STATUS, status);
  checks++;
  if (status[7:4] != 4'b0000) fail("flags not cleared");

  // A second arming and an entry write while armed
  pool_length[list] = 4;
  base = time_ns() + 8000;
  arm_list(list, base, status);
  expect_status(status, ARMED, 1'b1, "not armed");
  arm_list(new_list(4000, 4), base + 4000, status, 1'b0);
  expect_status(status, ERR_BUSY, 1'b1, "ERR_BUSY not set on a second arming");
  clear_flags();
  write_word(ENTRY_INDEX, 0);
  write_word(ENTRY_INTERVAL, 5);
  write_word(ENTRY_CTL, 32'h00);
  read_word(GATE_STATUS, status);
  expect_status(status, ERR_BUSY, 1'b1, "ERR_BUSY not set on an entry write");
  clear_flags();
  wait_until(base + 10 * 4000);

  // A write of one octet keeps the others
  write_word(ADMIN_CYCLE_TIME, 32'h1234_5678);
  strobe_write(ADMIN_CYCLE_TIME, 32'hAAAA_AA9A, 4'b0010);
  begin
    logic [31:0] value;
    read_word(ADMIN_CYCLE_TIME, value);
    checks++;
    if (value != 32'h1234_AA78) fail($sformatf("cycle time %08x after a write of octet 1", value));
  end

  // One event for each refusal: the past, three bad settings and two while armed
  checks++;
  if (error_events != 6) fail($sformatf("%0d error events, expected 6", error_events));

  // An unmapped word
  begin
    logic [31:0] value;
    logic        error;
    access(1'b0, 4'hC, '0, value, error);
    checks++;
    if (!error) fail("word 12 answered without an error");
  end
endtask

task automatic test_stop();
  int list;
  longint unsigned base;
  logic [31:0] status;
  list = plain_list(4000, 700, 1100, 900, 1300);
  start_list(list, 5000, base);
  wait_until(base + 4 * 4000 + 1500);
  write_word(GATE_DEFAULT, 32'h5A);
  model_default = 8'h5A;
  stop_list();
  wait_edges(10);
  read_word(GATE_STATUS, status);
  expect_status(status, RUNNING, 1'b0, "running after STOP");
  checks++;
  if (gates != 8'h5A || hold) fail("not idle after STOP");

  // STOP of an armed list
  list = plain_list(4000, 700, 1100, 900, 1300);
  write_list(list);
  base = time_ns() + 10000;
  arm_list(list, base, status);
  stop_list();
  read_word(GATE_STATUS, status);
  expect_status(status, ARMED, 1'b0, "armed after STOP");
  wait_until(base + 3 * 4000);
  checks++;
  if (running) fail("stopped list started");
  @(negedge clk);
  blackout_until = cycle + 8;
  model_default = 8'hFF;
  write_word(GATE_DEFAULT, 32'hFF);
endtask

task automatic step_time(wide_t amount);
  @(negedge clk);
  step_amount = amount;
  step_pending = 1'b1;
  // The step is in T at the next edge, on the bus two edges later and out of the schedule
  // clock five edges after that, and it stops the walker at the next edge. The model stops
  // at once, so that it never expands the list over the stepped time.
  model_stop();
  blackout_until = cycle + 14;
  clock_settle_until = cycle + 10;
endtask

task automatic test_step();
  int list;
  longint unsigned base;
  logic [31:0] status;
  list = plain_list(4000, 700, 1100, 900, 1300);
  start_list(list, 5000, base);
  wait_until(base + 6 * 4000);
  step_time(wide_t'(64'd2_500_000_123) << 32);
  wait_edges(20);
  read_word(GATE_STATUS, status);
  expect_status(status, STEP_STOP, 1'b1, "STEP_STOP not set");
  expect_status(status, RUNNING, 1'b0, "running after a step");

  // A step also cancels an armed list.
  clear_flags();
  write_list(list);
  base = time_ns() + 9000;
  arm_list(list, base, status);
  step_time(wide_t'(64'd7_000) << 32);
  wait_edges(20);
  read_word(GATE_STATUS, status);
  expect_status(status, STEP_STOP, 1'b1, "STEP_STOP not set for an armed list");
  expect_status(status, ARMED, 1'b0, "armed after a step");
  wait_until(base + 4 * 4000);
endtask

// Lists of random entries. Intervals are mostly 256 ns or more, some zero and some short,
// so that HOLD windows are in the buffer a guard band ahead.
function automatic int random_list(int length, bit with_short);
  longint unsigned sum = 0;
  int list;
  list = new_list(1, length);
  for (int index = 0; index < length; index++) begin
    int unsigned pick = $urandom_range(0, 99);
    longint unsigned interval;
    if (pick < 8) interval = 0;
    else if (pick < 12 && with_short) interval = $urandom_range(2, 40);
    else if (pick < 80) interval = $urandom_range(256, 3000);
    else interval = $urandom_range(3000, 9000);
    set_entry(list, index, NUM_CLASSES'($urandom), 2'($urandom_range(0, 3)), interval);
    sum += interval;
  end
  if (sum == 0) begin
    pool_interval[list][0] = 1000;
    sum = 1000;
  end
  pool_cycle[list] = sum * longint'($urandom_range(70, 130)) / 100 + 1;
  // Sometimes a cycle that ends exactly where an entry ends
  if ($urandom_range(0, 4) == 0) begin
    longint unsigned prefix = 0;
    int last = $urandom_range(0, length - 1);
    for (int index = 0; index <= last; index++) prefix += pool_interval[list][index];
    if (prefix != 0) pool_cycle[list] = prefix;
  end
  return list;
endfunction

task automatic test_random();
  int list;
  longint unsigned base;
  logic [31:0] status;
  int max_length = GCL_DEPTH < 24 ? GCL_DEPTH : 24;
  set_guard(longint'($urandom_range(224, 446)));
  list = random_list($urandom_range(1, max_length), 1'b1);
  start_list(list, 5000 + longint'($urandom_range(0, 3000)), base);
  for (int round = 0; round < 12; round++) begin
    wait_until(time_ns() + longint'($urandom_range(20_000, 120_000)));
    if (round % 4 == 3) set_guard(longint'($urandom_range(224, 446)));
    list = random_list($urandom_range(1, max_length), round % 2 == 0);
    write_list(list);
    base = time_ns() + 4500 + longint'($urandom_range(0, 20_000));
    arm_list(list, base, status);
    expect_status(status, ARMED, 1'b1, "random list not armed");
  end
  wait_until(time_ns() + 100_000);
  // One full-depth list
  list = random_list(GCL_DEPTH, 1'b0);
  write_list(list);
  base = time_ns() + 6000;
  arm_list(list, base, status);
  wait_until(base + 3 * pool_cycle[list]);
endtask

// The scheduled workload: a 31.25 us cycle with two express windows of control traffic,
// 100 cycles.
task automatic test_workload();
  int list;
  longint unsigned base;
  set_guard(378);
  list = new_list(31_250, 6);
  set_entry(list, 0, 8'hC0, SET_HOLD, 2_000);
  set_entry(list, 1, 8'h3F, SET_RELEASE, 12_000);
  set_entry(list, 2, 8'h80, SET_HOLD, 1_250);
  set_entry(list, 3, 8'h40, SET, 750);
  set_entry(list, 4, 8'h3F, SET_RELEASE, 14_000);
  set_entry(list, 5, 8'hFF, SET, 1_250);
  start_list(list, 6000, base);
  wait_until(base + 100 * 31_250 + 100);
endtask

// Entries of one interval with class 7 always open: its close time is the end of the
// buffer, and the least distance from now to it is the horizon.
task automatic horizon_run(longint unsigned interval);
  int list;
  longint unsigned base;
  list = new_list(interval * 8, 8);
  for (int index = 0; index < 8; index++) begin
    set_entry(list, index, 8'h80 | NUM_CLASSES'(1 << (index % 7)), SET, interval);
  end
  start_list(list, 6000, base);
  wait_until(base + 50);
  worst_horizon = 64'hFFFF_FFFF_FFFF_FFFF;
  while (time_ns() < base + 200 * interval) begin
    @(negedge clk);
    if (close_time[7] - time_ns() < worst_horizon) worst_horizon = close_time[7] - time_ns();
  end
  $display("HORIZON interval %0d ns: %0d ns", interval, worst_horizon);
  stop_list();
  wait_edges(8);
endtask

task automatic test_horizon();
  longint unsigned at_256;
  horizon_run(200);
  horizon_run(225);
  horizon_run(230);
  horizon_run(256);
  at_256 = worst_horizon;
  checks++;
  if (at_256 < 1792) fail($sformatf("horizon %0d ns with 256 ns entries", at_256));
  horizon_run(512);
endtask

// The schedule clock through rate changes of 100 ppm and a second boundary.
task automatic test_clock();
  wide_t fast;
  wide_t slow;
  fast = DEFAULT_INC + (DEFAULT_INC / 10_000);
  slow = DEFAULT_INC - (DEFAULT_INC / 10_000);
  wait_edges(2000);
  @(negedge clk);
  increment = fast;
  clock_settle_until = cycle + 10;
  wait_edges(3000);
  @(negedge clk);
  increment = slow;
  clock_settle_until = cycle + 10;
  wait_edges(3000);
  @(negedge clk);
  increment = DEFAULT_INC;
  clock_settle_until = cycle + 10;
  wait_edges(1000);
endtask

task automatic run_test(string name);
  case (name)
    "plain": test_plain();
    "short_sum": test_short_sum();
    "long_sum": test_long_sum();
    "exact_sum": test_exact_sum();
    "short": test_short();
    "halves": test_halves();
    "halves_end": test_halves_end();
    "zero": test_zero();
    "switchover": test_switchover();
    "hold_first": test_hold_first();
    "hold_bound": test_hold_span(7);
    "hold_past": test_hold_span(8);
    "zero_hold": test_zero_hold(288, 1);
    "zero_hold_285": test_zero_hold(285, 1);
    "zero_run": test_zero_hold(288, 4);
    "zero_ends": test_zero_ends();
    "zero_switch": test_zero_switch();
    "all_zero": test_all_zero();
    "all_zero_running": test_all_zero_running();
    "errors": test_errors();
    "stop": test_stop();
    "step": test_step();
    "random": test_random();
    "workload": test_workload();
    "horizon": test_horizon();
    "clock": test_clock();
    default: fail($sformatf("no test %s", name));
  endcase
endtask

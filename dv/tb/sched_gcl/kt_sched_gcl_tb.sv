// Gate control list testbench: one port's list and the schedule clock against a model schedule.
`timescale 1ns / 1ps

module kt_sched_gcl_tb #(
    parameter int unsigned GCL_DEPTH = 256,
    parameter bit STREAM_LIST = 1'b0
);
  import kt_pkg::*;

  // WORDS OF THE PORT BLOCK
  localparam logic [3:0] GATE_CTL = 4'h0;
  localparam logic [3:0] GATE_STATUS = 4'h1;
  localparam logic [3:0] ADMIN_BASE_NS = 4'h2;
  localparam logic [3:0] ADMIN_BASE_SEC_LO = 4'h3;
  localparam logic [3:0] ADMIN_BASE_SEC_HI = 4'h4;
  localparam logic [3:0] ADMIN_CYCLE_TIME = 4'h5;
  localparam logic [3:0] ADMIN_LENGTH = 4'h6;
  localparam logic [3:0] GATE_DEFAULT = 4'h7;
  localparam logic [3:0] GUARD_BAND = 4'h8;
  localparam logic [3:0] ENTRY_INDEX = 4'h9;
  localparam logic [3:0] ENTRY_INTERVAL = 4'hA;
  localparam logic [3:0] ENTRY_CTL = 4'hB;
  localparam logic [31:0] ARM = 32'h100;
  localparam logic [31:0] STOP = 32'h200;

  localparam int unsigned RUNNING = 0;
  localparam int unsigned ARMED = 1;
  localparam int unsigned OPER_BANK = 2;
  localparam int unsigned ERR_PAST = 4;
  localparam int unsigned ERR_CONFIG = 5;
  localparam int unsigned ERR_BUSY = 6;
  localparam int unsigned STEP_STOP = 7;

  localparam longint unsigned NS_PER_SECOND = 64'd1_000_000_000;
  localparam longint unsigned ARM_LEAD = 4096;
  localparam longint unsigned EXACT_AHEAD = 4000;  // ns within which buffered times are exact
  localparam int unsigned EXACT_ENTRIES = 7;  // future entries within which likewise
  localparam int unsigned QUIET = 4;  // edges after a change before derived times are checked
  localparam int unsigned HISTORY = 3;
  localparam int unsigned HOLD_READ_EDGES = 6;
  localparam int unsigned POOL = 4;

  // TIME SOURCE
  // The PTP time is kept as one count of 2^-32 ns. The bus shows T(n - 2) after edge n.
  typedef logic [127:0] wide_t;
  localparam wide_t NS_UNIT = 128'h1_0000_0000;
  localparam wide_t DEFAULT_INC = {88'd0, 8'(DEFAULT_INC_NS), DEFAULT_INC_FRAC};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  wide_t time_now = '0;  // T(cycle)
  wide_t increment = DEFAULT_INC;
  wide_t step_amount = '0;
  bit step_pending = 1'b0;
  wide_t past_time[4];
  bit past_step[4];

  always #1.389 clk = ~clk;

  kt_time_if time_bus ();

  function automatic ptp_time_t split(wide_t value);
    ptp_time_t result;
    wide_t     total_ns;
    total_ns    = value >> 32;
    result.sec  = SEC_W'(total_ns / wide_t'(NS_PER_SECOND));
    result.ns   = NS_W'(total_ns % wide_t'(NS_PER_SECOND));
    result.frac = value[31:0];
    return result;
  endfunction

  function automatic longint unsigned whole_ns(wide_t value);
    return 64'(value >> 32);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_now = time_now + increment + (step_pending ? step_amount : '0);
    for (int age = 3; age > 0; age--) begin
      past_time[age] = past_time[age-1];
      past_step[age] = past_step[age-1];
    end
    past_time[0] = time_now;
    past_step[0] = step_pending;
    step_pending = 1'b0;
    time_bus.now  <= split(past_time[2]);
    time_bus.step <= past_step[2];
  end

  assign time_bus.mark_toggle = 1'b0;
  assign time_bus.mark = '0;

  // UNITS
  sched_time_t now_ns;
  sched_time_t now_copy[1];
  logic sched_step;
  logic req = 1'b0;
  logic we = 1'b0;
  logic [3:0] word = '0;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic apply = 1'b0;
  logic ack;
  logic err;
  logic [31:0] rdata;
  logic [NUM_CLASSES-1:0] gates;
  logic hold;
  sched_time_t close_time[NUM_CLASSES];
  sched_time_t window_start;
  sched_time_t hold_time;
  logic running;
  logic error_event;
  logic switch_event;

  kt_egress_sched_clock u_clock (
      .clk     (clk),
      .rst_n   (rst_n),
      .time_bus(time_bus),
      .copy_on ('{1'b1}),
      .now_ns  (now_ns),
      .now_copy(now_copy),
      .step    (sched_step)
  );

  kt_egress_sched_gcl #(
      .GCL_DEPTH  (GCL_DEPTH),
      .STREAM_LIST(STREAM_LIST)
  ) u_gcl (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_ns      (now_ns),
      .step        (sched_step),
      .apply       (apply),
      .req         (req),
      .we          (we),
      .word        (word),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .ack         (ack),
      .err         (err),
      .rdata       (rdata),
      .gates       (gates),
      .hold        (hold),
      .close_time  (close_time),
      .window_start(window_start),
      .hold_time   (hold_time),
      .running     (running),
      .error_event (error_event),
      .switch_event(switch_event)
  );

  // RESULTS
  int errors = 0;
  int checks = 0;
  int late_edges = 0;  // gate or HOLD states one edge from the model's
  int events_landed = 0;
  real worst_landing = 0.0;  // T(n) - S over the entries applied, in ns
  longint unsigned worst_horizon = 64'hFFFF_FFFF_FFFF_FFFF;
  string test_name;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at edge %0d (T %0d ns): %s", cycle, whole_ns(time_now),
                               message);
  endfunction

  // MODEL SCHEDULE
  // Lists are kept in a small pool. The model expands the running list into timed entries
  // in order, cuts it at an armed base time and switches to the armed list there.
  longint unsigned pool_base[POOL];
  longint unsigned pool_cycle[POOL];
  int pool_length[POOL];
  logic [NUM_CLASSES-1:0] pool_gates[POOL][GCL_DEPTH];
  logic [1:0] pool_op[POOL][GCL_DEPTH];
  longint unsigned pool_interval[POOL][GCL_DEPTH];
  int pool_next = 0;

  int model_list = -1;  // list being expanded
  int model_armed = -1;  // list armed and not yet reached by the expansion
  bit model_status_armed = 1'b0;
  longint unsigned expand_cycle_start;
  longint unsigned expand_offset;
  int expand_index;
  bit expand_first;

  longint unsigned event_time[$];
  longint unsigned applied_edges[$];  // edges of the last entries taken, latest last
  logic [NUM_CLASSES-1:0] event_gates[$];
  logic [1:0] event_op[$];
  bit event_first[$];
  int event_index[$];
  bit event_keep[$];  // switchover of a list without an interval

  // Model state in effect
  bit model_running = 1'b0;
  logic [NUM_CLASSES-1:0] model_gates = '1;
  logic [NUM_CLASSES-1:0] model_default = '1;
  bit model_window = 1'b0;
  longint unsigned model_window_begin = 0;
  int model_entry = 0;
  longint unsigned model_guard = 384;
  int model_switches = 0;
  int dut_switches = 0;
  int error_events = 0;
  int list_reads = 0;  // reads of the list RAM by the lookahead
  int quiet = 0;
  longint unsigned stop_edge = 0;  // edge at which a requested stop takes effect, 0 none
  longint unsigned blackout_until = 0;  // no state checks up to this edge

  function automatic bit has_interval(int list);
    for (int index = 0; index < pool_length[list]; index++) begin
      if (pool_interval[list][index] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void push_event(longint unsigned start, logic [NUM_CLASSES-1:0] entry_gates,
                                     logic [1:0] op, bit first, int index, bit keep);
    event_time.push_back(start);
    event_gates.push_back(entry_gates);
    event_op.push_back(op);
    event_first.push_back(first);
    event_index.push_back(index);
    event_keep.push_back(keep);
  endfunction

  function automatic void drop_last_event();
    void'(event_time.pop_back());
    void'(event_gates.pop_back());
    void'(event_op.pop_back());
    void'(event_first.pop_back());
    void'(event_index.pop_back());
    void'(event_keep.pop_back());
  endfunction

  function automatic void drop_first_event();
    void'(event_time.pop_front());
    void'(event_gates.pop_front());
    void'(event_op.pop_front());
    void'(event_first.pop_front());
    void'(event_index.pop_front());
    void'(event_keep.pop_front());
  endfunction

  // A list without an interval switches over at its base and keeps the gates, and nothing
  // follows until the next list.
  function automatic void expand_until(longint unsigned limit);
    int spins = 0;
    forever begin
      if (model_list < 0 && model_armed < 0) return;
      if (model_armed >= 0 && (model_list < 0 ||
          expand_cycle_start + expand_offset >= pool_base[model_armed])) begin
        model_list         = model_armed;
        model_armed        = -1;
        expand_cycle_start = pool_base[model_list];
        expand_offset      = 0;
        expand_index       = 0;
        expand_first       = 1'b1;
        if (!has_interval(model_list)) begin
          push_event(pool_base[model_list], '1, 2'(GCL_SET_GATES), 1'b1, 0, 1'b1);
          model_list = -1;
        end
        continue;
      end
      if (expand_cycle_start + expand_offset > limit) return;
      if (pool_interval[model_list][expand_index] != 0) begin
        push_event(expand_cycle_start + expand_offset, pool_gates[model_list][expand_index],
                   pool_op[model_list][expand_index], expand_first, expand_index, 1'b0);
        expand_first = 1'b0;
      end
      expand_offset += pool_interval[model_list][expand_index];
      expand_index++;
      if (expand_index == pool_length[model_list] || expand_offset >= pool_cycle[model_list])
          begin
        expand_cycle_start += pool_cycle[model_list];
        expand_offset = 0;
        expand_index  = 0;
      end
      spins++;
      if (spins > 1_000_000) begin
        fail("model expansion found no entry");
        return;
      end
    end
  endfunction

  function automatic void model_arm(int list);
    // Entries of the running list at or after the base time are not reached.
    while (event_time.size() > 0 && event_time[$] >= pool_base[list]) begin
      drop_last_event();
    end
    model_armed = list;
    model_status_armed = 1'b1;
    quiet = 0;
  endfunction

  function automatic void model_stop();
    model_list = -1;
    model_armed = -1;
    model_status_armed = 1'b0;
    model_running = 1'b0;
    model_window = 1'b0;
    model_entry = 0;
    applied_edges.delete();
    event_time.delete();
    event_gates.delete();
    event_op.delete();
    event_first.delete();
    event_index.delete();
    event_keep.delete();
    quiet = 0;
  endfunction

  function automatic bit model_list_on();
    return model_running || model_status_armed;
  endfunction

  function automatic longint unsigned less_guard(longint unsigned value);
    return value < model_guard ? 0 : value - model_guard;
  endfunction

  // Next entry that closes a class, and the next window start, among the expanded entries.
  function automatic void next_close(int class_index, output bit found, output int position,
                                     output longint unsigned start);
    found = 1'b0;
    position = 0;
    start = 0;
    for (int entry = 0; entry < event_time.size(); entry++) begin
      if (!event_gates[entry][class_index]) begin
        found = 1'b1;
        position = entry;
        start = event_time[entry];
        return;
      end
    end
  endfunction

  function automatic void next_window(output bit found, output int position,
                                      output longint unsigned start);
    bit window = model_window && model_running;
    found = 1'b0;
    position = 0;
    start = 0;
    for (int entry = 0; entry < event_time.size(); entry++) begin
      if (event_first[entry]) window = 1'b0;
      if (event_op[entry] == 2'(GCL_SET_AND_HOLD)) begin
        if (!window) begin
          found = 1'b1;
          position = entry;
          start = event_time[entry];
          return;
        end
        window = 1'b1;
      end else if (event_op[entry] == 2'(GCL_SET_AND_RELEASE)) begin
        window = 1'b0;
      end
    end
  endfunction

  // Applies the entries reached at this edge and gives the expected gates and HOLD.
  function automatic void model_edge(longint unsigned now, wide_t exact,
                                     output logic [NUM_CLASSES-1:0] expect_gates,
                                     output logic expect_hold);
    bit              found;
    int              position;
    longint unsigned start;
    expand_until(now + 2 * ARM_LEAD + 4096);
    while (event_time.size() > 0 && event_time[0] <= now) begin
      real landing;
      landing = real'(exact - (wide_t'(event_time[0]) << 32)) / 4294967296.0;
      if (landing > worst_landing) worst_landing = landing;
      events_landed++;
      if (!event_keep[0]) begin
        model_gates = event_gates[0];
      end else if (!model_running) begin
        model_gates = model_default;
      end
      model_entry = event_index[0];
      if (event_first[0]) begin
        model_running = 1'b1;
        model_status_armed = 1'b0;
        model_window = 1'b0;
        model_switches++;
      end
      if (event_op[0] == 2'(GCL_SET_AND_HOLD)) begin
        if (!model_window) model_window_begin = event_time[0];
        model_window = 1'b1;
      end else if (event_op[0] == 2'(GCL_SET_AND_RELEASE)) begin
        model_window = 1'b0;
      end
      drop_first_event();
      applied_edges.push_back(cycle);
      if (applied_edges.size() > LOOKAHEAD_ENTRIES) void'(applied_edges.pop_front());
      quiet = 0;
    end
    expect_gates = model_running ? model_gates : model_default;
    next_window(found, position, start);
    expect_hold = model_list_on() && ((model_running && model_window) ||
                                      (found && now >= less_guard(start) &&
                                       window_read(position)));
  endfunction

  // The window's entry is read when the entry LOOKAHEAD_ENTRIES before it is taken, and its
  // HOLD time can be reached HOLD_READ_EDGES after that.
  function automatic bit window_read(int position);
    int back;
    if (position >= LOOKAHEAD_ENTRIES) return 1'b0;
    back = LOOKAHEAD_ENTRIES - position;
    if (back > applied_edges.size()) return 1'b1;
    return cycle >= applied_edges[applied_edges.size()-back] + HOLD_READ_EDGES;
  endfunction

  // CHECKS AT EVERY EDGE
  // Gates and HOLD are judged one edge late, so that a state one edge early or late is
  // counted rather than failed.
  logic [NUM_CLASSES-1:0] expect_gates_q[HISTORY];
  logic expect_hold_q[HISTORY];
  logic [NUM_CLASSES-1:0] seen_gates_q[HISTORY];
  logic seen_hold_q[HISTORY];
  bit judged_q[HISTORY];
  bit check_times = 1'b1;
  bit check_clock = 1'b1;
  longint unsigned clock_settle_until = 0;
  sched_time_t window_start_q;

  function automatic void judge(string what, logic [NUM_CLASSES-1:0] seen,
                                logic [NUM_CLASSES-1:0] earlier, logic [NUM_CLASSES-1:0] now,
                                logic [NUM_CLASSES-1:0] later);
    checks++;
    if (seen == now) return;
    if (seen == earlier || seen == later) begin
      late_edges++;
      return;
    end
    fail($sformatf("%s %02x, model %02x", what, seen, now));
  endfunction

  function automatic void check_derived(longint unsigned now);
    bit              found;
    int              position;
    longint unsigned start;
    if (!model_list_on()) begin
      if (quiet < QUIET) return;
      checks++;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (close_time[class_index] != SCHED_TIME_NEVER) fail("close time set with no list");
      end
      if (window_start != SCHED_TIME_NEVER || hold_time != SCHED_TIME_NEVER) begin
        fail("window or HOLD time set with no list");
      end
      return;
    end
    if (quiet < QUIET) return;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      next_close(class_index, found, position, start);
      if (!found) continue;
      checks++;
      if (close_time[class_index] > start) begin
        fail($sformatf("close time of class %0d is %0d, after the close at %0d", class_index,
                       close_time[class_index], start));
      end else if (position < EXACT_ENTRIES && start <= now + EXACT_AHEAD &&
                   close_time[class_index] != start) begin
        fail($sformatf("close time of class %0d is %0d, model %0d", class_index,
                       close_time[class_index], start));
      end
    end
    if (model_running && model_window) begin
      found = 1'b1;
      position = 0;
      start = model_window_begin;
    end else begin
      next_window(found, position, start);
    end
    if (found) begin
      checks++;
      if (window_start > start) begin
        fail($sformatf("window start %0d after the model's %0d", window_start, start));
      end else if (position < EXACT_ENTRIES && start <= now + EXACT_AHEAD &&
                   window_start != start) begin
        fail($sformatf("window start %0d, model %0d", window_start, start));
      end
    end
    if (window_start_q != SCHED_TIME_NEVER && hold_time != less_guard(window_start_q)) begin
      fail($sformatf("HOLD time %0d for window start %0d", hold_time, window_start_q));
    end
  endfunction

  always @(negedge clk) begin
    logic [NUM_CLASSES-1:0] expect_gates;
    logic expect_hold;
    longint unsigned now;
    now = whole_ns(time_now);

    // Schedule clock: the value a register samples at edge n + 1 is floor(T(n + 1)).
    if (rst_n && check_clock && cycle > clock_settle_until) begin
      longint unsigned expect_now;
      expect_now = whole_ns(time_now + increment);
      checks++;
      if (now_ns != expect_now) begin
        fail($sformatf("schedule time %0d, model %0d", now_ns, expect_now));
      end
    end

    if (stop_edge != 0 && cycle == stop_edge) begin
      model_stop();
      stop_edge = 0;
    end

    if (rst_n) begin
      model_edge(now, time_now, expect_gates, expect_hold);
    end else begin
      expect_gates = '1;
      expect_hold  = 1'b0;
    end

    for (int age = HISTORY - 1; age > 0; age--) begin
      expect_gates_q[age] = expect_gates_q[age-1];
      expect_hold_q[age]  = expect_hold_q[age-1];
      seen_gates_q[age]   = seen_gates_q[age-1];
      seen_hold_q[age]    = seen_hold_q[age-1];
      judged_q[age]       = judged_q[age-1];
    end
    expect_gates_q[0] = expect_gates;
    expect_hold_q[0]  = expect_hold;
    seen_gates_q[0]   = gates;
    seen_hold_q[0]    = hold;
    judged_q[0]       = rst_n && cycle > blackout_until;

    if (judged_q[1] && judged_q[0] && judged_q[2]) begin
      judge("gates", seen_gates_q[1], expect_gates_q[2], expect_gates_q[1], expect_gates_q[0]);
      judge("HOLD", NUM_CLASSES'(seen_hold_q[1]), NUM_CLASSES'(expect_hold_q[2]),
            NUM_CLASSES'(expect_hold_q[1]), NUM_CLASSES'(expect_hold_q[0]));
    end

    if (rst_n && check_times && cycle > blackout_until) begin
      check_derived(now);
    end
    window_start_q = window_start;
    if (switch_event) dut_switches++;
    if (u_gcl.u_lookahead.reader_read) list_reads++;
    if (error_event) error_events++;
    if (quiet < 1_000_000) quiet++;
  end

  // REGISTER ACCESS
  task automatic access(input bit write, input logic [3:0] target, input logic [31:0] value,
                        output logic [31:0] result, output logic error,
                        input logic [3:0] strobe = 4'hF);
    int waited = 0;
    @(negedge clk);
    req   = 1'b1;
    we    = write;
    word  = target;
    wdata = value;
    wstrb = strobe;
    @(negedge clk);
    req = 1'b0;
    while (!ack) begin
      @(negedge clk);
      waited++;
      if (waited > 16) begin
        fail($sformatf("no answer to word %0d", target));
        break;
      end
    end
    result = rdata;
    error  = err;
  endtask

  task automatic write_word(logic [3:0] target, logic [31:0] value);
    logic [31:0] result;
    logic        error;
    access(1'b1, target, value, result, error);
    if (error) fail($sformatf("write of word %0d answered with an error", target));
  endtask

  task automatic strobe_write(logic [3:0] target, logic [31:0] value, logic [3:0] strobe);
    logic [31:0] result;
    logic        error;
    access(1'b1, target, value, result, error, strobe);
    if (error) fail($sformatf("write of word %0d answered with an error", target));
  endtask

  task automatic read_word(logic [3:0] target, output logic [31:0] value);
    logic error;
    access(1'b0, target, '0, value, error);
    if (error) fail($sformatf("read of word %0d answered with an error", target));
  endtask

  task automatic wait_edges(int edges);
    repeat (edges) @(negedge clk);
  endtask

  task automatic wait_until(longint unsigned when);
    while (whole_ns(time_now) < when) @(negedge clk);
  endtask

  function automatic longint unsigned time_ns();
    return whole_ns(time_now);
  endfunction

  // LISTS
  function automatic int new_list(longint unsigned cycle_time, int length);
    int list = pool_next;
    pool_next = (pool_next + 1) % POOL;
    pool_cycle[list] = cycle_time;
    pool_length[list] = length;
    return list;
  endfunction

  // The stream list stores no operation.
  function automatic void set_entry(int list, int index, logic [NUM_CLASSES-1:0] entry_gates,
                                    logic [1:0] op, longint unsigned interval);
    pool_gates[list][index] = entry_gates;
    pool_op[list][index] = STREAM_LIST ? 2'(GCL_SET_GATES) : op;
    pool_interval[list][index] = interval;
  endfunction

  task automatic write_list(int list);
    write_word(ENTRY_INDEX, 0);
    for (int index = 0; index < pool_length[list]; index++) begin
      write_word(ENTRY_INTERVAL, 32'(pool_interval[list][index]));
      write_word(ENTRY_CTL, {22'd0, pool_op[list][index], pool_gates[list][index]});
    end
  endtask

  task automatic read_back(int list);
    logic [31:0] value;
    write_word(ENTRY_INDEX, 0);
    for (int index = 0; index < pool_length[list]; index++) begin
      write_word(ENTRY_INDEX, index);
      read_word(ENTRY_INTERVAL, value);
      checks++;
      if (value != 32'(pool_interval[list][index])) begin
        fail($sformatf("entry %0d reads interval %0d", index, value));
      end
      read_word(ENTRY_CTL, value);
      if (value != {22'd0, pool_op[list][index], pool_gates[list][index]}) begin
        fail($sformatf("entry %0d reads control %03x", index, value));
      end
    end
  endtask

  // Arms a list at base and returns GATE_STATUS after the answer.
  task automatic arm_list(int list, longint unsigned base, output logic [31:0] status,
                          input bit expect_accept = 1'b1);
    pool_base[list] = base;
    write_word(ADMIN_BASE_NS, 32'(base % NS_PER_SECOND));
    write_word(ADMIN_BASE_SEC_LO, 32'((base / NS_PER_SECOND) & 64'hFFFF_FFFF));
    write_word(ADMIN_BASE_SEC_HI, 32'((base / NS_PER_SECOND) >> 32));
    write_word(ADMIN_CYCLE_TIME, 32'(pool_cycle[list]));
    write_word(ADMIN_LENGTH, 32'(pool_length[list]));
    write_word(GATE_CTL, ARM);
    if (expect_accept) model_arm(list);
    read_word(GATE_STATUS, status);
  endtask

  task automatic stop_list();
    @(negedge clk);
    // The request is set at the next falling edge, sampled at the rising edge after it,
    // and the stop acts one edge later.
    stop_edge = cycle + 3;
    write_word(GATE_CTL, STOP);
  endtask

  // The stream list has no guard band.
  task automatic set_guard(longint unsigned band);
    if (STREAM_LIST) return;
    write_word(GUARD_BAND, 32'(band));
    @(negedge clk);
    apply = 1'b1;
    model_guard = band;
    quiet = 0;
    @(negedge clk);
    apply = 1'b0;
  endtask

  task automatic clear_flags();
    write_word(GATE_STATUS, 32'hF0);
  endtask

  task automatic expect_status(logic [31:0] status, int bit_index, bit value, string what);
    checks++;
    if (status[bit_index] != value) fail($sformatf("GATE_STATUS %08x: %s", status, what));
  endtask

  // TESTS
  `include "kt_sched_gcl_tb_tests.svh"

  initial begin
    automatic int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "plain";
    // A PTP time in the seconds of a real date, a microsecond before a second boundary, or
    // for the halves test 40 us before the low 32 bits of the nanoseconds wrap.
    time_now = (wide_t'(64'd1_766_000_000) * wide_t'(NS_PER_SECOND) + wide_t'(999_999_000)) << 32;
    if (test_name == "halves" || test_name == "halves_end") begin
      time_now = (((wide_t'(whole_ns(time_now)) >> 32) + 1 << 32) - wide_t'(40_000)) << 32;
    end
    for (int age = 0; age < 4; age++) begin
      past_time[age] = time_now;
      past_step[age] = 1'b0;
    end
    clock_settle_until = 14;  // the bus, the clock pipe and the increment filled
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) @(negedge clk);
    run_test(test_name);
    wait_edges(8);
    if (model_switches != dut_switches) begin
      fail($sformatf("%0d switchovers, model %0d", dut_switches, model_switches));
    end
    $display("RESULT %s: %0d checks, %0d entries landed, worst landing %.3f ns, %0d edges one off",
             test_name, checks, events_landed, worst_landing, late_edges);
    if (worst_horizon != 64'hFFFF_FFFF_FFFF_FFFF) begin
      $display("HORIZON %s: %0d ns", test_name, worst_horizon);
    end
    if (errors == 0 && late_edges == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s: %0d errors, %0d edges one off", test_name, errors, late_edges);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED %s: watchdog", test_name);
    $finish;
  end

endmodule

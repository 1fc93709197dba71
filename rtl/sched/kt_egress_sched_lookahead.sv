// Lookahead reader of a port's gate control list, with its buffer of timed entries.
module kt_egress_sched_lookahead
  import kt_pkg::*;
#(
    parameter  int unsigned GCL_DEPTH = 256,
    localparam int unsigned INDEX_W   = $clog2(GCL_DEPTH),
    localparam int unsigned LENGTH_W  = INDEX_W + 1,
    localparam int unsigned ADDR_W    = INDEX_W + 1,
    localparam int unsigned RAM_DEPTH = 2 ** ADDR_W,
    localparam int unsigned SLOTS     = LOOKAHEAD_ENTRIES
) (
    input logic        clk,
    input logic        rst_n,
    input sched_time_t now_ns,
    input sched_time_t read_limit,  // no entry at or after this time is read
    input logic        stop,
    input logic        limits_on,   // read_limit moves

    // ARMING
    input logic                             arm,
    input logic                             arm_bank,
    input sched_time_t                      arm_base,
    input logic        [GCL_INTERVAL_W-1:0] arm_cycle,
    input logic        [      LENGTH_W-1:0] arm_length,

    // LIST RAM READ PORT
    output logic                       ram_read,
    output logic       [   ADDR_W-1:0] ram_addr,
    input  gcl_entry_t                 ram_data,
    input  logic                       host_read,   // held until granted
    input  logic       [   ADDR_W-1:0] host_addr,
    output logic                       host_grant,  // ram_data holds the entry one cycle later
    input  logic       [RAM_DEPTH-1:0] entry_zero,  // interval of zero, by RAM address

    // HEAD OF THE BUFFER
    output logic        [            1:0] head_valid,
    output logic        [            1:0] head_reached,     // the head entry's start is reached
    output sched_time_t                   head_start  [2],
    output logic        [NUM_CLASSES-1:0] head_gates  [2],
    output logic        [            1:0] head_op     [2],
    output logic        [            1:0] head_first,       // first entry of a new list
    output logic        [            1:0] head_keep,        // switchover that keeps the gates
    output logic        [            1:0] head_bank,
    output logic        [    INDEX_W-1:0] head_index  [2],
    input  logic        [            1:0] pop,

    // DERIVED TIMES
    input logic in_window,
    input sched_time_t window_begin,
    input logic [GUARD_BAND_W-1:0] guard_band,
    output logic list_on,  // a list runs or is armed
    output sched_time_t close_time[NUM_CLASSES],
    output sched_time_t window_start,
    output sched_time_t hold_time,
    output logic next_hold_valid,
    output sched_time_t next_hold_time  // HOLD time of the next window
);

  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned HALF_W = SCHED_TIME_W / 2;

  // ARMED LIST
  logic armed_q;
  logic armed_bank_q;
  sched_time_t armed_base_q;
  logic [GCL_INTERVAL_W-1:0] armed_cycle_q;
  sched_time_t armed_end_q;  // end of the first cycle, high half one edge late
  logic armed_end_carry_q;
  logic armed_ready_q;
  logic [LENGTH_W-1:0] armed_length_q;

  // READER POSITION
  logic active_q;
  logic bank_q;
  logic [LENGTH_W-1:0] length_q;
  logic [GCL_INTERVAL_W-1:0] cycle_q;
  logic [INDEX_W-1:0] index_q;
  sched_time_t start_q;  // start of the entry at index_q
  logic start_high_due_q;  // the high half of start_q owes a carry
  sched_time_t cycle_end_q;
  sched_time_t end_next_q;  // cycle_end_q + cycle_q, high half one edge late
  logic end_carry_q;
  logic end_high_due_q;
  logic [GCL_INTERVAL_W-1:0] remain_q;  // cycle_end_q - start_q
  logic first_q;  // the next entry pushed opens a new list
  logic switched_q;  // the reader switched over at the edge before
  logic marker_due_q;  // the list has no interval, and its switchover is not yet buffered
  logic data_q;  // the entry at index_q arrives from the RAM
  logic fetched_q;  // the entry at index_q is in the fetch registers
  logic past_base_q;  // start_q at or after armed_base_q
  logic at_limit_q;  // start_q at or after the read limit of the cycle before
  logic settled_q;  // past_base_q and at_limit_q follow start_q and armed_base_q

  // FETCH REGISTERS
  logic [NUM_CLASSES-1:0] fetched_gates_q;
  logic [1:0] fetched_op_q;
  logic wrap_q;  // the entry is the last of its cycle
  logic [HALF_W:0] low_sum_q;  // low half of the start after it
  logic [GCL_INTERVAL_W-1:0] remain_less_q;  // remain_q less the interval

  logic [COUNT_W-1:0] count_q;  // slots in use, applied ones included
  logic [1:0] applied_q;  // slots at the head already applied by the walker
  logic [COUNT_W-1:0] kept;  // slots in use less those applied
  logic [COUNT_W-1:0] count_next;
  logic [SLOTS-1:0] used_q;  // count_q above each slot number

  // BUFFER SLOTS, HEAD FIRST
  logic [SLOTS-1:0] slot_valid;
  sched_time_t slot_start[SLOTS];
  logic [NUM_CLASSES-1:0] slot_gates[SLOTS];
  logic [1:0] slot_op[SLOTS];
  logic [SLOTS-1:0] slot_first;
  logic [SLOTS-1:0] slot_keep;
  logic [SLOTS-1:0] slot_bank;
  logic [INDEX_W-1:0] slot_index[SLOTS];

  // A time is at or after a start when the time less the start does not borrow, so that a
  // compare of 64 bits takes six levels of the parallel prefix.
  function automatic logic at_or_after(sched_time_t time_value, sched_time_t start);
    logic [SCHED_TIME_W:0] sum;
    sum = kt_egress_sched_pkg::prefix_add(time_value, ~start, 1'b1);
    return sum[SCHED_TIME_W];
  endfunction

  // The sums of a fetched entry use the parallel prefix too, because they follow the RAM's
  // read path in the same cycle and a ripple of 32 bits would not fit.
  localparam int unsigned FETCH_W = HALF_W + 1;

  function automatic logic [FETCH_W-1:0] prefix_sum(logic [FETCH_W-1:0] first,
                                                    logic [FETCH_W-1:0] second, logic carry_in);
    return
        FETCH_W'(kt_egress_sched_pkg::prefix_add(kt_egress_sched_pkg::prefix_t'(first),
                                                 kt_egress_sched_pkg::prefix_t'(second), carry_in));
  endfunction

  // ISSUE
  // A base time ahead of the position, or an idle reader, switches the reader over in a
  // cycle of its own. Reads stop short of read_limit, so that every buffered entry starts
  // before any base time that arming can still accept.
  // Both decisions take their compares from registers, which follow start_q one edge late.
  // The limit of the cycle before is the lower one, so the read errs on the early side.
  logic busy;
  logic past_base;
  logic switch_over;
  logic reader_read;
  logic marker_push;

  assign busy = data_q || fetched_q || start_high_due_q || !settled_q || marker_due_q;
  assign past_base = !active_q || at_or_after(start_q, armed_base_q);
  assign switch_over = armed_q && armed_ready_q && (!active_q || past_base_q) && !busy;
  assign reader_read = active_q && !switch_over && !busy && (kept < COUNT_W'(SLOTS)) && !at_limit_q;

  assign ram_read = reader_read || host_read;
  assign ram_addr = reader_read ? {bank_q, index_q} : host_addr;
  assign host_grant = host_read && !reader_read;

  // NEXT ENTRY
  // Entries of interval zero are never read. With each read, and from the start of the list
  // at a switchover, the entry to read next is found from the zero bits in two stages: the
  // groups of 16 entries that hold one, then the first of them in the first such group.
  // An entry is after index_q and below the length by its group, or by its place in the
  // group where the group is that of index_q or of the length.
  localparam int unsigned GROUP_W = INDEX_W < 4 ? INDEX_W : 4;
  localparam int unsigned GROUP = 2 ** GROUP_W;
  localparam int unsigned GROUPS = (2 ** INDEX_W) / GROUP;

  logic                search;
  logic                search_bank;
  logic [LENGTH_W-1:0] search_length;
  logic [LENGTH_W-1:0] index_group;
  logic [LENGTH_W-1:0] search_length_group;
  logic [LENGTH_W-1:0] length_group;
  logic [   GROUP-1:0] member_after;  // place after that of index_q
  logic [   GROUP-1:0] member_below;  // place below that of search_length
  logic [   GROUP-1:0] member_below_q;  // the same for length_q
  logic [  GROUPS-1:0] group_live;
  logic [  GROUPS-1:0] group_live_q;
  logic [ INDEX_W-1:0] group_base;
  logic [ INDEX_W-1:0] found_index;
  logic                found_none;
  logic [ INDEX_W-1:0] next_index_q;  // entry after index_q with an interval
  logic [ INDEX_W-1:0] first_index_q;  // first entry of the list with an interval

  assign search = reader_read || switch_over;
  assign search_bank = switch_over ? armed_bank_q : bank_q;
  assign search_length = switch_over ? armed_length_q : length_q;
  assign index_group = LENGTH_W'(index_q) >> GROUP_W;
  assign search_length_group = search_length >> GROUP_W;
  assign length_group = length_q >> GROUP_W;

  always_comb begin
    for (int member = 0; member < GROUP; member++) begin
      member_after[member]   = GROUP_W'(member) > index_q[GROUP_W-1:0];
      member_below[member]   = GROUP_W'(member) < search_length[GROUP_W-1:0];
      member_below_q[member] = GROUP_W'(member) < length_q[GROUP_W-1:0];
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic after_all;
      logic at_index;
      logic below_all;
      logic at_length;
      after_all = switch_over || LENGTH_W'(group) > index_group;
      at_index = LENGTH_W'(group) == index_group;
      below_all = LENGTH_W'(group) < search_length_group;
      at_length = LENGTH_W'(group) == search_length_group;
      group_live[group] = 1'b0;
      for (int member = 0; member < GROUP; member++) begin
        if (!entry_zero[{search_bank, INDEX_W'(group * GROUP + member)}] &&
            (after_all || (at_index && member_after[member])) &&
            (below_all || (at_length && member_below[member]))) begin
          group_live[group] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search) begin
      group_live_q <= group_live;
    end
  end

  // The first group with a candidate lies between the groups of index_q and of the length,
  // so only those two need the place in the group.
  always_comb begin
    logic at_index;
    logic at_length;
    group_base = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_live_q[group]) begin
        group_base = INDEX_W'(group * GROUP);
      end
    end
    at_index = !switched_q && (LENGTH_W'(group_base) >> GROUP_W) == index_group;
    at_length = (LENGTH_W'(group_base) >> GROUP_W) == length_group;
    found_index = group_base;
    for (int member = GROUP - 1; member >= 0; member--) begin
      if (!entry_zero[{bank_q, group_base | INDEX_W'(member)}] &&
          (!at_index || member_after[member]) && (!at_length || member_below_q[member])) begin
        found_index = group_base | INDEX_W'(member);
      end
    end
  end

  assign found_none = group_live_q == '0;

  always_ff @(posedge clk) begin
    if (data_q) begin
      next_index_q <= found_index;
    end
  end

  always_ff @(posedge clk) begin
    if (switched_q) begin
      first_index_q <= found_index;
    end
  end

  // ENTRY FROM THE RAM
  // The entry is registered with its sums and its cut before it moves the reader, to keep
  // the RAM's read path off the wide loads of the position and the cycle end.
  logic [GCL_INTERVAL_W-1:0] interval;
  logic                      cut;
  logic                      push;

  assign interval = ram_data.interval;
  assign cut = interval >= remain_q;
  assign push = fetched_q || marker_push;

  // A list without an interval buffers one marker at its base time instead of an entry,
  // which switches the walker over and keeps the gates.
  always_ff @(posedge clk) begin
    if (data_q) begin
      fetched_gates_q <= ram_data.gates;
      fetched_op_q <= 2'(ram_data.op);
      wrap_q <= found_none || cut;
      low_sum_q <= prefix_sum({1'b0, start_q[HALF_W-1:0]}, FETCH_W'(interval), 1'b0);
      remain_less_q <= GCL_INTERVAL_W'(prefix_sum(FETCH_W'(remain_q), FETCH_W'(~interval), 1'b1));
    end else if (switched_q && found_none) begin
      fetched_gates_q <= '1;
      fetched_op_q <= 2'(GCL_SET_GATES);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (stop || arm || switch_over) begin
      armed_q <= !stop && arm;
    end
  end

  always_ff @(posedge clk) begin
    if (arm) begin
      armed_bank_q <= arm_bank;
      armed_base_q <= arm_base;
      armed_cycle_q <= arm_cycle;
      armed_length_q <= arm_length;
      {armed_end_carry_q, armed_end_q[HALF_W-1:0]} <=
          {1'b0, arm_base[HALF_W-1:0]} + (HALF_W + 1)'(arm_cycle);
    end
  end

  // The high half of the first cycle end is added one edge after the arming, and the
  // reader does not switch over before it is there.
  always_ff @(posedge clk) begin
    if (armed_q && !armed_ready_q) begin
      armed_end_q[SCHED_TIME_W-1:HALF_W] <=
          armed_base_q[SCHED_TIME_W-1:HALF_W] + HALF_W'(armed_end_carry_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_ready_q <= 1'b0;
    end else if (arm || stop || armed_q != armed_ready_q) begin
      armed_ready_q <= armed_q && !arm && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q         <= 1'b0;
      first_q          <= 1'b0;
      end_high_due_q   <= 1'b0;
      start_high_due_q <= 1'b0;
      data_q           <= 1'b0;
      fetched_q        <= 1'b0;
      switched_q       <= 1'b0;
      marker_due_q     <= 1'b0;
    end else if (stop) begin
      active_q         <= 1'b0;
      first_q          <= 1'b0;
      end_high_due_q   <= 1'b0;
      start_high_due_q <= 1'b0;
      data_q           <= 1'b0;
      fetched_q        <= 1'b0;
      switched_q       <= 1'b0;
      marker_due_q     <= 1'b0;
    end else begin
      if (fetched_q || start_high_due_q) begin
        start_high_due_q <= fetched_q && !wrap_q && low_sum_q[HALF_W];
      end
      if (switch_over) begin
        active_q <= 1'b1;
      end
      if (switch_over || push) begin
        first_q <= switch_over;
      end
      if (switch_over || end_high_due_q || fetched_q) begin
        end_high_due_q <= switch_over || (fetched_q && wrap_q);
      end
      if (reader_read || data_q) begin
        data_q <= reader_read;
      end
      if (data_q || fetched_q) begin
        fetched_q <= data_q;
      end
      if (switch_over || switched_q) begin
        switched_q <= switch_over;
      end
      if (switched_q || marker_push) begin
        marker_due_q <= switched_q && found_none;
      end
    end
  end

  // The marker waits for room and for the read limit, as an entry would.
  assign marker_push = marker_due_q && settled_q && !at_limit_q &&
      (!used_q[SLOTS-1] || applied_q != 2'd0);

  // COMPARES OF THE POSITION
  // In the cycle of a fetched entry they are taken from the start that follows it, so the
  // next read need not wait for them. After any other move of start_q or of the base they
  // wait one edge.
  sched_time_t start_after;
  sched_time_t compared_start;

  assign start_after = wrap_q ? cycle_end_q :
      {start_q[SCHED_TIME_W-1:HALF_W], low_sum_q[HALF_W-1:0]};
  assign compared_start = fetched_q ? start_after : start_q;

  logic moved;

  assign moved = stop || arm || switch_over || start_high_due_q || marker_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else if (moved || !settled_q) begin
      settled_q <= !moved;
    end
  end

  always_ff @(posedge clk) begin
    if (limits_on) begin
      past_base_q <= at_or_after(compared_start, armed_base_q);
      at_limit_q  <= at_or_after(compared_start, read_limit);
    end
  end

  // CYCLE ENDS
  // The end after the current one is kept ready, its low half added when the current end is
  // loaded and its high half one edge later. Loads are at least two edges apart.
  always_ff @(posedge clk) begin
    if (switch_over) begin
      cycle_end_q <= armed_end_q;
      {end_carry_q, end_next_q[HALF_W-1:0]} <=
          {1'b0, armed_end_q[HALF_W-1:0]} + (HALF_W + 1)'(armed_cycle_q);
      end_next_q[SCHED_TIME_W-1:HALF_W] <= armed_end_q[SCHED_TIME_W-1:HALF_W];
    end else if (fetched_q && wrap_q) begin
      cycle_end_q <= end_next_q;
      {end_carry_q, end_next_q[HALF_W-1:0]} <=
          {1'b0, end_next_q[HALF_W-1:0]} + (HALF_W + 1)'(cycle_q);
    end else if (end_high_due_q) begin
      end_next_q[SCHED_TIME_W-1:HALF_W] <= end_next_q[SCHED_TIME_W-1:HALF_W] + HALF_W'(end_carry_q);
    end
  end

  // The position of a list without an interval is parked at never once its marker is
  // buffered, so that it reads nothing and any list armed after it switches over at once.
  always_ff @(posedge clk) begin
    if (switch_over) begin
      bank_q   <= armed_bank_q;
      length_q <= armed_length_q;
      cycle_q  <= armed_cycle_q;
      index_q  <= '0;
      start_q  <= armed_base_q;
      remain_q <= armed_cycle_q;
    end else if (switched_q) begin
      index_q <= found_index;
    end else begin
      // The high half of a start takes its carry one edge late, and the reader waits for it.
      if (fetched_q) begin
        index_q  <= wrap_q ? first_index_q : next_index_q;
        start_q  <= start_after;
        remain_q <= wrap_q ? cycle_q : remain_less_q;
      end else if (start_high_due_q) begin
        start_q[SCHED_TIME_W-1:HALF_W] <= start_q[SCHED_TIME_W-1:HALF_W] + HALF_W'(1);
      end else if (marker_push) begin
        start_q <= SCHED_TIME_NEVER;
      end
    end
  end

  // BUFFER
  // A shift register with the head in slot 0. The entries that the walker applies at an
  // edge leave the buffer at the next edge, so that the walker's compare only sets
  // applied_q and never steers the slots. Until then they are skipped.
  // The slot count is also kept as a thermometer, so that the searches below start from a
  // flop rather than from a compare of count_q.
  assign kept = count_q - COUNT_W'(applied_q);
  assign count_next = kept + COUNT_W'(push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q   <= '0;
      applied_q <= '0;
      used_q    <= '0;
    end else if (stop) begin
      count_q   <= '0;
      applied_q <= '0;
      used_q    <= '0;
    end else if (push || (applied_q != 2'd0) || (pop != 2'd0)) begin
      count_q   <= count_next;
      applied_q <= pop;
      for (int slot = 0; slot < SLOTS; slot++) begin
        used_q[slot] <= count_next > COUNT_W'(slot);
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    localparam int unsigned NEXT = slot + 1 < SLOTS ? slot + 1 : slot;
    localparam int unsigned AFTER = slot + 2 < SLOTS ? slot + 2 : slot;
    logic load_new;
    logic load_next;
    logic load_after;

    assign load_new   = push && (kept == COUNT_W'(slot));
    assign load_next  = applied_q == 2'd1;
    assign load_after = applied_q == 2'd2;
    if (slot < 2) begin : gen_skipped
      assign slot_valid[slot] = used_q[slot] && (applied_q <= 2'(slot));
    end else begin : gen_kept
      assign slot_valid[slot] = used_q[slot];
    end

    always_ff @(posedge clk) begin
      if (load_new) begin
        slot_start[slot] <= start_q;
        slot_gates[slot] <= fetched_gates_q;
        slot_op[slot]    <= fetched_op_q;
        slot_first[slot] <= first_q;
        slot_keep[slot]  <= marker_due_q;
        slot_bank[slot]  <= bank_q;
        slot_index[slot] <= index_q;
      end else if (load_next) begin
        slot_start[slot] <= slot_start[NEXT];
        slot_gates[slot] <= slot_gates[NEXT];
        slot_op[slot]    <= slot_op[NEXT];
        slot_first[slot] <= slot_first[NEXT];
        slot_keep[slot]  <= slot_keep[NEXT];
        slot_bank[slot]  <= slot_bank[NEXT];
        slot_index[slot] <= slot_index[NEXT];
      end else if (load_after) begin
        slot_start[slot] <= slot_start[AFTER];
        slot_gates[slot] <= slot_gates[AFTER];
        slot_op[slot]    <= slot_op[AFTER];
        slot_first[slot] <= slot_first[AFTER];
        slot_keep[slot]  <= slot_keep[AFTER];
        slot_bank[slot]  <= slot_bank[AFTER];
        slot_index[slot] <= slot_index[AFTER];
      end
    end
  end

  // END OF BUFFER
  // Start of the next entry to be pushed: the reader position, or the base time where the
  // reader is about to switch over. One cycle older than the buffer, so it errs early.
  sched_time_t buffer_end_q;
  logic        list_on_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_end_q <= SCHED_TIME_NEVER;
      list_on_q    <= 1'b0;
    end else if (stop) begin
      buffer_end_q <= SCHED_TIME_NEVER;
      list_on_q    <= 1'b0;
    end else begin
      buffer_end_q <= (armed_q && past_base) ? armed_base_q : start_q;
      list_on_q    <= armed_q || active_q;
    end
  end

  // HOLD TERMS
  // A window start below the guard band gives zero, and no window gives never. The band
  // only reaches the low bits, so the high bits are the start's or one less, chosen by the
  // borrow. The high bits less one and the compares with never and zero are found from the
  // registers that a window start is selected from, and selected and registered with it,
  // so that the HOLD time takes only the narrow subtract and a select.
  localparam int unsigned UPPER_W = SCHED_TIME_W - GUARD_BAND_W;

  typedef struct packed {
    logic               never;
    logic               upper_zero;
    logic [UPPER_W-1:0] upper_less;
  } hold_terms_t;

  function automatic hold_terms_t hold_terms(sched_time_t value);
    logic [UPPER_W-1:0] upper;
    hold_terms_t terms;
    upper = value[SCHED_TIME_W-1:GUARD_BAND_W];
    terms.never = value == SCHED_TIME_NEVER;
    terms.upper_zero = upper == '0;
    terms.upper_less = upper - UPPER_W'(1);
    return terms;
  endfunction

  function automatic sched_time_t less_guard(sched_time_t value, hold_terms_t terms,
                                             logic [GUARD_BAND_W-1:0] band);
    logic [GUARD_BAND_W-1:0] band_inverted;
    logic [GUARD_BAND_W:0] lower;  // top bit set where no borrow
    band_inverted = ~band;
    lower = (GUARD_BAND_W + 1)'(kt_egress_sched_pkg::prefix_add(
        kt_egress_sched_pkg::prefix_t'(value[GUARD_BAND_W-1:0]),
        kt_egress_sched_pkg::prefix_t'(band_inverted), 1'b1));
    if (terms.never) return SCHED_TIME_NEVER;
    if (!lower[GUARD_BAND_W] && terms.upper_zero) return '0;
    return {lower[GUARD_BAND_W] ? value[SCHED_TIME_W-1:GUARD_BAND_W] : terms.upper_less,
            lower[GUARD_BAND_W-1:0]};
  endfunction

  localparam hold_terms_t NEVER_TERMS = hold_terms(SCHED_TIME_NEVER);

  // CLOSE TIMES AND WINDOW
  sched_time_t close_found  [NUM_CLASSES];
  sched_time_t window_found;
  logic        window_seen;
  logic        window_state;
  hold_terms_t slot_terms   [SLOTS];
  hold_terms_t terms_found;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      close_found[class_index] = buffer_end_q;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (slot_valid[slot] && !slot_gates[slot][class_index]) begin
          close_found[class_index] = slot_start[slot];
        end
      end
    end
  end

  // A window opens at a SET_AND_HOLD entry met outside a window. The first entry of a
  // new list ends any window of the old one before it takes effect.
  // The window state before each slot is found on its own, and the start is taken through
  // an AND-OR of the first opening slot, to keep the 64-bit select off the state chain.
  logic [SLOTS-1:0] slot_hold;
  logic [SLOTS-1:0] slot_opens;
  logic [SLOTS-1:0] slot_chosen;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_hold[slot]  = slot_op[slot] == 2'(GCL_SET_AND_HOLD);
      slot_terms[slot] = hold_terms(slot_start[slot]);
    end

    for (int slot = 0; slot < SLOTS; slot++) begin
      window_state = in_window;
      for (int earlier = 0; earlier < slot; earlier++) begin
        if (slot_valid[earlier] && (slot_hold[earlier] || slot_first[earlier] ||
                                   slot_op[earlier] == 2'(GCL_SET_AND_RELEASE))) begin
          window_state = slot_hold[earlier];
        end
      end
      slot_opens[slot] = slot_valid[slot] && slot_hold[slot] && (slot_first[slot] || !window_state);
    end

    window_seen = |slot_opens;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_chosen[slot] = slot_opens[slot] && !(|(slot_opens & SLOTS'((1 << slot) - 1)));
    end

    window_found = window_seen ? '0 : buffer_end_q;
    terms_found  = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      window_found = window_found | (slot_start[slot] & {SCHED_TIME_W{slot_chosen[slot]}});
      terms_found  = terms_found | (slot_terms[slot] & {$bits(hold_terms_t){slot_chosen[slot]}});
    end
    if (!window_seen) begin
      terms_found = hold_terms(buffer_end_q);
    end
  end

  sched_time_t close_time_q        [NUM_CLASSES];
  sched_time_t window_start_q;
  sched_time_t next_window_q;
  logic        next_window_valid_q;
  hold_terms_t window_terms_q;
  hold_terms_t next_window_terms_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        close_time_q[class_index] <= SCHED_TIME_NEVER;
      end
      window_start_q      <= SCHED_TIME_NEVER;
      next_window_q       <= SCHED_TIME_NEVER;
      next_window_valid_q <= 1'b0;
      window_terms_q      <= NEVER_TERMS;
      next_window_terms_q <= NEVER_TERMS;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        close_time_q[class_index] <= list_on_q ? close_found[class_index] : SCHED_TIME_NEVER;
      end
      window_start_q <= !list_on_q ? SCHED_TIME_NEVER : in_window ? window_begin : window_found;
      window_terms_q <= !list_on_q ? NEVER_TERMS : in_window ? hold_terms(window_begin) :
          terms_found;
      next_window_q <= window_found;
      next_window_terms_q <= terms_found;
      next_window_valid_q <= list_on_q && window_seen;
    end
  end

  // HOLD TIMES
  // The next window is found one cycle behind the walker, so it is dropped while it is the
  // window that the walker has just entered.
  sched_time_t hold_time_q;
  sched_time_t next_hold_time_q;
  logic        next_hold_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_time_q       <= SCHED_TIME_NEVER;
      next_hold_time_q  <= SCHED_TIME_NEVER;
      next_hold_valid_q <= 1'b0;
    end else begin
      hold_time_q <= less_guard(window_start_q, window_terms_q, guard_band);
      next_hold_time_q <= less_guard(next_window_q, next_window_terms_q, guard_band);
      next_hold_valid_q <= next_window_valid_q && !stop &&
          !(in_window && next_window_q == window_begin);
    end
  end

  // The head is the first slot not yet applied. Its start is compared with the time in
  // every slot that it can be in, and the result selected after.
  localparam int unsigned COMPARED = 4;
  logic [COMPARED-1:0] reached;


  for (genvar slot = 0; slot < COMPARED; slot++) begin : gen_reached
    assign reached[slot] = at_or_after(now_ns, slot_start[slot]);
  end

  assign head_reached[0] = reached[applied_q];
  assign head_reached[1] = applied_q == 2'd2 ? reached[3] :
      applied_q == 2'd1 ? reached[2] : reached[1];

  for (genvar head = 0; head < 2; head++) begin : gen_head
    always_comb begin
      case (applied_q)
        2'd1: begin
          head_start[head] = slot_start[head+1];
          head_gates[head] = slot_gates[head+1];
          head_op[head]    = slot_op[head+1];
          head_index[head] = slot_index[head+1];
          head_first[head] = slot_first[head+1];
          head_keep[head]  = slot_keep[head+1];
          head_bank[head]  = slot_bank[head+1];
          head_valid[head] = slot_valid[head+1];
        end
        2'd2: begin
          head_start[head] = slot_start[head+2];
          head_gates[head] = slot_gates[head+2];
          head_op[head]    = slot_op[head+2];
          head_index[head] = slot_index[head+2];
          head_first[head] = slot_first[head+2];
          head_keep[head]  = slot_keep[head+2];
          head_bank[head]  = slot_bank[head+2];
          head_valid[head] = slot_valid[head+2];
        end
        default: begin
          head_start[head] = slot_start[head];
          head_gates[head] = slot_gates[head];
          head_op[head]    = slot_op[head];
          head_index[head] = slot_index[head];
          head_first[head] = slot_first[head];
          head_keep[head]  = slot_keep[head];
          head_bank[head]  = slot_bank[head];
          head_valid[head] = slot_valid[head];
        end
      endcase
    end
  end

  assign list_on         = list_on_q;
  assign close_time      = close_time_q;
  assign window_start    = window_start_q;
  assign hold_time       = hold_time_q;
  assign next_hold_valid = next_hold_valid_q;
  assign next_hold_time  = next_hold_time_q;

endmodule

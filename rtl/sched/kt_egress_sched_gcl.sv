// Gate control list of an egress port or of the stream gates: registers, RAM, lookahead and walker.
module kt_egress_sched_gcl
  import kt_pkg::*;
#(
    parameter int unsigned GCL_DEPTH = 256,
    parameter bit STREAM_LIST = 1'b0  // no operations, no guard band, no HOLD
) (
    input logic        clk,
    input logic        rst_n,
    input sched_time_t now_ns,
    input logic        step,
    input logic        apply,

    // REGISTERS 0x00 TO 0x3F OF THE PORT BLOCK
    input  logic        req,
    input  logic        we,
    input  logic [ 3:0] word,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    output logic        ack,
    output logic        err,
    output logic [31:0] rdata,

    // SCHEDULE
    output logic        [NUM_CLASSES-1:0] gates,
    output logic                          hold,
    output sched_time_t                   close_time  [NUM_CLASSES],
    output sched_time_t                   window_start,
    output sched_time_t                   hold_time,
    output logic                          running,
    output logic                          error_event,
    output logic                          switch_event
);

  localparam int unsigned INDEX_W = $clog2(GCL_DEPTH);
  localparam int unsigned LENGTH_W = INDEX_W + 1;
  localparam int unsigned ADDR_W = INDEX_W + 1;
  localparam int unsigned RAM_DEPTH = 2 ** ADDR_W;
  localparam int unsigned ENTRY_W = $bits(gcl_entry_t);
  localparam int unsigned ADMIN_LENGTH_W = 9;
  localparam int unsigned BASE_SEC_HI_W = SEC_W - 32;
  localparam sched_time_t ARM_LEAD_NS = SCHED_TIME_W'(4096);
  localparam logic [GUARD_BAND_W-1:0] GUARD_BAND_RESET = GUARD_BAND_W'(384);

  // WORDS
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
  localparam int unsigned ARM_BIT = 8;
  localparam int unsigned STOP_BIT = 9;

  function automatic sched_time_t shifted(logic [SEC_W-1:0] sec, int unsigned amount);
    return SCHED_TIME_W'(sec) << amount;
  endfunction

  // REGISTER FIELDS
  logic [          NS_W-1:0] base_ns_q;
  logic [              31:0] base_sec_lo_q;
  logic [ BASE_SEC_HI_W-1:0] base_sec_hi_q;
  logic [GCL_INTERVAL_W-1:0] cycle_time_q;
  logic [ADMIN_LENGTH_W-1:0] length_q;
  logic [   NUM_CLASSES-1:0] gate_default_q;
  logic [  GUARD_BAND_W-1:0] guard_shadow_q;
  logic [  GUARD_BAND_W-1:0] guard_active_q;
  logic [       INDEX_W-1:0] entry_index_q;
  logic [GCL_INTERVAL_W-1:0] staged_interval_q;
  logic                      armed_q;
  logic                      err_past_q;
  logic                      err_config_q;
  logic                      err_busy_q;
  logic                      step_stop_q;

  // From the walker
  logic                      walker_running;
  logic                      walker_hold;
  logic [   NUM_CLASSES-1:0] walker_gates;
  logic                      oper_bank;
  logic [       INDEX_W-1:0] walker_entry;
  logic                      walker_switch;

  // REQUEST DECODE
  logic                      write;
  logic                      read;
  logic                      mapped;
  logic                      arm_write;
  logic                      stop_write;
  logic                      entry_write;
  logic                      entry_read;
  logic                      base_write;
  logic                      clear_write;

  assign write = req && we;
  assign read = req && !we;
  assign mapped = word <= ENTRY_CTL && !(STREAM_LIST && word == GUARD_BAND);
  assign arm_write = write && word == GATE_CTL && wstrb[1] && wdata[ARM_BIT];
  assign stop_write = write && word == GATE_CTL && wstrb[1] && wdata[STOP_BIT];
  assign entry_write = write && word == ENTRY_CTL && wstrb != '0 && !armed_q;
  assign entry_read = read && (word == ENTRY_INTERVAL || word == ENTRY_CTL);
  assign base_write  = write && (word == ADMIN_BASE_NS || word == ADMIN_BASE_SEC_LO ||
      word == ADMIN_BASE_SEC_HI);
  assign clear_write = write && word == GATE_STATUS && wstrb[0];

  // PLAIN REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_ns_q         <= '0;
      base_sec_lo_q     <= '0;
      base_sec_hi_q     <= '0;
      cycle_time_q      <= '0;
      length_q          <= '0;
      gate_default_q    <= '1;
      guard_shadow_q    <= GUARD_BAND_RESET;
      staged_interval_q <= '0;
    end else if (write) begin
      case (word)
        ADMIN_BASE_NS: base_ns_q <= NS_W'(strobe_merge(32'(base_ns_q), wdata, wstrb));
        ADMIN_BASE_SEC_LO: base_sec_lo_q <= strobe_merge(base_sec_lo_q, wdata, wstrb);
        ADMIN_BASE_SEC_HI:
        base_sec_hi_q <= BASE_SEC_HI_W'(strobe_merge(32'(base_sec_hi_q), wdata, wstrb));
        ADMIN_CYCLE_TIME: cycle_time_q <= strobe_merge(cycle_time_q, wdata, wstrb);
        ADMIN_LENGTH: length_q <= ADMIN_LENGTH_W'(strobe_merge(32'(length_q), wdata, wstrb));
        GATE_DEFAULT:
        gate_default_q <= NUM_CLASSES'(strobe_merge(32'(gate_default_q), wdata, wstrb));
        GUARD_BAND:
        if (!STREAM_LIST) begin
          guard_shadow_q <= GUARD_BAND_W'(strobe_merge(32'(guard_shadow_q), wdata, wstrb));
        end
        ENTRY_INTERVAL: staged_interval_q <= strobe_merge(staged_interval_q, wdata, wstrb);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_active_q <= GUARD_BAND_RESET;
    end else if (apply) begin
      guard_active_q <= guard_shadow_q;
    end
  end

  // ENTRY INDEX
  logic [INDEX_W-1:0] index_after;

  assign index_after = entry_index_q == INDEX_W'(GCL_DEPTH - 1) ? '0 : entry_index_q + INDEX_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_index_q <= '0;
    end else if (write && word == ENTRY_INDEX) begin
      entry_index_q <= INDEX_W'(strobe_merge(32'(entry_index_q), wdata, wstrb));
    end else if (entry_write) begin
      entry_index_q <= index_after;
    end
  end

  // BASE TIME
  // Seconds times 10^9 are summed from the digits of the constant, starting the cycle
  // after a base register is written: the nanoseconds less 2^18 seconds, then four pairs
  // of digits. Each term is registered, added to the low half at the next edge, and to the
  // high half one edge later with the carry of the low half.
  localparam int unsigned HALF_W = SCHED_TIME_W / 2;
  localparam logic [2:0] BASE_TERMS = 3'd5;
  logic [SEC_W-1:0] base_sec;
  logic base_start_q;
  logic [2:0] base_term_q;  // next term to load
  logic base_load_q;  // base_plus_q and base_minus_q hold a term
  logic base_high_due_q;  // the high half owes the term before
  sched_time_t base_plus;
  sched_time_t base_minus;
  sched_time_t base_plus_q;
  sched_time_t base_minus_q;
  logic [HALF_W-1:0] base_high_plus_q;
  logic [HALF_W-1:0] base_high_minus_q;
  logic [HALF_W-1:0] base_low_q;
  logic [HALF_W-1:0] base_high_q;
  logic [1:0] base_carry_q;
  logic [HALF_W+1:0] base_low_sum;
  logic base_more;
  sched_time_t base_q;
  logic base_ready;

  assign base_sec = {base_sec_hi_q, base_sec_lo_q};
  assign base_more = base_term_q != BASE_TERMS;
  assign base_ready = !base_start_q && !base_load_q && !base_high_due_q;
  assign base_q = {base_high_q, base_low_q};
  assign base_low_sum = {2'b00, base_low_q} + {2'b00, base_plus_q[HALF_W-1:0]} +
      {2'b00, ~base_minus_q[HALF_W-1:0]} + (HALF_W + 2)'(1);

  always_comb begin
    case (base_start_q ? 3'd0 : base_term_q)
      3'd0: begin
        base_plus  = SCHED_TIME_W'(base_ns_q);
        base_minus = shifted(base_sec, 18);
      end
      3'd1: begin
        base_plus  = shifted(base_sec, 30);
        base_minus = shifted(base_sec, 26);
      end
      3'd2: begin
        base_plus  = shifted(base_sec, 21);
        base_minus = shifted(base_sec, 23);
      end
      3'd3: begin
        base_plus  = shifted(base_sec, 9);
        base_minus = shifted(base_sec, 16);
      end
      default: begin
        base_plus  = shifted(base_sec, 11);
        base_minus = shifted(base_sec, 14);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_start_q    <= 1'b0;
      base_term_q     <= '0;
      base_load_q     <= 1'b0;
      base_high_due_q <= 1'b0;
    end else if (base_write || !base_ready) begin
      base_start_q    <= base_write;
      base_term_q     <= base_start_q ? 3'd1 : base_term_q + 3'(base_load_q && base_more);
      base_load_q     <= base_start_q || (base_load_q && base_more);
      base_high_due_q <= !base_start_q && base_load_q;
    end
  end

  always_ff @(posedge clk) begin
    if (base_start_q || (base_load_q && base_more)) begin
      base_plus_q  <= base_plus;
      base_minus_q <= base_minus;
    end
  end

  always_ff @(posedge clk) begin
    if (base_start_q) begin
      base_low_q  <= '0;
      base_high_q <= '0;
    end else begin
      if (base_load_q) begin
        base_low_q        <= base_low_sum[HALF_W-1:0];
        base_carry_q      <= base_low_sum[HALF_W+:2];
        base_high_plus_q  <= base_plus_q[SCHED_TIME_W-1:HALF_W];
        base_high_minus_q <= base_minus_q[SCHED_TIME_W-1:HALF_W];
      end
      if (base_high_due_q) begin
        base_high_q <= base_high_q + base_high_plus_q + ~base_high_minus_q + HALF_W'(base_carry_q);
      end
    end
  end

  // TIME LIMITS
  // The reader stops two cycles of now_lead short of what arming checks, so that no entry
  // read before an accepted arming reaches the lookahead can start at or after its base.
  // Only the arming check and the reader of an armed or running list read them, so they are
  // held while no list is armed, runs or is being armed. An ARM write moves them at its own
  // edge, and they have caught up with the time three edges later, well before the reader's
  // first read of the list.
  sched_time_t now_lead_q;
  sched_time_t read_limit_1_q;
  sched_time_t read_limit_q;
  logic        limits_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_lead_q     <= '0;
      read_limit_1_q <= '0;
      read_limit_q   <= '0;
    end else if (limits_on) begin
      now_lead_q     <= plus_lead(now_ns);
      read_limit_1_q <= now_lead_q;
      read_limit_q   <= read_limit_1_q;
    end
  end

  // ARMING AND STOP
  // An ARM write is answered once its base time is converted and the arming is decided,
  // so requests after it see the list armed.
  logic arm_wait_q;
  logic arm_decide;
  logic arm_past;
  logic arm_config;
  logic arm_busy;
  logic arm_ok;
  logic arm_accept;
  logic arm_q;
  logic stop_q;
  logic stop;

  assign arm_decide = arm_wait_q && base_ready;
  assign arm_past = base_q < now_lead_q;
  assign arm_config = cycle_time_q == '0 || length_q == '0 || length_q > ADMIN_LENGTH_W'(GCL_DEPTH);
  assign arm_busy = armed_q && !stop_q;
  assign arm_ok = arm_decide && !arm_past && !arm_config && !arm_busy;
  assign arm_accept = arm_ok && !step;
  assign stop = stop_q || step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_wait_q <= 1'b0;
      arm_q      <= 1'b0;
      stop_q     <= 1'b0;
    end else begin
      if (arm_write || arm_decide) begin
        arm_wait_q <= arm_write;
      end
      if (arm_q || arm_accept) begin
        arm_q <= arm_accept;
      end
      if (stop_q || stop_write) begin
        stop_q <= stop_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (stop || walker_switch || arm_accept) begin
      armed_q <= arm_accept;
    end
  end

  // STATUS FLAGS
  logic set_past;
  logic set_config;
  logic set_busy;
  logic set_step;
  logic [3:0] clear;
  logic event_q;

  assign set_past = arm_decide && arm_past;
  assign set_config = arm_decide && arm_config;
  assign set_busy = (arm_decide && arm_busy) ||
      (write && word == ENTRY_CTL && wstrb != '0 && armed_q);
  assign set_step = step && (walker_running || armed_q || arm_ok);
  assign clear = clear_write ? wdata[7:4] : 4'b0000;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_past_q   <= 1'b0;
      err_config_q <= 1'b0;
      err_busy_q   <= 1'b0;
      step_stop_q  <= 1'b0;
    end else if (set_past || set_config || set_busy || set_step || clear_write) begin
      err_past_q   <= set_past || (err_past_q && !clear[0]);
      err_config_q <= set_config || (err_config_q && !clear[1]);
      err_busy_q   <= set_busy || (err_busy_q && !clear[2]);
      step_stop_q  <= set_step || (step_stop_q && !clear[3]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q <= 1'b0;
    end else if (event_q || set_past || set_config || set_busy || set_step) begin
      event_q <= set_past || set_config || set_busy || set_step;
    end
  end

  // LIST RAM
  logic ram_read;
  logic [ADDR_W-1:0] ram_read_addr;
  gcl_entry_t ram_data;
  gcl_entry_t write_entry;

  assign write_entry.op       = STREAM_LIST ? GCL_SET_GATES : gcl_op_e'(wdata[9:8]);
  assign write_entry.gates    = wdata[NUM_CLASSES-1:0];
  assign write_entry.interval = staged_interval_q;

  kt_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk       (clk),
      .read      (ram_read),
      .read_addr (ram_read_addr),
      .read_data (ram_data),
      .write     (entry_write),
      .write_addr({!oper_bank, entry_index_q}),
      .write_data(write_entry)
  );

  // ZERO INTERVALS
  // One bit per entry beside the RAM, so that the lookahead skips these entries unread. The
  // bit is written one cycle after its entry, from registers, to keep the request decode off
  // the enables of all the bits. No ARM can reach the lookahead in that cycle.
  logic                 zero_write_q;
  logic [   ADDR_W-1:0] zero_addr_q;
  logic                 zero_value_q;
  logic [RAM_DEPTH-1:0] entry_zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_write_q <= 1'b0;
    end else if (entry_write || zero_write_q) begin
      zero_write_q <= entry_write;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_write) begin
      zero_addr_q  <= {!oper_bank, entry_index_q};
      zero_value_q <= staged_interval_q == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (zero_write_q) begin
      entry_zero_q[zero_addr_q] <= zero_value_q;
    end
  end

  // ENTRY READS
  logic host_read_q;
  logic host_data_q;
  logic host_grant;
  logic entry_ctl_q;  // the read is of ENTRY_CTL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_read_q <= 1'b0;
      host_data_q <= 1'b0;
    end else begin
      if (entry_read || host_grant) begin
        host_read_q <= entry_read;
      end
      if (host_data_q || host_grant) begin
        host_data_q <= host_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_read) begin
      entry_ctl_q <= word == ENTRY_CTL;
    end
  end

  // LOOKAHEAD AND WALKER
  logic [1:0] head_valid;
  logic [1:0] head_reached;
  sched_time_t head_start[2];
  logic [NUM_CLASSES-1:0] head_gates[2];
  logic [1:0] head_op[2];
  logic [1:0] head_first;
  logic [1:0] head_keep;
  logic [1:0] head_bank;
  logic [INDEX_W-1:0] head_index[2];
  logic [1:0] pop;
  logic list_on;

  assign limits_on = arm_write || arm_wait_q || arm_q || armed_q || list_on;
  logic in_window;
  sched_time_t window_begin;
  logic next_hold_valid;
  sched_time_t next_hold_time;

  kt_egress_sched_lookahead #(
      .GCL_DEPTH(GCL_DEPTH)
  ) u_lookahead (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_ns         (now_ns),
      .read_limit     (read_limit_q),
      .stop           (stop),
      .limits_on      (limits_on),
      .arm            (arm_q),
      .arm_bank       (!oper_bank),
      .arm_base       (base_q),
      .arm_cycle      (cycle_time_q),
      .arm_length     (LENGTH_W'(length_q)),
      .ram_read       (ram_read),
      .ram_addr       (ram_read_addr),
      .ram_data       (ram_data),
      .host_read      (host_read_q),
      .host_addr      ({!oper_bank, entry_index_q}),
      .host_grant     (host_grant),
      .entry_zero     (entry_zero_q),
      .head_valid     (head_valid),
      .head_reached   (head_reached),
      .head_start     (head_start),
      .head_gates     (head_gates),
      .head_op        (head_op),
      .head_first     (head_first),
      .head_keep      (head_keep),
      .head_bank      (head_bank),
      .head_index     (head_index),
      .pop            (pop),
      .in_window      (in_window),
      .window_begin   (window_begin),
      .guard_band     (guard_active_q),
      .list_on        (list_on),
      .close_time     (close_time),
      .window_start   (window_start),
      .hold_time      (hold_time),
      .next_hold_valid(next_hold_valid),
      .next_hold_time (next_hold_time)
  );

  kt_egress_sched_walker #(
      .GCL_DEPTH(GCL_DEPTH)
  ) u_walker (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_ns         (now_ns),
      .stop           (stop),
      .gate_default   (gate_default_q),
      .head_valid     (head_valid),
      .head_reached   (head_reached),
      .head_start     (head_start),
      .head_gates     (head_gates),
      .head_op        (head_op),
      .head_first     (head_first),
      .head_keep      (head_keep),
      .head_bank      (head_bank),
      .head_index     (head_index),
      .pop            (pop),
      .list_on        (list_on),
      .next_hold_valid(next_hold_valid),
      .next_hold_time (next_hold_time),
      .running        (walker_running),
      .gates          (walker_gates),
      .hold           (walker_hold),
      .in_window      (in_window),
      .window_begin   (window_begin),
      .oper_bank      (oper_bank),
      .entry          (walker_entry),
      .switch_event   (walker_switch)
  );

  // ANSWER
  logic [31:0] status_value;
  logic [31:0] read_value;
  logic answer;
  logic ack_q;
  logic err_q;
  logic [31:0] rdata_q;

  always_comb begin
    status_value        = '0;
    status_value[0]     = walker_running;
    status_value[1]     = armed_q;
    status_value[2]     = oper_bank;
    status_value[3]     = !STREAM_LIST && walker_hold;
    status_value[4]     = err_past_q;
    status_value[5]     = err_config_q;
    status_value[6]     = err_busy_q;
    status_value[7]     = step_stop_q;
    status_value[8+:8]  = 8'(walker_entry);
    status_value[16+:8] = walker_gates;
  end

  always_comb begin
    case (word)
      GATE_STATUS: read_value = status_value;
      ADMIN_BASE_NS: read_value = 32'(base_ns_q);
      ADMIN_BASE_SEC_LO: read_value = base_sec_lo_q;
      ADMIN_BASE_SEC_HI: read_value = 32'(base_sec_hi_q);
      ADMIN_CYCLE_TIME: read_value = cycle_time_q;
      ADMIN_LENGTH: read_value = 32'(length_q);
      GATE_DEFAULT: read_value = 32'(gate_default_q);
      GUARD_BAND: read_value = 32'(guard_shadow_q);
      ENTRY_INDEX: read_value = 32'(entry_index_q);
      default: read_value = '0;
    endcase
  end

  // Requests answered at once are all but ARM and the entry reads.
  assign answer = (req && !arm_write && !entry_read) || arm_decide || host_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
    end else if (answer || ack_q) begin
      ack_q <= answer;
      err_q <= req && !mapped;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      rdata_q <= mapped ? read_value : '0;
    end else if (host_data_q) begin
      rdata_q <= entry_ctl_q ? 32'({2'(ram_data.op), ram_data.gates}) : ram_data.interval;
    end else if (arm_decide) begin
      rdata_q <= '0;
    end
  end

  assign ack          = ack_q;
  assign err          = err_q;
  assign rdata        = rdata_q;
  assign gates        = walker_gates;
  assign hold         = !STREAM_LIST && walker_hold;
  assign running      = walker_running;
  assign error_event  = event_q;
  assign switch_event = walker_switch;

  // ARITHMETIC
  // ARM_LEAD_NS is a single bit, so the lead is an increment of the bits above it, which
  // the parallel prefix reduces to a prefix of their ANDs instead of a ripple of 52 bits.
  function automatic sched_time_t plus_lead(sched_time_t value);
    localparam int unsigned LEAD_BIT = $clog2(ARM_LEAD_NS);
    localparam int unsigned UPPER_W = SCHED_TIME_W - LEAD_BIT;
    logic [UPPER_W-1:0] upper;
    upper = UPPER_W'(kt_egress_sched_pkg::prefix_add(
                     kt_egress_sched_pkg::prefix_t'(value[SCHED_TIME_W-1:LEAD_BIT]), '0, 1'b1));
    return {upper, value[LEAD_BIT-1:0]};
  endfunction

endmodule

// Checker of a port's gate control list: answers, buffer order, read limit and idle state.
module kt_egress_sched_gcl_chk
  import kt_pkg::*;
#(
    parameter int unsigned COUNT_W = $clog2(LOOKAHEAD_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic ack,
    input logic [COUNT_W-1:0] count,
    input logic [1:0] pop,
    input logic [1:0] applied,  // slots at the head applied and not yet removed
    input logic push,
    input sched_time_t push_start,
    input logic reader_armed,
    input sched_time_t armed_base,
    input sched_time_t slot_start[LOOKAHEAD_ENTRIES],
    input logic reader_read,
    input logic read_data,  // the entry that the reader read is on the RAM output
    input logic [GCL_INTERVAL_W-1:0] read_interval,
    input logic read_bank,
    input logic entry_write,
    input logic write_bank,
    input logic running,
    input logic list_on,
    input logic [NUM_CLASSES-1:0] gates,
    input logic [NUM_CLASSES-1:0] gate_default,
    input logic hold
);

  // ANSWERS
  // One request at a time, answered one to eight cycles after it.
  localparam int unsigned ACK_LIMIT = 8;
  logic       waiting_q;
  logic [3:0] age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      age_q     <= '0;
    end else begin
      if (req || ack) begin
        waiting_q <= req;
      end
      age_q <= req ? 4'd1 : waiting_q ? age_q + 4'd1 : '0;
    end
  end

  a_ack_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> waiting_q)
  else $error("answer without a request");

  a_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q |-> age_q <= 4'(ACK_LIMIT))
  else $error("request not answered within %0d cycles", ACK_LIMIT);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> !waiting_q || ack)
  else $error("request while another is open");

  // BUFFER
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(LOOKAHEAD_ENTRIES));

  a_pop :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(pop) + COUNT_W'(applied) <= count)
  else $error("%0d entries applied from a buffer of %0d with %0d applied", pop, count, applied);

  for (genvar slot = 0; slot + 1 < LOOKAHEAD_ENTRIES; slot++) begin : gen_order
    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(slot + 1) < count |-> slot_start[slot] < slot_start[slot+1])
    else $error("buffered starts out of order at slot %0d", slot);
  end

  // Every entry buffered while a list is armed starts before its base time.
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && reader_armed |-> push_start < armed_base)
  else $error("entry at %0d buffered behind the armed base %0d", push_start, armed_base);

  // Entries of interval zero are skipped without a read.
  a_read_interval :
  assert property (@(posedge clk) disable iff (!rst_n) read_data |-> read_interval != '0)
  else $error("the lookahead read an entry of interval zero");

  // The list being read and the bank being written are never the same.
  a_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_read && entry_write |-> read_bank != write_bank)
  else $error("entry write to the bank that the lookahead reads");

  // IDLE STATE
  a_default_gates :
  assert property (@(posedge clk) disable iff (!rst_n) !running && $past(
      rst_n
  ) |-> gates == $past(
      gate_default
  ))
  else $error("gates %02x while no list runs, GATE_DEFAULT %02x", gates, $past(gate_default));

  a_idle_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> $past(list_on))
  else $error("scheduled HOLD while no list runs or is armed");

endmodule

bind kt_egress_sched_gcl kt_egress_sched_gcl_chk u_gcl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (req),
    .ack          (ack),
    .count        (u_lookahead.count_q),
    .pop          (u_lookahead.pop),
    .applied      (u_lookahead.applied_q),
    .push         (u_lookahead.push),
    .push_start   (u_lookahead.start_q),
    .reader_armed (u_lookahead.armed_q),
    .armed_base   (u_lookahead.armed_base_q),
    .slot_start   (u_lookahead.slot_start),
    .reader_read  (u_lookahead.reader_read),
    .read_data    (u_lookahead.data_q),
    .read_interval(ram_data.interval),
    .read_bank    (u_lookahead.bank_q),
    .entry_write  (entry_write),
    .write_bank   (!oper_bank),
    .running      (walker_running),
    .list_on      (list_on),
    .gates        (gates),
    .gate_default (gate_default_q),
    .hold         (hold)
);

// Host command sequencer of the forwarding database, feeding the write engine.
module kt_fdb_host
  import kt_pkg::*;
  import kt_fdb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 6
) (
    input logic core_clk,
    input logic core_rst_n,
    input logic ready,

    // COMMAND FROM THE REGISTERS
    input logic                      cmd_start,
    input command_e                  cmd_code,
    input logic     [LOCATION_W-1:0] cmd_location,
    input row_t                      cmd_row,
    input logic     [    PORT_W-1:0] cmd_port,
    input entry_t                    staged,

    // ENGINE
    output logic                     host_valid,
    output op_t                      host_op,
    input  logic                     host_load,
    input  logic                     decided,
    input  result_e                  decided_code,
    input  logic    [LOCATION_W-1:0] decided_location,
    input  row_t                     decided_row,
    input  entry_t                   decided_entry,
    input  logic                     decided_age,
    input  logic                     writes_pending,

    // STATUS AND RESULT
    output logic                     busy,
    output logic                     done,
    output logic                     finished,
    output result_e                  result_code,
    output logic    [LOCATION_W-1:0] result_location,
    output row_t                     result_row,
    output entry_t                   result_entry,
    output logic                     result_age
);

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_LOAD,
    HOST_WAIT,
    HOST_SETTLE  // result known, entry writes still waiting for the RAM
  } host_state_e;

  host_state_e                  state;
  command_e                     code;
  logic        [LOCATION_W-1:0] location;
  row_t                         row;
  logic        [    PORT_W-1:0] port;
  // The staged valid bit is always set, so commits write valid entries.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                       entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         command_ok;
  logic                         take;
  logic                         flush;
  logic                         read_ok;
  logic                         ready_q;  // the engine's ready, a cycle late

  // COMMAND CHECK
  assign read_ok = cmd_location < LOCATION_CAM ||
                   (cmd_location == LOCATION_CAM && 32'(cmd_row) < CAM_DEPTH);

  always_comb begin
    unique case (cmd_code)
      CMD_COMMIT, CMD_DELETE, CMD_LOOKUP, CMD_FLUSH_ALL: command_ok = 1'b1;
      CMD_FLUSH_PORT: command_ok = 32'(cmd_port) < NUM_PORTS;
      CMD_READ: command_ok = read_ok;
      default: command_ok = 1'b0;
    endcase
  end

  assign take  = cmd_start && state == HOST_IDLE && ready_q;
  assign flush = code == CMD_FLUSH_ALL || code == CMD_FLUSH_PORT;

  // SEQUENCE
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      state <= HOST_IDLE;
    end else begin
      unique case (state)
        HOST_IDLE: begin
          if (take && command_ok) begin
            state <= HOST_LOAD;
          end
        end
        HOST_LOAD: begin
          if (host_load && (!flush || row == row_t'(NUM_ROWS - 1))) begin
            state <= HOST_WAIT;
          end
        end
        HOST_WAIT: begin
          if (decided) begin
            state <= HOST_SETTLE;
          end
        end
        HOST_SETTLE: begin
          if (!writes_pending) begin
            state <= HOST_IDLE;
          end
        end
        default: state <= HOST_IDLE;
      endcase
    end
  end

  always_ff @(posedge core_clk) begin
    if (take) begin
      code     <= cmd_code;
      location <= cmd_location;
      port     <= cmd_port;
      entry    <= staged;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      ready_q <= 1'b0;
    end else if (ready != ready_q) begin
      ready_q <= ready;
    end
  end

  // A flush walks the rows, one operation each.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      row <= '0;
    end else if (take || host_load) begin
      if (take) begin
        row <= (cmd_code == CMD_READ) ? cmd_row : '0;
      end else begin
        row <= row + 1'b1;
      end
    end
  end

  // OPERATION
  assign host_valid = state == HOST_LOAD;

  always_comb begin
    host_op           = '0;
    host_op.mac       = entry.mac;
    host_op.vid       = entry.vid;
    host_op.dest      = entry.dest;
    host_op.is_static = entry.is_static;
    host_op.location  = location;
    host_op.ready     = 1'b1;
    host_op.rows      = key_rows(entry.mac, entry.vid);
    unique case (code)
      CMD_COMMIT: host_op.kind = OP_COMMIT;
      CMD_DELETE: host_op.kind = OP_DELETE;
      CMD_LOOKUP: host_op.kind = OP_FIND;
      CMD_READ: begin
        host_op.kind = OP_READ;
        host_op.rows = {NUM_WAYS{row}};
      end
      default: begin
        host_op.kind      = OP_FLUSH;
        host_op.flush_all = code == CMD_FLUSH_ALL;
        host_op.dest      = port_mask_t'(1) << port;
        host_op.last      = row == row_t'(NUM_ROWS - 1);
        host_op.rows      = {NUM_WAYS{row}};
      end
    endcase
  end

  // RESULT
  // A command finishes once its writes have reached the table, so a lookup after it
  // sees the new entry. BUSY clears and DONE sets in that same cycle.
  result_e                  held_code;
  logic    [LOCATION_W-1:0] held_location;
  row_t                     held_row;
  entry_t                   held_entry;
  logic                     held_age;
  logic                     finish;

  assign busy   = state != HOST_IDLE || !ready_q;
  assign finish = (state == HOST_SETTLE && !writes_pending) || (take && !command_ok);

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      done <= 1'b0;
    end else if (finish || take) begin
      done <= finish;
    end
  end

  // The event pulse comes with DONE rather than a cycle ahead of it, to keep the
  // command decode off the register block's event flops.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      finished <= 1'b0;
    end else if (finish || finished) begin
      finished <= finish;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      held_code     <= RESULT_NONE;
      held_location <= '0;
      held_row      <= '0;
      held_entry    <= '0;
      held_age      <= 1'b0;
    end else if (decided || take) begin
      held_code     <= decided ? decided_code : command_ok ? RESULT_NONE : RESULT_BAD_COMMAND;
      held_location <= decided ? decided_location : '0;
      held_row      <= decided ? decided_row : '0;
      held_entry    <= decided ? decided_entry : '0;
      held_age      <= decided && decided_age;
    end
  end

  // The decision is known before its entry write has left the queue, so the result
  // reads as zero until DONE sets.
  assign result_code     = done ? held_code : RESULT_NONE;
  assign result_location = done ? held_location : '0;
  assign result_row      = done ? held_row : '0;
  assign result_entry    = done ? held_entry : '0;
  assign result_age      = done && held_age;

endmodule

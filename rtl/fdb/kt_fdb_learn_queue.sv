// Learn request queue of the forwarding database, dropping requests that find it full.
module kt_fdb_learn_queue
  import kt_pkg::*;
  import kt_fdb_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input  logic              push,
    input  mac_t              push_mac,
    input  vid_t              push_vid,
    input  logic [PORT_W-1:0] push_port,
    output logic              drop,

    output logic              head_valid,
    output mac_t              head_mac,
    output vid_t              head_vid,
    output logic [PORT_W-1:0] head_port,
    output logic              next_valid,  // a second request waits behind the head
    output mac_t              next_mac,
    output vid_t              next_vid,
    output logic [PORT_W-1:0] next_port,
    input  logic              pop
);

  localparam int unsigned POINTER_W = $clog2(LEARN_DEPTH);

  typedef struct packed {
    mac_t              mac;
    vid_t              vid;
    logic [PORT_W-1:0] port;
  } request_t;

  request_t                 slots         [LEARN_DEPTH];
  logic     [POINTER_W-1:0] write_pointer;
  logic     [POINTER_W-1:0] read_pointer;
  logic     [  POINTER_W:0] fill;
  logic                     full;
  logic                     accept;

  // The engine takes the head a cycle before its registered pop arrives, so a head
  // that is being popped no longer counts as waiting.
  assign full   = fill == (POINTER_W + 1)'(LEARN_DEPTH) && !pop;
  assign accept = push && !full;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      write_pointer <= '0;
    end else if (accept) begin
      write_pointer <= write_pointer + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      read_pointer <= '0;
    end else if (pop) begin
      read_pointer <= read_pointer + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      fill <= '0;
    end else if (accept != pop) begin
      fill <= accept ? fill + 1'b1 : fill - 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (accept) begin
      slots[write_pointer] <= '{mac: push_mac, vid: push_vid, port: push_port};
    end
  end

  // DROPS
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      drop <= 1'b0;
    end else if (push || drop) begin
      drop <= push && full;
    end
  end

  assign head_valid = fill != '0;
  assign head_mac   = slots[read_pointer].mac;
  assign head_vid   = slots[read_pointer].vid;
  assign head_port  = slots[read_pointer].port;

  // The engine's pop is registered, so it takes the second request while the head's
  // pop is on its way.
  logic [POINTER_W-1:0] next_pointer;

  assign next_pointer = read_pointer + 1'b1;
  assign next_valid   = fill > (POINTER_W + 1)'(1);
  assign next_mac     = slots[next_pointer].mac;
  assign next_vid     = slots[next_pointer].vid;
  assign next_port    = slots[next_pointer].port;

endmodule

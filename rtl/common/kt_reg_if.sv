// Register bus from the host unit to one unit window.
interface kt_reg_if;
  import kt_pkg::*;

  logic                     req;     // one cycle; the next comes after ack or time-out
  logic                     we;
  logic [REG_OFFSET_W-1:0]  addr;    // byte offset, 32-bit aligned
  logic [31:0]              wdata;
  logic [3:0]               wstrb;
  logic                     tag;     // with req; toggles on every request to this window
  logic                     ack;     // one cycle, at least one cycle after req
  logic                     err;     // with ack
  logic [31:0]              rdata;   // with ack
  logic                     ack_tag; // with ack, the tag of the request answered
  logic                     apply;   // configuration change: shadow copies become active
  logic [3:0]               events;  // unit: interrupt event pulses

  modport host(output req, output we, output addr, output wdata, output wstrb, output tag,
               input ack, input err, input rdata, input ack_tag, output apply, input events);
  modport unit(input req, input we, input addr, input wdata, input wstrb, input tag,
               output ack, output err, output rdata, output ack_tag, input apply,
               output events);
endinterface

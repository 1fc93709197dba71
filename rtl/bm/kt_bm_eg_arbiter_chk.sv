// Checker of the read arbiter: one grant per cycle, grants requested, urgent waits bounded.
module kt_bm_eg_arbiter_chk #(
    parameter int unsigned NUM_STREAMS = 13
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_STREAMS-1:0] request,
    input logic [NUM_STREAMS-1:0] urgent,
    input logic [NUM_STREAMS-1:0] grant,
    input logic                   grant_valid
);

  // Round robin over the port streams, so each other one is granted at most once first.
  localparam int unsigned URGENT_WAIT = NUM_STREAMS - 1;

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && (grant_valid == |grant));

  a_urgent_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (urgent & ~request) == '0);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~$past(request)) == '0);

  for (genvar stream = 0; stream < NUM_STREAMS - 1; stream++) begin : g_stream
    a_urgent_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        (urgent[stream] && !grant[stream]) |->
        ##[1:URGENT_WAIT] (grant[stream] || !urgent[stream]))
    else $error("urgent read of stream %0d waited more than %0d cycles", stream, URGENT_WAIT);
  end

endmodule

bind kt_bm_eg_arbiter kt_bm_eg_arbiter_chk #(
    .NUM_STREAMS(NUM_STREAMS)
) u_arbiter_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .urgent     (urgent),
    .grant      (grant_q),
    .grant_valid(grant_valid_q)
);

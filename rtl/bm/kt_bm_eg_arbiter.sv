// Read arbiter of the egress streams, express streams first and round robin within each group.
module kt_bm_eg_arbiter #(
    parameter  int unsigned NUM_STREAMS = 13,
    parameter  int unsigned NUM_BANKS   = 4,
    localparam int unsigned INDEX_W     = $clog2(NUM_STREAMS)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_STREAMS-1:0] request,
    input logic [NUM_BANKS-1:0] request_bank[NUM_STREAMS],
    input logic hold,  // grant nothing this cycle
    output logic grant_valid,  // registered, the read is issued in this cycle
    output logic [INDEX_W-1:0] grant_index,
    output logic [NUM_STREAMS-1:0] grant,
    output logic [NUM_BANKS-1:0] next_bank  // data bank of the grant of the next cycle
);

  // Even streams below the CPU stream are express.
  function automatic logic [NUM_STREAMS-1:0] express_set();
    logic [NUM_STREAMS-1:0] set;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      set[stream] = ((stream & 1) == 0) && (stream != NUM_STREAMS - 1);
    end
    return set;
  endfunction

  localparam logic [NUM_STREAMS-1:0] EXPRESS = express_set();

  logic [NUM_STREAMS-1:0] grant_q;
  logic [    INDEX_W-1:0] grant_index_q;
  logic                   grant_valid_q;
  logic [NUM_STREAMS-1:0] express_after_q;  // streams after the last express grant
  logic [NUM_STREAMS-1:0] other_after_q;

  logic [NUM_STREAMS-1:0] open_request;
  logic [NUM_STREAMS-1:0] group;
  logic [NUM_STREAMS-1:0] after;
  logic [NUM_STREAMS-1:0] upper;
  logic                   pick_express;
  logic                   pick_valid;
  logic [NUM_STREAMS-1:0] pick_set;
  logic [NUM_STREAMS-1:0] pick_one;
  logic [    INDEX_W-1:0] pick_index;
  logic [NUM_STREAMS-1:0] pick_after;
  logic [  NUM_BANKS-1:0] pick_bank;

  // A stream granted last cycle is issuing now and has not updated its request yet.
  assign open_request = hold ? '0 : request & ~grant_q;
  assign pick_express = |(open_request & EXPRESS);
  assign group        = open_request & (pick_express ? EXPRESS : ~EXPRESS);
  assign after        = pick_express ? express_after_q : other_after_q;
  assign upper        = group & after;
  assign pick_valid   = |group;

  // LOWEST REQUEST AFTER THE POINTER, ELSE LOWEST
  assign pick_set     = (|upper) ? upper : group;
  assign pick_one     = pick_set & ~(pick_set - NUM_STREAMS'(1));

  always_comb begin
    pick_index = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (pick_one[stream]) pick_index |= INDEX_W'(stream);
    end
  end

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      pick_after[stream] = INDEX_W'(stream) > pick_index;
    end
  end

  // The data bank of the grant leaves before the grant register, and the write steering
  // registers it, so that it starts from a flop and not from the read cell select.
  always_comb begin
    pick_bank = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (pick_one[stream]) pick_bank |= request_bank[stream];
    end
  end

  // GRANT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_q   <= 1'b0;
      grant_q         <= '0;
      express_after_q <= '1;
      other_after_q   <= '1;
    end else begin
      if (pick_valid || grant_valid_q) begin
        grant_valid_q <= pick_valid;
        grant_q       <= pick_valid ? (NUM_STREAMS'(1) << pick_index) : '0;
      end
      if (pick_valid && pick_express) begin
        express_after_q <= pick_after;
      end
      if (pick_valid && !pick_express) begin
        other_after_q <= pick_after;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      grant_index_q <= pick_index;
    end
  end

  assign grant_valid = grant_valid_q;
  assign grant_index = grant_index_q;
  assign grant       = grant_q;
  assign next_bank   = pick_valid ? pick_bank : '0;

endmodule

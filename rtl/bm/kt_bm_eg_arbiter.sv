// Read arbiter of the egress streams, urgent reads before express ones and express before the rest.
module kt_bm_eg_arbiter #(
    parameter  int unsigned NUM_STREAMS = 13,
    parameter  int unsigned NUM_BANKS   = 4,
    localparam int unsigned INDEX_W     = $clog2(NUM_STREAMS)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_STREAMS-1:0] request,
    input logic [NUM_STREAMS-1:0] request_urgent,  // started frame short of cells
    input logic [NUM_BANKS-1:0] request_bank[NUM_STREAMS],
    input logic hold,  // grant only an urgent request this cycle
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
  localparam logic [NUM_STREAMS-1:0] PORT_STREAMS = NUM_STREAMS'((1 << (NUM_STREAMS - 1)) - 1);

  logic [NUM_STREAMS-1:0] grant_q;
  logic [    INDEX_W-1:0] grant_index_q;
  logic                   grant_valid_q;
  logic [NUM_STREAMS-1:0] urgent_after_q;  // streams after the last urgent grant
  logic [NUM_STREAMS-1:0] express_after_q;
  logic [NUM_STREAMS-1:0] other_after_q;

  logic [NUM_STREAMS-1:0] urgent;  // the CPU stream has no wire and is never urgent
  logic [NUM_STREAMS-1:0] open_request;
  logic [NUM_STREAMS-1:0] open_urgent;
  logic [NUM_STREAMS-1:0] group;
  logic [NUM_STREAMS-1:0] after;
  logic [NUM_STREAMS-1:0] upper;
  logic                   pick_urgent;
  logic                   pick_express;
  logic                   pick_valid;
  logic [NUM_STREAMS-1:0] pick_set;
  logic [NUM_STREAMS-1:0] pick_one;
  logic [    INDEX_W-1:0] pick_index;
  logic [NUM_STREAMS-1:0] pick_after;
  logic [  NUM_BANKS-1:0] pick_bank;

  // A stream granted last cycle is issuing now and has not updated its request yet. A hold
  // for a free of a held cell leaves urgent reads alone, so that their wait is bounded by
  // the other urgent streams only.
  assign urgent       = request_urgent & PORT_STREAMS;
  assign open_request = request & ~grant_q & (hold ? urgent : '1);
  assign open_urgent  = open_request & urgent;
  assign pick_urgent  = |open_urgent;
  assign pick_express = |(open_request & EXPRESS);

  // LEVEL
  always_comb begin
    if (pick_urgent) begin
      group = open_urgent;
      after = urgent_after_q;
    end else if (pick_express) begin
      group = open_request & EXPRESS;
      after = express_after_q;
    end else begin
      group = open_request & ~EXPRESS;
      after = other_after_q;
    end
  end

  assign upper      = group & after;
  assign pick_valid = |group;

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
      urgent_after_q  <= '1;
      express_after_q <= '1;
      other_after_q   <= '1;
    end else begin
      if (pick_valid || grant_valid_q) begin
        grant_valid_q <= pick_valid;
        grant_q       <= pick_valid ? (NUM_STREAMS'(1) << pick_index) : '0;
      end
      if (pick_urgent) begin
        urgent_after_q <= pick_after;
      end
      if (pick_valid && !pick_urgent && pick_express) begin
        express_after_q <= pick_after;
      end
      if (pick_valid && !pick_urgent && !pick_express) begin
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

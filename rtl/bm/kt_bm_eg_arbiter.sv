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
  logic [NUM_STREAMS-1:0] open_express;
  logic [NUM_STREAMS-1:0] open_other;
  logic [NUM_STREAMS-1:0] group;
  logic [NUM_STREAMS-1:0] after;
  logic [NUM_STREAMS-1:0] upper;
  logic                   pick_urgent;
  logic                   pick_express;
  logic                   pick_valid;
  logic [NUM_STREAMS-1:0] pick_set;
  logic [NUM_STREAMS-1:0] pick_one;
  logic [    INDEX_W-1:0] pick_index;
  logic [  NUM_BANKS-1:0] pick_bank;
  logic [NUM_STREAMS-1:0] urgent_next;
  logic [NUM_STREAMS-1:0] express_next;
  logic [NUM_STREAMS-1:0] other_next;

  // Streams above the lowest request after the pointer, or above the lowest request.
  function automatic logic [NUM_STREAMS-1:0] next_after(input logic [NUM_STREAMS-1:0] set,
                                                        input logic [NUM_STREAMS-1:0] pointer);
    logic [NUM_STREAMS-1:0] first_set;
    first_set = (|(set & pointer)) ? (set & pointer) : set;
    return ~(first_set ^ (first_set - NUM_STREAMS'(1)));
  endfunction

  // A stream granted last cycle is issuing now and has not updated its request yet. A hold
  // for a free of a held cell leaves urgent reads alone, so that their wait is bounded by
  // the other urgent streams only.
  assign urgent       = request_urgent & PORT_STREAMS;
  assign open_request = request & ~grant_q & (hold ? urgent : '1);
  assign open_urgent  = open_request & urgent;
  assign open_express = open_request & EXPRESS;
  assign open_other   = open_request & ~EXPRESS;
  assign pick_urgent  = |open_urgent;
  assign pick_express = |open_express;

  // LEVEL
  always_comb begin
    if (pick_urgent) begin
      group = open_urgent;
      after = urgent_after_q;
    end else if (pick_express) begin
      group = open_express;
      after = express_after_q;
    end else begin
      group = open_other;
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

  // NEXT POINTERS
  // Each level finds its own pick from its own pointer, beside the level choice, so that
  // the pointers do not wait for the single picker.
  assign urgent_next  = next_after(open_urgent, urgent_after_q);
  assign express_next = next_after(open_express, express_after_q);
  assign other_next   = next_after(open_other, other_after_q);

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
      grant_valid_q <= 1'b0;
      grant_q       <= '0;
    end else if (pick_valid || grant_valid_q) begin
      grant_valid_q <= pick_valid;
      grant_q       <= pick_one;
    end
  end

  // POINTERS
  // The pointers are cleared by a registered copy of the reset, so that the core reset,
  // which reaches its last flops late through its tree, ends at one flop here and not at
  // the pointer enables. They thus clear a cycle after the grant register, and no stream
  // requests in the first cycle after a reset.
  logic local_rst_n_q;

  // Always enabled: a copy of the reset
  always_ff @(posedge clk) begin
    local_rst_n_q <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!local_rst_n_q) begin
      urgent_after_q  <= '1;
      express_after_q <= '1;
      other_after_q   <= '1;
    end else begin
      if (pick_urgent) begin
        urgent_after_q <= urgent_next;
      end
      if (pick_valid && !pick_urgent && pick_express) begin
        express_after_q <= express_next;
      end
      if (pick_valid && !pick_urgent && !pick_express) begin
        other_after_q <= other_next;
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

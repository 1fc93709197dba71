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

  localparam int unsigned NUM_LEVELS = 3;
  localparam int unsigned URGENT = 0;
  localparam int unsigned EXPRESS = 1;
  localparam int unsigned OTHER = 2;

  // Even streams below the CPU stream are express.
  function automatic logic [NUM_STREAMS-1:0] express_set();
    logic [NUM_STREAMS-1:0] set;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      set[stream] = ((stream & 1) == 0) && (stream != NUM_STREAMS - 1);
    end
    return set;
  endfunction

  localparam logic [NUM_STREAMS-1:0] EXPRESS_STREAMS = express_set();
  localparam logic [NUM_STREAMS-1:0] PORT_STREAMS = NUM_STREAMS'((1 << (NUM_STREAMS - 1)) - 1);

  logic [NUM_STREAMS-1:0] grant_q;
  logic [    INDEX_W-1:0] grant_index_q;
  logic                   grant_valid_q;
  logic [NUM_STREAMS-1:0] after_q       [NUM_LEVELS];  // streams after the level's last grant

  logic [NUM_STREAMS-1:0] urgent;  // the CPU stream has no wire and is never urgent
  logic [NUM_STREAMS-1:0] open_request;
  logic [NUM_STREAMS-1:0] group         [NUM_LEVELS];
  logic [NUM_STREAMS-1:0] upper         [NUM_LEVELS];
  logic [NUM_STREAMS-1:0] first_set     [NUM_LEVELS];
  logic [NUM_STREAMS-1:0] first_one     [NUM_LEVELS];
  logic [  NUM_BANKS-1:0] first_bank    [NUM_LEVELS];
  logic                   pick_urgent;
  logic                   pick_express;
  logic                   pick_valid;
  logic [NUM_STREAMS-1:0] pick_one;
  logic [    INDEX_W-1:0] pick_index;
  logic [NUM_STREAMS-1:0] pick_after;

  // A stream granted last cycle is issuing now and has not updated its request yet. A hold
  // for a free of a held cell leaves urgent reads alone, so that their wait is bounded by
  // the other urgent streams only.
  assign urgent = request_urgent & PORT_STREAMS;
  assign open_request = request & ~grant_q & (hold ? urgent : '1);
  assign group[URGENT] = open_request & urgent;
  assign group[EXPRESS] = open_request & EXPRESS_STREAMS;
  assign group[OTHER] = open_request & ~EXPRESS_STREAMS;
  assign pick_urgent = |group[URGENT];
  assign pick_express = |group[EXPRESS];
  assign pick_valid = |open_request;

  // LOWEST REQUEST AFTER THE POINTER, ELSE LOWEST, IN EACH LEVEL
  // Each level has its own picker and the level is chosen after them, which keeps the
  // choice off the carry chain of the pickers.
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    assign upper[level] = group[level] & after_q[level];
    assign first_set[level] = (|upper[level]) ? upper[level] : group[level];
    assign first_one[level] = first_set[level] &
        ~(first_set[level] - NUM_STREAMS'(1));

    always_comb begin
      first_bank[level] = '0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (first_one[level][stream]) first_bank[level] |= request_bank[stream];
      end
    end
  end

  // LEVEL
  assign pick_one = pick_urgent ? first_one[URGENT] :
      pick_express ? first_one[EXPRESS] : first_one[OTHER];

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

  // GRANT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_q       <= '0;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        after_q[level] <= '1;
      end
    end else begin
      if (pick_valid || grant_valid_q) begin
        grant_valid_q <= pick_valid;
        grant_q       <= pick_one;
      end
      if (pick_urgent) begin
        after_q[URGENT] <= pick_after;
      end
      if (!pick_urgent && pick_express) begin
        after_q[EXPRESS] <= pick_after;
      end
      if (pick_valid && !pick_urgent && !pick_express) begin
        after_q[OTHER] <= pick_after;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      grant_index_q <= pick_index;
    end
  end

  // The data bank of the grant leaves before the grant register, and the write steering
  // registers it, so that it starts from a flop and not from the read cell select. A level
  // without a request gives no bank.
  assign grant_valid = grant_valid_q;
  assign grant_index = grant_index_q;
  assign grant       = grant_q;
  assign next_bank   = pick_urgent ? first_bank[URGENT] :
      pick_express ? first_bank[EXPRESS] : first_bank[OTHER];

endmodule

// Register contents and answer timing of the responder models, shared with the tests.
package kt_host_tb_pkg;

  localparam int unsigned NUM_WINDOWS = 16;
  localparam int unsigned WINDOW_WORDS = 64;  // offsets 0x000 to 0x0FC answer, others error

  logic [31:0] window_mem[NUM_WINDOWS][WINDOW_WORDS];
  int unsigned window_delay[NUM_WINDOWS];  // cycles from the request to the ack
  int unsigned window_answers[NUM_WINDOWS];  // acks given since reset
  int unsigned window_pending[NUM_WINDOWS];  // requests not yet answered
  longint window_next_due[NUM_WINDOWS];  // cycle of the next ack, if pending
  logic [3:0] window_events[NUM_WINDOWS];  // event pulses of the next cycle, set by a test

  function automatic void fill_windows(int unsigned seed);
    int unsigned value = seed;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      window_delay[window]  = 0;
      window_events[window] = '0;
      for (int word = 0; word < WINDOW_WORDS; word++) begin
        value = value * 1103515245 + 12345;
        window_mem[window][word] = {4'(window), 8'(word), value[31:12]};
      end
    end
  endfunction

endpackage

// Queue state, picks and frame starts between the buffer manager and the egress scheduler.
interface kt_sched_if #(
    parameter int unsigned NUM_PORTS = 6
);
  import kt_pkg::*;

  localparam int unsigned NUM_QUEUES = NUM_CLASSES * (NUM_PORTS + 1);
  localparam int unsigned NUM_STREAMS = 2 * NUM_PORTS + 1;

  // buffer manager to scheduler
  logic [NUM_QUEUES-1:0]               queue_nonempty;  // a frame not yet started
  logic [NUM_QUEUES-1:0][LEN_W-1:0]    queue_head_len;
  logic [NUM_STREAMS-1:0]              stream_want;     // free to take the next pick
  logic [NUM_STREAMS-1:0]              frame_start;     // picked frame started, its queue pops
  logic [NUM_STREAMS-1:0]              frame_refused;   // picked frame given back, still queued
  logic [NUM_STREAMS-1:0]              frame_done;      // started frame finished or dropped

  // scheduler to buffer manager, one pick per cycle: the stream takes the queue's head frame
  logic                                deq_valid;
  logic [CTX_W-1:0]                    deq_stream;
  logic [QUEUE_W-1:0]                  deq_queue;

  modport bm(output queue_nonempty, output queue_head_len, output stream_want,
             output frame_start, output frame_refused, output frame_done, input deq_valid,
             input deq_stream, input deq_queue);
  modport sched(input queue_nonempty, input queue_head_len, input stream_want,
                input frame_start, input frame_refused, input frame_done, output deq_valid,
                output deq_stream, output deq_queue);
endinterface

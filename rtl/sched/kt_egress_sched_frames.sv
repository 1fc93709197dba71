// Classes of the frames one stream has taken and not yet finished, in dequeue order.
module kt_egress_sched_frames #(
    parameter int unsigned DEPTH = 8
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      push,
    input  kt_pkg::tclass_t                           push_class,
    input  logic                                      pop,         // frame_done or frame_refused
    output logic            [kt_pkg::NUM_CLASSES-1:0] pending,     // a frame of this class is out
    output logic                                      full
);

  import kt_pkg::*;

  localparam int unsigned PTR_W = $clog2(DEPTH);

  tclass_t             class_q   [DEPTH];
  logic    [DEPTH-1:0] valid_q;
  logic    [PTR_W-1:0] write_q;
  logic    [PTR_W-1:0] read_q;
  logic                pop_taken;

  // A pop with nothing outstanding is a protocol error, flagged by the checker and ignored.
  assign pop_taken = pop && valid_q[read_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      write_q <= '0;
      read_q  <= '0;
    end else begin
      if (push) begin
        write_q <= (write_q == PTR_W'(DEPTH - 1)) ? '0 : write_q + 1'b1;
      end
      if (pop_taken) begin
        read_q <= (read_q == PTR_W'(DEPTH - 1)) ? '0 : read_q + 1'b1;
      end
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push && (write_q == PTR_W'(entry))) begin
          valid_q[entry] <= 1'b1;
        end else if (pop_taken && (read_q == PTR_W'(entry))) begin
          valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      class_q[write_q] <= push_class;
    end
  end

  // CLASSES OUTSTANDING
  always_comb begin
    pending = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (valid_q[entry]) begin
        pending[class_q[entry]] = 1'b1;
      end
    end
  end

  assign full = &valid_q;

endmodule

// The answer flags of the scheduler window, before and after mutant 27.
module sched_answer_error #(
    parameter bit MUTATED = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic req,
    input  logic local_window,  // the request is for a register of the window itself
    input  logic hit,
    input  logic sub_err,
    output logic err
);

  // The proof starts from the state that reset leaves.
  logic ack_q = 1'b0;
  logic err_q = MUTATED;
  logic local_req;

  assign local_req = req && local_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      err_q <= MUTATED;
    end else if (req || ack_q) begin
      ack_q <= local_req;
      err_q <= local_req && !hit;
    end
  end

  assign err = ack_q ? err_q : sub_err;

endmodule

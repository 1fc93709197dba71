// The per-class loop of the fit checks, before and after mutant 43, with the fit function
// replaced by an opaque combination of the same per-class inputs.
module fit_class_loop #(
    parameter bit MUTATED = 1'b0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [7:0]      preemptable_q,
    input  logic [1:0][7:0] wait_need_q,
    input  logic [7:0][7:0] frame_need_q,
    input  logic [7:0]      cuttable_q,
    output logic [7:0]      fits
);

  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned LAST = MUTATED ? NUM_CLASSES : NUM_CLASSES - 1;

  function automatic logic fits_before(input logic [2:0] class_index, input logic [7:0] wait_need,
                                       input logic [7:0] frame_need, input logic cuttable);
    return ((wait_need + frame_need) > {5'b0, class_index}) ^ cuttable;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fits <= '0;
    end else begin
      for (int class_index = 0; class_index <= LAST; class_index++) begin
        fits[class_index] <= fits_before(
            3'(class_index), wait_need_q[preemptable_q[class_index]], frame_need_q[class_index],
            cuttable_q[class_index]
        );
      end
    end
  end

endmodule

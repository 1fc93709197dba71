// Meta word of each stored frame, kept at the frame's first cell.
module kt_bm_meta_ram
  import kt_pkg::*;
#(
    parameter  int unsigned NUM_CELLS = 16384,
    localparam int unsigned CELL_ID_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    // WRITE, FROM THE WRITER LIST STAGE
    input logic                 meta_write,
    input logic [CELL_ID_W-1:0] meta_cell,   // arrives late, registered before use
    input logic [   WORD_W-1:0] meta_data,

    // READ, REQUESTED ONE CYCLE BEFORE THE ACCESS
    input  logic                 rd_meta_en,  // data read of a first cell
    input  logic [CELL_ID_W-1:0] rd_cell,
    output logic [   WORD_W-1:0] rd_meta
);

  // WRITE STAGE
  logic                 write_q;
  logic [CELL_ID_W-1:0] write_cell_q;
  logic [   WORD_W-1:0] write_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else if (meta_write || write_q) begin
      write_q <= meta_write;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_write) begin
      write_cell_q <= meta_cell;
      write_data_q <= meta_data;
    end
  end

  // ACCESS STAGE OF THE READ
  logic                 access_q;
  logic [CELL_ID_W-1:0] access_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q <= 1'b0;
    end else if (rd_meta_en || access_q) begin
      access_q <= rd_meta_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_meta_en) begin
      access_cell_q <= rd_cell;
    end
  end

  kt_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(WORD_W)
  ) u_meta (
      .clk       (clk),
      .read      (access_q),
      .read_addr (access_cell_q),
      .read_data (rd_meta),
      .write     (write_q),
      .write_addr(write_cell_q),
      .write_data(write_data_q)
  );

endmodule

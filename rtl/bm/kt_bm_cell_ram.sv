// Banked cell data RAM and cell link RAM with the egress read path.
module kt_bm_cell_ram
  import kt_pkg::*;
  import kt_bm_pkg::*;
#(
    parameter  int unsigned NUM_CELLS = 16384,
    localparam int unsigned CELL_ID_W = $clog2(NUM_CELLS),
    localparam int unsigned ROWS      = NUM_CELLS / NUM_BANKS,
    localparam int unsigned ROW_W     = CELL_ID_W - BANK_W
) (
    input logic clk,
    input logic rst_n,

    // READ, REQUESTED A CYCLE BEFORE THE ACCESS, OUT TWO CYCLES AFTER IT
    input  logic                 rd_valid,
    input  logic [CELL_ID_W-1:0] rd_cell,
    input  logic                 rd_data_en,
    output logic [   CELL_W-1:0] rd_data,
    output logic [CELL_ID_W-1:0] rd_next,

    // WRITE, IN THE ACCESS CYCLE
    input logic                 wr_valid,
    input logic [CELL_ID_W-1:0] wr_cell,
    input logic [   CELL_W-1:0] wr_data,
    input logic                 link_write,
    input logic [CELL_ID_W-1:0] link_addr,
    input logic [CELL_ID_W-1:0] link_data
);

  // ACCESS STAGE OF THE READ
  logic                 access_q;
  logic                 access_data_q;
  logic [CELL_ID_W-1:0] access_cell_q;
  logic [   BANK_W-1:0] out_bank_q;
  logic                 out_q;
  logic                 out_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q      <= 1'b0;
      access_data_q <= 1'b0;
      out_q         <= 1'b0;
      out_data_q    <= 1'b0;
    end else if (rd_valid || access_q || out_q) begin
      access_q      <= rd_valid;
      access_data_q <= rd_valid && rd_data_en;
      out_q         <= access_q;
      out_data_q    <= access_data_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      access_cell_q <= rd_cell;
    end
  end

  always_ff @(posedge clk) begin
    if (access_data_q) begin
      out_bank_q <= access_cell_q[BANK_W-1:0];
    end
  end

  // DATA BANKS
  logic [NUM_BANKS-1:0][CELL_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = access_data_q && (access_cell_q[BANK_W-1:0] == BANK_W'(bank));
    assign bank_write = wr_valid && (wr_cell[BANK_W-1:0] == BANK_W'(bank));

    kt_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(CELL_W)
    ) u_data (
        .clk   (clk),
        .select(bank_read || bank_write),
        .write (bank_write),
        .addr  (bank_write ? ROW_W'(wr_cell >> BANK_W) : ROW_W'(access_cell_q >> BANK_W)),
        .wdata (wr_data),
        .rdata (bank_rdata[bank])
    );
  end

  // LINKS
  logic [CELL_ID_W-1:0] link_rdata;

  kt_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_ID_W)
  ) u_link (
      .clk       (clk),
      .read      (access_q),
      .read_addr (access_cell_q),
      .read_data (link_rdata),
      .write     (link_write),
      .write_addr(link_addr),
      .write_data(link_data)
  );

  // OUTPUT REGISTERS
  // Both outputs leave the block from flops, because the macros sit far from the ports. The
  // RAM outputs are taken in the cycle after the access, before a write in that cycle can
  // change them.
  always_ff @(posedge clk) begin
    if (out_data_q) begin
      rd_data <= bank_rdata[out_bank_q];
    end
  end

  always_ff @(posedge clk) begin
    if (out_q) begin
      rd_next <= link_rdata;
    end
  end

endmodule

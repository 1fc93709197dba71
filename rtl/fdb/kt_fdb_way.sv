// One way of the forwarding database: its entry RAM, its age bits and the key compare.
module kt_fdb_way
  import kt_pkg::*;
  import kt_fdb_pkg::*;
(
    input logic core_clk,

    // TABLE READ, STAGE 1
    input logic read,
    input row_t read_row,

    // WRITES FROM THE ENGINE
    input logic   entry_write,
    input row_t   entry_row,
    input entry_t entry,
    input logic   age_write,
    input row_t   age_row,
    input logic   age,

    // KEY COMPARE, STAGE 2
    input logic compare,
    input mac_t compare_mac,
    input vid_t compare_vid,

    // STAGE 3
    output entry_t found_entry,
    output logic   found_age,
    output logic   found_match
);

  // TABLE READ
  entry_t read_entry;
  logic   read_age;
  logic   select;
  row_t   address;

  // The engine writes an entry only in a cycle without a read, except while the table
  // is cleared after reset, when every lookup misses anyway.
  assign select  = read || entry_write;
  assign address = entry_write ? entry_row : read_row;

  kt_ram_sp #(
      .DEPTH(NUM_ROWS),
      .WIDTH($bits(entry_t))
  ) u_entry_ram (
      .clk   (core_clk),
      .select(select),
      .write (entry_write),
      .addr  (address),
      .wdata (entry),
      .rdata (read_entry)
  );

  // Age bits sit in their own array, so setting one never rewrites an entry.
  kt_ram_1r1w #(
      .DEPTH(NUM_ROWS),
      .WIDTH(1)
  ) u_age_ram (
      .clk       (core_clk),
      .read      (read),
      .read_addr (read_row),
      .read_data (read_age),
      .write     (age_write),
      .write_addr(age_row),
      .write_data(age)
  );

  // KEY COMPARE
  always_ff @(posedge core_clk) begin
    if (compare) begin
      found_entry <= read_entry;
      found_age <= read_age;
      found_match <= read_entry.valid && read_entry.mac == compare_mac &&
                     read_entry.vid == compare_vid;
    end
  end

endmodule

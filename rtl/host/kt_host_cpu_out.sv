// CPU stream cells to the CPU as an AXI4-Stream of two metadata beats and the frame octets.
module kt_host_cpu_out
  import kt_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic bm_init_done,

    // CELLS FROM THE BUFFER MANAGER
    input  logic                       cell_valid,
    input  logic                       cell_abort,
    input  logic                       cell_first,
    input  logic                       cell_last,
    input  logic    [CELL_BYTES_W-1:0] cell_bytes,
    input  logic    [       LEN_W-1:0] cell_frame_len,
    input  logic    [      PORT_W-1:0] cell_src_port,
    input  tclass_t                    cell_tclass,
    input  reason_e                    cell_reason,
    input  logic    [      WORD_W-1:0] cell_meta,
    input  logic    [      CELL_W-1:0] cell_data,
    output logic                       cell_credit,
    output logic                       cell_done,

    // AXI4-STREAM TO THE CPU
    output logic                  m_axis_cpu_tvalid,
    input  logic                  m_axis_cpu_tready,
    output logic [    WORD_W-1:0] m_axis_cpu_tdata,
    output logic [WORD_BYTES-1:0] m_axis_cpu_tkeep,
    output logic                  m_axis_cpu_tlast,

    // STATISTICS
    output logic             frame_sent,    // frame handed to the CPU, with its stored length
    output logic [LEN_W-1:0] frame_octets,
    output logic             frame_aborted
);

  localparam int unsigned CELL_SLOTS = TX_CELL_CREDITS;
  localparam int unsigned SLOT_W = $clog2(CELL_SLOTS);
  // Every cell slot can be followed by one abort, so the entry queue is twice as deep.
  localparam int unsigned ENTRIES = 2 * CELL_SLOTS;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned WORD_INDEX_W = $clog2(CELL_WORDS);

  // Metadata beat fields
  localparam int unsigned META_PORT_LSB = 0;
  localparam int unsigned META_REASON_LSB = 8;
  localparam int unsigned META_CLASS_LSB = 16;
  localparam int unsigned META_LEN_LSB = 32;

  typedef struct packed {
    logic                    marker;     // abort marker, no cell
    logic                    first;
    logic                    last;
    logic [CELL_BYTES_W-1:0] bytes;
    logic [LEN_W-1:0]        frame_len;
    logic [PORT_W-1:0]       src_port;
    tclass_t                 tclass;
    reason_e                 reason;
  } entry_t;

  // ENTRY QUEUE
  entry_t [     ENTRIES-1:0] entry_q;
  logic   [     ENTRY_W-1:0] entry_wr_q;
  logic   [     ENTRY_W-1:0] entry_rd_q;
  logic   [       ENTRY_W:0] entry_count_q;
  logic                      entry_push;
  logic                      entry_pop;
  entry_t                    entry_in;
  entry_t                    entry_head;

  // CELL SLOTS
  logic   [      SLOT_W-1:0] slot_wr_q;
  logic   [      SLOT_W-1:0] slot_rd_q;
  logic   [      CELL_W-1:0] slot_data;
  logic   [      WORD_W-1:0] slot_meta;
  logic                      slot_write;
  logic                      slot_read;

  // CURRENT ENTRY
  logic                      current_valid_q;
  entry_t                    current_q;
  logic   [WORD_INDEX_W-1:0] word_q;
  logic                      meta_pending_q;
  logic                      meta_second_q;  // the stamp beat is next
  logic                      frame_open_q;
  logic   [       LEN_W-1:0] frame_len_q;
  logic   [WORD_INDEX_W-1:0] last_word;
  logic                      last_word_of_cell;
  logic   [CELL_BYTES_W-1:0] last_bytes;

  // BEAT
  logic                      out_free;
  logic                      beat_valid;
  logic   [      WORD_W-1:0] beat_data;
  logic   [  WORD_BYTES-1:0] beat_keep;
  logic                      beat_last;
  logic                      beat_null;
  logic                      current_finish;
  logic                      frame_end_fire;
  logic                      abort_finish;

  // OUTPUT REGISTER
  logic                      tvalid_q;
  logic   [      WORD_W-1:0] tdata_q;
  logic   [  WORD_BYTES-1:0] tkeep_q;
  logic                      tlast_q;
  logic                      tnull_q;
  logic                      stream_open;
  logic                      fire;

  logic                      credit_q;
  logic                      done_q;
  logic                      sent_q;
  logic   [       LEN_W-1:0] sent_octets_q;
  logic                      aborted_q;

  assign stream_open = core_rst_n && bm_init_done;

  // Whether a cell is first is used at the pop, and the top bit of the byte count never is.
  logic unused_fields;
  assign unused_fields = ^{current_q.first, last_bytes[CELL_BYTES_W-1]};

  // ENTRY QUEUE
  assign entry_push = cell_valid;
  assign entry_in = '{
          marker: cell_abort,
          first: cell_first,
          last: cell_last,
          bytes: cell_bytes,
          frame_len: cell_frame_len,
          src_port: cell_src_port,
          tclass: cell_tclass,
          reason: cell_reason
      };
  assign entry_head = entry_q[entry_rd_q];

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      entry_q <= '0;
    end else if (entry_push) begin
      entry_q[entry_wr_q] <= entry_in;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      entry_wr_q    <= '0;
      entry_rd_q    <= '0;
      entry_count_q <= '0;
    end else if (entry_push || entry_pop) begin
      if (entry_push) entry_wr_q <= entry_wr_q + ENTRY_W'(1);
      if (entry_pop) entry_rd_q <= entry_rd_q + ENTRY_W'(1);
      entry_count_q <= entry_count_q + (ENTRY_W + 1)'(entry_push) - (ENTRY_W + 1)'(entry_pop);
    end
  end

  // CELL SLOTS
  // Aborts take no slot. The slot is read when its entry becomes current and the read data
  // register then holds the cell, so the credit goes back at once. A slot keeps the meta word
  // beside the data, although only a first cell's is sent.
  assign slot_write = cell_valid && !cell_abort;
  assign slot_read  = entry_pop && !entry_head.marker;

  kt_ram_1r1w #(
      .DEPTH(CELL_SLOTS),
      .WIDTH(WORD_W + CELL_W)
  ) u_slots (
      .clk       (core_clk),
      .read      (slot_read),
      .read_addr (slot_rd_q),
      .read_data ({slot_meta, slot_data}),
      .write     (slot_write),
      .write_addr(slot_wr_q),
      .write_data({cell_meta, cell_data})
  );

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      slot_wr_q <= '0;
      slot_rd_q <= '0;
    end else if (slot_write || slot_read) begin
      if (slot_write) slot_wr_q <= slot_wr_q + SLOT_W'(1);
      if (slot_read) slot_rd_q <= slot_rd_q + SLOT_W'(1);
    end
  end

  // BEAT SELECTION
  assign out_free = !tvalid_q || fire;
  assign last_bytes = current_q.bytes - CELL_BYTES_W'(1);
  assign last_word = last_bytes[CELL_BYTES_W-2-:WORD_INDEX_W];
  assign last_word_of_cell = (word_q == last_word);
  assign frame_end_fire = fire && tlast_q && !tnull_q;

  always_comb begin
    beat_valid     = 1'b0;
    beat_data      = '0;
    beat_keep      = '1;
    beat_last      = 1'b0;
    beat_null      = 1'b0;
    current_finish = 1'b0;
    abort_finish   = 1'b0;
    if (current_valid_q && current_q.marker) begin
      // A frame already started on the stream is closed by a null beat with tlast.
      if (frame_open_q) begin
        beat_valid = out_free;
        beat_keep = '0;
        beat_last = 1'b1;
        beat_null = 1'b1;
        abort_finish = out_free;
      end else begin
        abort_finish = !frame_end_fire;
      end
      current_finish = abort_finish;
    end else if (current_valid_q && meta_pending_q && meta_second_q) begin
      beat_valid = out_free;
      beat_data  = slot_meta;
    end else if (current_valid_q && meta_pending_q) begin
      beat_valid                                  = out_free;
      beat_data[META_PORT_LSB+:PORT_W]            = current_q.src_port;
      beat_data[META_REASON_LSB+:$bits(reason_e)] = current_q.reason;
      beat_data[META_CLASS_LSB+:CLASS_W]          = current_q.tclass;
      beat_data[META_LEN_LSB+:LEN_W]              = current_q.frame_len;
    end else if (current_valid_q) begin
      beat_valid = out_free;
      beat_data  = slot_data[WORD_W*word_q+:WORD_W];
      if (last_word_of_cell) begin
        beat_keep      = ~(WORD_BYTES'(8'hFE) << last_bytes[2:0]);
        beat_last      = current_q.last;
        current_finish = out_free;
      end
    end
  end

  // The next entry is taken when nothing is current or the current one finishes this cycle.
  assign entry_pop = (entry_count_q != '0) && (!current_valid_q || current_finish);

  // CURRENT ENTRY
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      current_valid_q <= 1'b0;
      current_q       <= '0;
      word_q          <= '0;
      meta_pending_q  <= 1'b0;
      meta_second_q   <= 1'b0;
    end else if (entry_pop || current_finish || beat_valid) begin
      if (entry_pop) begin
        current_valid_q <= 1'b1;
        current_q       <= entry_head;
        word_q          <= '0;
        meta_pending_q  <= entry_head.first && !entry_head.marker;
        meta_second_q   <= 1'b0;
      end else if (current_finish) begin
        current_valid_q <= 1'b0;
      end else if (meta_pending_q) begin
        meta_pending_q <= !meta_second_q;
        meta_second_q  <= !meta_second_q;
      end else begin
        word_q <= word_q + WORD_INDEX_W'(1);
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      frame_open_q <= 1'b0;
      frame_len_q  <= '0;
    end else if (beat_valid && (meta_pending_q || beat_last)) begin
      frame_open_q <= !beat_last;
      if (meta_pending_q) frame_len_q <= current_q.frame_len;
    end
  end

  // OUTPUT REGISTER
  assign fire = m_axis_cpu_tvalid && m_axis_cpu_tready;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      tvalid_q <= 1'b0;
    end else if (beat_valid || fire) begin
      tvalid_q <= beat_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      tdata_q <= '0;
      tkeep_q <= '0;
      tlast_q <= 1'b0;
      tnull_q <= 1'b0;
    end else if (beat_valid) begin
      tdata_q <= beat_data;
      tkeep_q <= beat_keep;
      tlast_q <= beat_last;
      tnull_q <= beat_null;
    end
  end

  // CREDIT, DONE AND STATISTICS
  // A normal frame is done when its last beat is taken. An abort is done when it is handled,
  // and waits a cycle if a frame end is taken in the same cycle so the two pulses stay apart.
  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      credit_q  <= 1'b0;
      done_q    <= 1'b0;
      sent_q    <= 1'b0;
      aborted_q <= 1'b0;
    end else if (slot_read || frame_end_fire || abort_finish || credit_q || done_q || sent_q
                 || aborted_q) begin
      credit_q  <= slot_read;
      done_q    <= frame_end_fire || abort_finish;
      sent_q    <= frame_end_fire;
      aborted_q <= abort_finish;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      sent_octets_q <= '0;
    end else if (frame_end_fire) begin
      sent_octets_q <= frame_len_q;
    end
  end

  // OUTPUTS
  assign m_axis_cpu_tvalid = stream_open && tvalid_q;
  assign m_axis_cpu_tdata  = tdata_q;
  assign m_axis_cpu_tkeep  = tkeep_q;
  assign m_axis_cpu_tlast  = tlast_q;
  assign cell_credit       = credit_q;
  assign cell_done         = done_q;
  assign frame_sent        = sent_q;
  assign frame_octets      = sent_octets_q;
  assign frame_aborted     = aborted_q;

endmodule

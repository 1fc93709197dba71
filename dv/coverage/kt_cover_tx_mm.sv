// Cover points of the transmit MAC Merge, bound to every kt_tx_mm in the coverage builds.
module kt_cover_tx_mm
  import kt_pkg::*;
  import kt_tx_mm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input state_e                    state,
    input job_e                      job,
    input logic                      header_go,
    input logic                      data_go,
    input logic                      data_final,
    input logic                      drop_now,
    input logic                      cut_now,
    input logic                      cut_enable,
    input logic                      job_cut,
    input logic   [       LEN_W-1:0] job_len,
    input logic   [      LANE_W-1:0] lane,
    input logic   [             1:0] add_frag_size,
    input logic                      emac_ready,
    input logic                      wire_ok,
    input logic                      hold,
    input logic   [WORD_INDEX_W-1:0] word,
    input logic   [WORD_INDEX_W-1:0] cut_low_word
);

  // Stored octets of frames of 123 to 130 octets with their FCS
  localparam logic [LEN_W-1:0] EDGE_FIRST = LEN_W'(123 - 4);
  localparam logic [LEN_W-1:0] EDGE_LAST = LEN_W'(130 - 4);

  logic express_waiting;
  logic frame_sent;

  assign express_waiting = emac_ready && wire_ok;
  assign frame_sent = data_go && data_final && !drop_now;

  // MPACKET STATE
  logic [LANE_W-1:0] start_lane_q;  // lane of /S/ of the mPacket on the wire
  logic [       1:0] frag_size_q;
  logic              express_waiting_q;
  logic              offered_q;  // express frame waited during this pMAC frame
  logic              hold_seen_q;  // HOLD asserted during this continuation

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_lane_q <= '0;
      frag_size_q  <= '0;
    end else if (header_go && !drop_now) begin
      start_lane_q <= lane;
      frag_size_q  <= add_frag_size;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      express_waiting_q <= 1'b0;
    end else if (express_waiting_q != express_waiting) begin
      express_waiting_q <= express_waiting;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_q   <= 1'b0;
      hold_seen_q <= 1'b0;
    end else if (header_go) begin
      offered_q   <= 1'b0;
      hold_seen_q <= 1'b0;
    end else if (state == ST_DATA) begin
      if (job == JOB_PMAC && cut_enable && express_waiting) begin
        offered_q <= 1'b1;
      end
      if (job == JOB_RESUME && hold) begin
        hold_seen_q <= 1'b1;
      end
    end
  end

  // CORNER CASES
  // The express frame becomes ready while the word that holds the fragment minimum is next.
  tx_express_at_fragment_minimum :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state == ST_DATA) && cut_enable && (word == cut_low_word) && express_waiting &&
      !express_waiting_q);

  tx_hold_in_final_fragment :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_sent && (job == JOB_RESUME) && (hold_seen_q || hold));

  tx_edge_frame_offered_not_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_sent && (job == JOB_PMAC) && cut_enable && !job_cut &&
      (offered_q || express_waiting) && (job_len >= EDGE_FIRST) && (job_len <= EDGE_LAST));

  // CUTS BY LANE OF /S/ AND ADDFRAGSIZE
  tx_cut_lane0_size0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_go && cut_now && (start_lane_q == 3'd0) && (frag_size_q == 2'd0));
  tx_cut_lane0_size1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_go && cut_now && (start_lane_q == 3'd0) && (frag_size_q == 2'd1));
  tx_cut_lane0_size2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_go && cut_now && (start_lane_q == 3'd0) && (frag_size_q == 2'd2));
  tx_cut_lane0_size3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_go && cut_now && (start_lane_q == 3'd0) && (frag_size_q == 2'd3));
  tx_cut_lane4_size0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_go && cut_now && (start_lane_q == 3'd4) && (frag_size_q == 2'd0));
  tx_cut_lane4_size1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_go && cut_now && (start_lane_q == 3'd4) && (frag_size_q == 2'd1));
  tx_cut_lane4_size2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_go && cut_now && (start_lane_q == 3'd4) && (frag_size_q == 2'd2));
  tx_cut_lane4_size3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_go && cut_now && (start_lane_q == 3'd4) && (frag_size_q == 2'd3));

endmodule

bind kt_tx_mm kt_cover_tx_mm u_kt_cover_tx_mm (
    .clk(core_clk),
    .rst_n(core_rst_n),
    .state(u_ctl.state_q),
    .job(u_ctl.job_q),
    .header_go(u_ctl.header_go),
    .data_go(u_ctl.data_go),
    .data_final(u_ctl.data_final),
    .drop_now(u_ctl.drop_now),
    .cut_now(u_ctl.cut_now),
    .cut_enable(u_ctl.job_cut_enable_q),
    .job_cut(u_ctl.job_cut_q),
    .job_len(u_ctl.job_len_q),
    .lane(u_ctl.lane_q),
    .add_frag_size(u_ctl.add_frag_size),
    .emac_ready(u_ctl.emac_ready),
    .wire_ok(u_ctl.wire_ok),
    .hold(u_ctl.hold_q),
    .word(u_ctl.word_q),
    .cut_low_word(u_ctl.cut_low_word_q)
);

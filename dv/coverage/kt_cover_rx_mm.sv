// Cover points of the receive MAC Merge, bound to every kt_rx_mm in the coverage builds.
module kt_cover_rx_mm
  import kt_pkg::*;
  import kt_rx_mm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       clk,
    input logic                       rst_n,
    // decode stage
    input token_t                     token,
    input route_e                     route,
    input logic                       is_start,
    input logic                       is_end,
    input smd_kind_e                  smd_kind,
    input logic       [          1:0] smd_frame,
    input logic                       fragment_valid,
    input logic       [          1:0] fragment_count,
    input logic                       pmac_open,
    input logic       [          1:0] pmac_frame,
    input logic       [          1:0] pmac_fragment,
    input logic       [MPACKET_W-1:0] mpacket_octets,
    // check stage
    input release_t                   stage,
    input logic                       fcs_ok,
    input logic                       mcrc_ok,
    // events to port control
    input rx_events_t                 events
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [MPACKET_W-1:0] MIN_FRAGMENT = MPACKET_W'(MIN_FRAGMENT_OCTETS);

  logic start_e;
  logic start_s;
  logic start_c;
  logic stage_pmac_end;
  logic error_end;

  assign start_e = is_start && (smd_kind == SMD_KIND_E);
  assign start_s = is_start && (smd_kind == SMD_KIND_S);
  assign start_c = is_start && (smd_kind == SMD_KIND_C);
  assign stage_pmac_end = stage.valid && stage.last && (stage.route == ROUTE_PMAC);
  assign error_end = events.frame_end;

  // LAST PMAC MPACKET
  // Set when an mPacket of the open reassembly ends after exactly the minimum fragment.
  logic minimum_end_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      minimum_end_q <= 1'b0;
    end else if (is_start) begin
      minimum_end_q <= 1'b0;
    end else if (is_end && (route == ROUTE_PMAC)) begin
      minimum_end_q <= (token.end_kind == END_TERMINATE) && (mpacket_octets == MIN_FRAGMENT);
    end
  end

  // CORNER CASES
  rx_express_at_fragment_minimum :
  cover property (@(posedge clk) disable iff (!rst_n) start_e && pmac_open && minimum_end_q);

  // A lost final fragment and a lost SMD-S show as the next frame's continuation, or as
  // an SMD-S two frame counts on, while the reassembly is still open.
  rx_final_and_start_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      pmac_open && ((start_c && (smd_frame == pmac_frame + 2'd1)) ||
                    (start_s && (smd_frame == pmac_frame + 2'd2))));

  // DELIMITERS
  rx_smd_e :
  cover property (@(posedge clk) disable iff (!rst_n) start_e);
  rx_smd_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) start_s && (smd_frame == 2'd0));
  rx_smd_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_s && (smd_frame == 2'd1));
  rx_smd_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) start_s && (smd_frame == 2'd2));
  rx_smd_s3 :
  cover property (@(posedge clk) disable iff (!rst_n) start_s && (smd_frame == 2'd3));
  rx_smd_c0 :
  cover property (@(posedge clk) disable iff (!rst_n) start_c && (smd_frame == 2'd0));
  rx_smd_c1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_c && (smd_frame == 2'd1));
  rx_smd_c2 :
  cover property (@(posedge clk) disable iff (!rst_n) start_c && (smd_frame == 2'd2));
  rx_smd_c3 :
  cover property (@(posedge clk) disable iff (!rst_n) start_c && (smd_frame == 2'd3));
  rx_smd_v :
  cover property (@(posedge clk) disable iff (!rst_n) is_start && (smd_kind == SMD_KIND_V));
  rx_smd_r :
  cover property (@(posedge clk) disable iff (!rst_n) is_start && (smd_kind == SMD_KIND_R));

  // FRAGMENT COUNTS
  rx_fragment_count0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_c && fragment_valid && (fragment_count == 2'd0));
  rx_fragment_count1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_c && fragment_valid && (fragment_count == 2'd1));
  rx_fragment_count2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_c && fragment_valid && (fragment_count == 2'd2));
  rx_fragment_count3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_c && fragment_valid && (fragment_count == 2'd3));

  // REASSEMBLY DISCARDS
  rx_discard_new_start :
  cover property (@(posedge clk) disable iff (!rst_n) start_s && pmac_open);
  rx_discard_frame_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_c && pmac_open && (smd_frame != pmac_frame));
  rx_discard_fragment_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_c && pmac_open && (smd_frame == pmac_frame) &&
      !(fragment_valid && (fragment_count == pmac_fragment)));
  rx_discard_input_stopped :
  cover property (@(posedge clk) disable iff (!rst_n)
      token.valid && (token.kind == TOKEN_DISCARD) && pmac_open);
  rx_discard_bad_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_pmac_end && !stage.forced && (stage.end_kind == END_TERMINATE) && !fcs_ok && !mcrc_ok);
  rx_discard_short_fragment :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_pmac_end && !stage.forced && (stage.end_kind == END_TERMINATE) && !fcs_ok &&
      mcrc_ok && stage.short_mpacket);
  rx_discard_code :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_pmac_end && !stage.forced && (stage.end_kind == END_CODE));
  rx_discard_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_pmac_end && !stage.forced && (stage.end_kind == END_ABORT));
  rx_discard_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) stage_pmac_end && stage.forced);

  // RECEIVE ERRORS
  rx_error_fcs :
  cover property (@(posedge clk) disable iff (!rst_n) error_end && (events.status == RX_FCS));
  rx_error_assembly :
  cover property (@(posedge clk) disable iff (!rst_n) error_end && (events.status == RX_ASSEMBLY));
  rx_error_code :
  cover property (@(posedge clk) disable iff (!rst_n) error_end && (events.status == RX_CODE));
  rx_error_runt :
  cover property (@(posedge clk) disable iff (!rst_n) error_end && (events.status == RX_RUNT));
  rx_error_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) error_end && (events.status == RX_OVERSIZE));
  rx_error_abort :
  cover property (@(posedge clk) disable iff (!rst_n) error_end && (events.status == RX_ABORT));
  rx_error_smd :
  cover property (@(posedge clk) disable iff (!rst_n) events.smd_error);

endmodule

bind kt_rx_mm kt_cover_rx_mm u_kt_cover_rx_mm (
    .clk(core_clk),
    .rst_n(core_rst_n),
    .token(decode.token),
    .route(decode.route_q),
    .is_start(decode.is_start),
    .is_end(decode.is_end),
    .smd_kind(decode.smd_kind),
    .smd_frame(decode.smd_frame),
    .fragment_valid(decode.fragment_valid),
    .fragment_count(decode.fragment_count),
    .pmac_open(decode.pmac_open_q),
    .pmac_frame(decode.pmac_frame_q),
    .pmac_fragment(decode.pmac_fragment_q),
    .mpacket_octets(decode.mpacket_octets),
    .stage(check.stage_q),
    .fcs_ok(check.fcs_ok),
    .mcrc_ok(check.mcrc_ok),
    .events(mm.rx_ev)
);

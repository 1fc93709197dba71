// Constants of the local time loops and the stamp arithmetic of the XGMII domains.
package kt_time_local_pkg;
  import kt_pkg::*;

  // Time of one XGMII cycle and of the mark path, in ns and 2^-32 ns
  localparam int unsigned OFFSET_W = NS_W + FRAC_W;
  localparam logic [OFFSET_W-1:0] LOCAL_INC_NOMINAL = {30'd6, 32'h6666_6666};  // 6.4 ns
  // Two core cycles of the time bus, the synchronizer's second flop and half an XGMII cycle
  // for the mean of the first flop's catch
  localparam logic [OFFSET_W-1:0] MARK_PATH_DELAY = {30'd15, 32'h27D2_7D28};
  // Three XGMII cycles more, from the compared edge to the edge that takes a reload
  localparam logic [OFFSET_W-1:0] RELOAD_DELAY = {30'd34, 32'h5B05_B05B};
  // One mark period at the reset increment, the nominal distance of two marks
  localparam logic [OFFSET_W-1:0] MARK_DISTANCE = OFFSET_W'(TIME_MARK_PERIOD) *
      OFFSET_W'({DEFAULT_INC_NS, DEFAULT_INC_FRAC});

  // Signed error in 2^-32 ns, eight bits of whole ns
  localparam int unsigned ERROR_W = 8 + FRAC_W;
  typedef logic signed [ERROR_W-1:0] error_t;

  // Octet times of the lanes that can carry an SMD after /S/ in lane 0 or lane 4
  localparam logic [OFFSET_W-1:0] LANE3_TIME = OFFSET_W'(3) * OFFSET_W'(OCTET_TIME_FRAC);
  localparam logic [OFFSET_W-1:0] LANE7_TIME = OFFSET_W'(7) * OFFSET_W'(OCTET_TIME_FRAC);

  // Pins to the register stage that samples or drives them. The input register samples the
  // receive pins, and the output register drives the transmit pins, at the edge whose time
  // the local time holds, so both are zero at the register transfer level.
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [OFFSET_W-1:0] RX_PIN_TIME = '0;
  localparam logic [OFFSET_W-1:0] TX_PIN_TIME = '0;
  /* verilator lint_on UNUSEDPARAM */

  // Adds an offset below one second to a time, with the rollover into the seconds.
  function automatic ptp_time_t time_add(input ptp_time_t base, input logic [OFFSET_W-1:0] offset);
    ptp_time_t                result;
    logic      [  OFFSET_W:0] sum;
    logic      [OFFSET_W-1:0] wrapped;
    sum = {1'b0, base.ns, base.frac} + {1'b0, offset};
    wrapped = sum[OFFSET_W-1:0] - {NS_PER_SEC, {FRAC_W{1'b0}}};
    result = base;
    if (sum[OFFSET_W:FRAC_W] >= (NS_W + 1)'(NS_PER_SEC)) begin
      result.sec  = base.sec + 1'b1;
      result.ns   = wrapped[OFFSET_W-1:FRAC_W];
      result.frac = wrapped[FRAC_W-1:0];
    end else begin
      result.ns   = sum[OFFSET_W-1:FRAC_W];
      result.frac = sum[FRAC_W-1:0];
    end
    return result;
  endfunction

  // Stamp of an SMD: the time plus its offset, truncated to the stamp format.
  function automatic stamp_t stamp_of(input ptp_time_t base, input logic [OFFSET_W-1:0] offset,
                                      input logic uncertain);
    ptp_time_t at;
    stamp_t    stamp;
    at              = time_add(base, offset);
    stamp.valid     = 1'b1;
    stamp.uncertain = uncertain;
    stamp.sec       = at.sec[STAMP_SEC_W-1:0];
    stamp.ns        = at.ns;
    stamp.frac      = at.frac[FRAC_W-1-:STAMP_FRAC_W];
    return stamp;
  endfunction

endpackage

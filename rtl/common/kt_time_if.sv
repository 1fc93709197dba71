// PTP time from the time unit to its consumers in the core domain.
interface kt_time_if;
  import kt_pkg::*;

  ptp_time_t now;          // T(n - TIME_BUS_DELAY) after core edge n
  logic      step;         // one cycle: the first value of now that includes a step
  logic      mark_toggle;  // flips every TIME_MARK_PERIOD cycles
  ptp_time_t mark;         // T(m - TIME_BUS_DELAY), loaded at the edge m that flips the toggle

  modport src(output now, output step, output mark_toggle, output mark);
  modport snk(input now, input step, input mark_toggle, input mark);
endinterface

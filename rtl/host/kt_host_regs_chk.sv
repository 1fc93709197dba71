// Assertions on the configuration apply and the timed apply of the host window.
module kt_host_regs_chk (
    input logic core_clk,
    input logic core_rst_n,
    input logic apply,
    input logic apply_now,
    input logic arm_write,
    input logic cancel_write,
    input logic armed_q,
    input logic err_past_q,
    input logic timed_fire,
    input logic timed_refuse
);

  // APPLY PULSE
  assert property (@(posedge core_clk) disable iff (!core_rst_n) apply_now || timed_fire |=> apply)
  else $error("apply write or timed apply without a pulse");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) apply |-> $past(
      apply_now || timed_fire
  ))
  else $error("apply pulse without a write or a timed apply");

  // ARMING
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      timed_fire || timed_refuse |-> armed_q && !(timed_fire && timed_refuse))
  else $error("timed apply decided while not armed, or fired and refused at once");

  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      arm_write && !cancel_write |=> armed_q)
  else $error("arming write left nothing armed");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) cancel_write |=> !armed_q)
  else $error("cancel left an apply armed");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) $fell(
      armed_q
  ) |-> $past(
      timed_fire || timed_refuse || cancel_write
  ))
  else $error("armed apply dropped without a pulse, a refusal or a cancel");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) $rose(
      armed_q
  ) |-> $past(
      arm_write
  ))
  else $error("apply armed without an arming write");

  assert property (@(posedge core_clk) disable iff (!core_rst_n) $rose(
      err_past_q
  ) |-> $past(
      timed_refuse
  ))
  else $error("ERR_PAST set without a refused arming");

endmodule

bind kt_host_regs kt_host_regs_chk u_chk (
    .core_clk    (core_clk),
    .core_rst_n  (core_rst_n),
    .apply       (apply),
    .apply_now   (apply_now),
    .arm_write   (arm_write),
    .cancel_write(cancel_write),
    .armed_q     (armed_q),
    .err_past_q  (err_past_q),
    .timed_fire  (timed_fire),
    .timed_refuse(timed_refuse)
);

// Cover points of the verification state machine, bound to every kt_port_ctl_verify.
module kt_cover_port_ctl
  import kt_port_ctl_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input verify_state_e state
);

  // STATES
  verify_init :
  cover property (@(posedge clk) disable iff (!rst_n) state == VERIFY_INIT);
  verify_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == VERIFY_IDLE);
  verify_send :
  cover property (@(posedge clk) disable iff (!rst_n) state == VERIFY_SEND);
  verify_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state == VERIFY_WAIT);
  verify_done :
  cover property (@(posedge clk) disable iff (!rst_n) state == VERIFY_DONE);
  verify_failed :
  cover property (@(posedge clk) disable iff (!rst_n) state == VERIFY_FAILED);

  // TRANSITIONS
  verify_init_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_INIT ##1 state == VERIFY_IDLE);
  verify_idle_to_send :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_IDLE ##1 state == VERIFY_SEND);
  verify_send_to_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_SEND ##1 state == VERIFY_WAIT);
  verify_wait_to_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_WAIT ##1 state == VERIFY_DONE);
  verify_wait_to_send :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_WAIT ##1 state == VERIFY_SEND);
  verify_wait_to_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_WAIT ##1 state == VERIFY_FAILED);
  verify_idle_to_init :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_IDLE ##1 state == VERIFY_INIT);
  verify_send_to_init :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_SEND ##1 state == VERIFY_INIT);
  verify_wait_to_init :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_WAIT ##1 state == VERIFY_INIT);
  verify_done_to_init :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_DONE ##1 state == VERIFY_INIT);
  verify_failed_to_init :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == VERIFY_FAILED ##1 state == VERIFY_INIT);

endmodule

bind kt_port_ctl_verify kt_cover_port_ctl u_kt_cover_port_ctl (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state_q)
);

rtl/common/kt_pkg.sv
rtl/common/kt_reg_if.sv
rtl/common/kt_time_if.sv
rtl/common/kt_two_step_if.sv
rtl/common/kt_ram_1r1w.sv
rtl/time/kt_time_clock.sv
rtl/time/kt_time_two_step.sv
rtl/time/kt_time_regs.sv
rtl/time/kt_time.sv

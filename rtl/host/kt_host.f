rtl/common/kt_pkg.sv
rtl/common/kt_reg_if.sv
rtl/common/kt_time_if.sv
rtl/common/kt_frame_if.sv
rtl/common/kt_cell_if.sv
rtl/common/kt_ram_1r1w.sv
rtl/host/kt_host_counter.sv
rtl/host/kt_host_axil.sv
rtl/host/kt_host_regs.sv
rtl/host/kt_host_cpu_out.sv
rtl/host/kt_host_cpu_in.sv
rtl/host/kt_host.sv

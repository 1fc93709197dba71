rtl/common/kt_pkg.sv
rtl/common/kt_fdb_if.sv
rtl/common/kt_reg_if.sv
rtl/common/kt_ram_sp.sv
rtl/common/kt_ram_1r1w.sv
rtl/fdb/kt_fdb_pkg.sv
rtl/fdb/kt_fdb_learn_queue.sv
rtl/fdb/kt_fdb_way.sv
rtl/fdb/kt_fdb_stages.sv
rtl/fdb/kt_fdb_pipe.sv
rtl/fdb/kt_fdb_cam.sv
rtl/fdb/kt_fdb_engine.sv
rtl/fdb/kt_fdb_host.sv
rtl/fdb/kt_fdb_regs.sv
rtl/fdb/kt_fdb.sv

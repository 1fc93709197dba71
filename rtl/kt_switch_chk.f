rtl/common/kt_async_fifo_chk.sv
rtl/bm/kt_bm_chk.sv
rtl/bm/kt_bm_eg_arbiter_chk.sv
rtl/bm/kt_bm_eg_cells_chk.sv
rtl/bm/kt_bm_eg_commit_chk.sv
rtl/bm/kt_bm_eg_desc_free_chk.sv
rtl/bm/kt_bm_eg_queues_chk.sv
rtl/bm/kt_bm_eg_reader_chk.sv
rtl/bm/kt_bm_eg_refcount_chk.sv
rtl/bm/kt_bm_enqueue_chk.sv
rtl/bm/kt_bm_free_bank_chk.sv
rtl/bm/kt_bm_writer_chk.sv
rtl/classifier/kt_classifier_chk.sv
rtl/classifier/kt_classifier_stream_table_chk.sv
rtl/classifier/kt_classifier_stream_records_chk.sv
rtl/classifier/kt_classifier_stream_end_chk.sv
rtl/fdb/kt_fdb_chk.sv
rtl/host/kt_host_axil_chk.sv
rtl/host/kt_host_cpu_in_chk.sv
rtl/host/kt_host_cpu_out_chk.sv
rtl/host/kt_host_regs_chk.sv
rtl/port_ctl/kt_port_ctl_chk.sv
rtl/rx_mm/kt_rx_mm_chk.sv
rtl/rx_mm/kt_rx_mm_runt_filter_chk.sv
rtl/sched/kt_egress_sched_chk.sv
rtl/sched/kt_egress_sched_gcl_chk.sv
rtl/time/kt_time_chk.sv
rtl/time/kt_time_local_chk.sv
rtl/tx_mm/kt_tx_mm_chk.sv
rtl/tx_mm/kt_tx_mm_edit_chk.sv
rtl/common/kt_ram_access_chk.sv
rtl/bm/kt_bm_ram_chk.sv
rtl/fdb/kt_fdb_ram_chk.sv
rtl/host/kt_host_ram_chk.sv
rtl/sched/kt_egress_sched_ram_chk.sv
rtl/time/kt_time_ram_chk.sv
rtl/tx_mm/kt_tx_mm_ram_chk.sv

rtl/common/kt_async_fifo_chk.sv
rtl/rx_mm/kt_rx_mm_chk.sv
rtl/time/kt_time_local_chk.sv

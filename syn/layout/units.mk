# Sources and sizes of each layout. A layout wraps its unit in flat ports
# (flat_ports.py) and is named after the unit.

LAYOUT_UNITS := kt_tx_mm kt_port_ctl kt_egress_sched kt_host kt_rx_mm \
	kt_classifier kt_fdb kt_bm

LAYOUT_FILES_kt_tx_mm := rtl/tx_mm/kt_tx_mm.f
LAYOUT_SOURCE_kt_tx_mm := rtl/tx_mm/kt_tx_mm.sv
LAYOUT_CLOCKS_kt_tx_mm := core_clk xgmii_tx_clk

LAYOUT_FILES_kt_rx_mm := rtl/rx_mm/kt_rx_mm.f
LAYOUT_SOURCE_kt_rx_mm := rtl/rx_mm/kt_rx_mm.sv
LAYOUT_CLOCKS_kt_rx_mm := core_clk xgmii_rx_clk

LAYOUT_FILES_kt_port_ctl := rtl/port_ctl/kt_port_ctl.f
LAYOUT_SOURCE_kt_port_ctl := rtl/port_ctl/kt_port_ctl.sv

LAYOUT_FILES_kt_egress_sched := rtl/sched/kt_egress_sched.f
LAYOUT_SOURCE_kt_egress_sched := rtl/sched/kt_egress_sched.sv
LAYOUT_PARAMS_kt_egress_sched := NUM_PORTS=6
LAYOUT_INTERFACE_PARAMS_kt_egress_sched := kt_sched_if.NUM_PORTS=6

LAYOUT_FILES_kt_host := rtl/host/kt_host.f
LAYOUT_SOURCE_kt_host := rtl/host/kt_host.sv
LAYOUT_PARAMS_kt_host := NUM_PORTS=6 NUM_CELLS=16384

LAYOUT_FILES_kt_classifier := rtl/classifier/kt_classifier.f
LAYOUT_SOURCE_kt_classifier := rtl/classifier/kt_classifier.sv
LAYOUT_PARAMS_kt_classifier := NUM_PORTS=6

LAYOUT_FILES_kt_fdb := rtl/fdb/kt_fdb.f
LAYOUT_SOURCE_kt_fdb := rtl/fdb/kt_fdb.sv
LAYOUT_PARAMS_kt_fdb := NUM_PORTS=6

# The smallest buffer of the specification, 4,096 cells, to stay inside one layout.
LAYOUT_FILES_kt_bm := rtl/bm/kt_bm.f
LAYOUT_SOURCE_kt_bm := rtl/bm/kt_bm.sv
LAYOUT_PARAMS_kt_bm := NUM_PORTS=6 NUM_CELLS=4096
LAYOUT_INTERFACE_PARAMS_kt_bm := kt_sched_if.NUM_PORTS=6

LAYOUT_CLOCKS_kt_port_ctl := core_clk
LAYOUT_CLOCKS_kt_egress_sched := core_clk
LAYOUT_CLOCKS_kt_host := core_clk
LAYOUT_CLOCKS_kt_classifier := core_clk
LAYOUT_CLOCKS_kt_fdb := core_clk
LAYOUT_CLOCKS_kt_bm := core_clk

# Sources and sizes of each layout. A layout wraps its unit in flat ports
# (flat_ports.py) and is named after the unit.

LAYOUT_UNITS = kt_tx_mm kt_port_ctl kt_egress_sched kt_host kt_rx_mm kt_classifier kt_time \
	kt_rx_mm_runt_filter $(LAYOUT_FDB_BLOCKS) $(LAYOUT_BM_BLOCKS)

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

LAYOUT_FILES_kt_time := rtl/time/kt_time.f
LAYOUT_SOURCE_kt_time := rtl/time/kt_time.sv
LAYOUT_PARAMS_kt_time := NUM_PORTS=6

# The runt filter sits at the top, one per port context, and has no file list of its own.
LAYOUT_FILES_kt_rx_mm_runt_filter := rtl/kt_switch.f
LAYOUT_SOURCE_kt_rx_mm_runt_filter := rtl/rx_mm/kt_rx_mm_runt_filter.sv

# The database has no size parameter and the buffer manager is too large even at its
# smallest size, so both are laid out block by block. The buffer manager's blocks are
# built for 4,096 cells, the smallest buffer of the specification, and its register
# block for 4 ports, because its counters at 6 ports take 47,000 cells.
# The database's lookup pipeline (kt_fdb_pipe) has 78,000 cells, so it is laid out as its
# parts: one way (kt_fdb_way), which stands for all four, and the stages around them.
LAYOUT_FDB_BLOCKS := kt_fdb_engine kt_fdb_learn_queue kt_fdb_host kt_fdb_regs kt_fdb_way \
	kt_fdb_stages
LAYOUT_BM_BLOCKS := kt_bm_writer kt_bm_alloc kt_bm_cell_ram kt_bm_admit kt_bm_enqueue \
	kt_bm_egress kt_bm_regs kt_bm_meta_ram

$(foreach block,$(LAYOUT_FDB_BLOCKS),$(eval LAYOUT_FILES_$(block) := rtl/fdb/kt_fdb.f))
$(foreach block,$(LAYOUT_FDB_BLOCKS),$(eval LAYOUT_SOURCE_$(block) := rtl/fdb/$(block).sv))
LAYOUT_PARAMS_kt_fdb_host := NUM_PORTS=6
LAYOUT_PARAMS_kt_fdb_regs := NUM_PORTS=6

$(foreach block,$(LAYOUT_BM_BLOCKS),$(eval LAYOUT_FILES_$(block) := rtl/bm/kt_bm.f))
$(foreach block,$(LAYOUT_BM_BLOCKS),$(eval LAYOUT_SOURCE_$(block) := rtl/bm/$(block).sv))
LAYOUT_PARAMS_kt_bm_writer := CELL_ID_W=12
LAYOUT_PARAMS_kt_bm_alloc := NUM_CTX=13 NUM_CELLS=4096
LAYOUT_PARAMS_kt_bm_cell_ram := NUM_CELLS=4096
LAYOUT_PARAMS_kt_bm_meta_ram := NUM_CELLS=4096
LAYOUT_PARAMS_kt_bm_admit := NUM_PORTS=6 NUM_DESC=4096
LAYOUT_PARAMS_kt_bm_enqueue := NUM_PORTS=6 NUM_CELLS=4096
LAYOUT_PARAMS_kt_bm_egress := NUM_PORTS=6 NUM_CELLS=4096 NUM_DESC=4096
LAYOUT_INTERFACE_PARAMS_kt_bm_egress := kt_sched_if.NUM_PORTS=6
LAYOUT_PARAMS_kt_bm_regs := NUM_PORTS=4 NUM_CELLS=4096 NUM_DESC=4096

LAYOUT_CLOCKS_kt_port_ctl := core_clk
LAYOUT_CLOCKS_kt_egress_sched := core_clk
LAYOUT_CLOCKS_kt_host := core_clk
LAYOUT_CLOCKS_kt_classifier := core_clk
LAYOUT_CLOCKS_kt_time := core_clk
LAYOUT_CLOCKS_kt_rx_mm_runt_filter := core_clk
$(foreach block,$(LAYOUT_FDB_BLOCKS) $(LAYOUT_BM_BLOCKS),$(eval LAYOUT_CLOCKS_$(block) := core_clk))

# These are proved equal from their reset, held low for two cycles, as without it the
# checker finds no relation between the registers of the two netlists.
LAYOUT_EQ_RESETS_kt_classifier := core_rst_n
LAYOUT_EQ_RESETS_kt_bm_writer := rst_n
LAYOUT_EQ_RESETS_kt_bm_alloc := rst_n
LAYOUT_EQ_RESETS_kt_bm_enqueue := rst_n
LAYOUT_EQ_RESETS_kt_bm_egress := rst_n

# The classifier reads past the end of an array only in states that no run from reset
# reaches (a reason register before its first load, a port above the CPU port), so such a
# read of the RTL may be any value in the netlist.
LAYOUT_EQ_X_ANY_kt_classifier := 1

# Clock ports where they are not named as the clocks.
$(foreach block,$(LAYOUT_BM_BLOCKS),$(eval LAYOUT_CLOCK_PORTS_$(block) := clk))

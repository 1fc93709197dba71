# Sources and sizes of each layout. A layout wraps its unit in flat ports
# (flat_ports.py) and is named after the unit.

LAYOUT_UNITS = kt_tx_mm kt_port_ctl kt_egress_sched kt_host kt_rx_mm kt_classifier kt_time \
	kt_rx_mm_runt_filter $(LAYOUT_FDB_BLOCKS) $(LAYOUT_BM_BLOCKS)

LAYOUT_FILES_kt_tx_mm := rtl/tx_mm/kt_tx_mm.f
LAYOUT_SOURCE_kt_tx_mm := rtl/tx_mm/kt_tx_mm.sv
LAYOUT_XGMII_CLOCK_kt_tx_mm := xgmii_tx_clk

LAYOUT_FILES_kt_rx_mm := rtl/rx_mm/kt_rx_mm.f
LAYOUT_SOURCE_kt_rx_mm := rtl/rx_mm/kt_rx_mm.sv
LAYOUT_XGMII_CLOCK_kt_rx_mm := xgmii_rx_clk

LAYOUT_FILES_kt_port_ctl := rtl/port_ctl/kt_port_ctl.f
LAYOUT_SOURCE_kt_port_ctl := rtl/port_ctl/kt_port_ctl.sv

LAYOUT_FILES_kt_egress_sched := rtl/sched/kt_egress_sched.f
LAYOUT_SOURCE_kt_egress_sched := rtl/sched/kt_egress_sched.sv
LAYOUT_PARAMS_kt_egress_sched := NUM_PORTS=6
LAYOUT_INTERFACE_PARAMS_kt_egress_sched := kt_sched_if.NUM_PORTS=6

LAYOUT_FILES_kt_host := rtl/host/kt_host.f
LAYOUT_SOURCE_kt_host := rtl/host/kt_host.sv
LAYOUT_PARAMS_kt_host := NUM_PORTS=6 NUM_CELLS=16384
LAYOUT_SWITCH_PORTS_kt_host := s_axil_* s_axis_cpu_* m_axis_cpu_* irq

LAYOUT_FILES_kt_classifier := rtl/classifier/kt_classifier.f
LAYOUT_SOURCE_kt_classifier := rtl/classifier/kt_classifier.sv
LAYOUT_PARAMS_kt_classifier := NUM_PORTS=6

LAYOUT_FILES_kt_time := rtl/time/kt_time.f
LAYOUT_SOURCE_kt_time := rtl/time/kt_time.sv
LAYOUT_PARAMS_kt_time := NUM_PORTS=6
LAYOUT_SWITCH_PORTS_kt_time := pps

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
	kt_bm_egress kt_bm_regs kt_bm_meta_ram kt_bm_cell_bank kt_bm_cell_link

$(foreach block,$(LAYOUT_FDB_BLOCKS),$(eval LAYOUT_FILES_$(block) := rtl/fdb/kt_fdb.f))
$(foreach block,$(LAYOUT_FDB_BLOCKS),$(eval LAYOUT_SOURCE_$(block) := rtl/fdb/$(block).sv))
LAYOUT_PARAMS_kt_fdb_host := NUM_PORTS=6
LAYOUT_PARAMS_kt_fdb_regs := NUM_PORTS=6

$(foreach block,$(LAYOUT_BM_BLOCKS),$(eval LAYOUT_FILES_$(block) := rtl/bm/kt_bm.f))
$(foreach block,$(LAYOUT_BM_BLOCKS),$(eval LAYOUT_SOURCE_$(block) ?= rtl/bm/$(block).sv))
LAYOUT_PARAMS_kt_bm_writer := CELL_ID_W=12
LAYOUT_PARAMS_kt_bm_alloc := NUM_CTX=13 NUM_CELLS=4096
LAYOUT_PARAMS_kt_bm_cell_ram := NUM_CELLS=4096
LAYOUT_PARAMS_kt_bm_meta_ram := NUM_CELLS=4096
LAYOUT_PARAMS_kt_bm_admit := NUM_PORTS=6 NUM_DESC=4096
LAYOUT_PARAMS_kt_bm_enqueue := NUM_PORTS=6 NUM_CELLS=4096
LAYOUT_PARAMS_kt_bm_egress := NUM_PORTS=6 NUM_CELLS=4096 NUM_DESC=4096
LAYOUT_INTERFACE_PARAMS_kt_bm_egress := kt_sched_if.NUM_PORTS=6
LAYOUT_PARAMS_kt_bm_regs := NUM_PORTS=4 NUM_CELLS=4096 NUM_DESC=4096

# The cell RAM is also laid out as its parts: one data bank, which stands for all four, and
# the link RAM. The bank select, the read multiplexer and the output registers around them
# are left to the cell RAM's own layout.
LAYOUT_MODULE_kt_bm_cell_bank := kt_ram_sp
LAYOUT_SOURCE_kt_bm_cell_bank := rtl/common/kt_ram_sp.sv
LAYOUT_PARAMS_kt_bm_cell_bank := DEPTH=1024 WIDTH=512
LAYOUT_MODULE_kt_bm_cell_link := kt_ram_1r1w
LAYOUT_SOURCE_kt_bm_cell_link := rtl/common/kt_ram_1r1w.sv
LAYOUT_PARAMS_kt_bm_cell_link := DEPTH=4096 WIDTH=12

# These are proved equal from their reset, held low for two cycles, as without it the
# checker finds no relation between the registers of the two netlists.
LAYOUT_EQ_RESETS_kt_classifier := core_rst_n
LAYOUT_EQ_RESETS_kt_bm_writer := rst_n
LAYOUT_EQ_RESETS_kt_bm_alloc := rst_n
LAYOUT_EQ_RESETS_kt_bm_enqueue := rst_n
LAYOUT_EQ_RESETS_kt_bm_egress := rst_n

# The allocator's check did not decide within the hour on the whole netlist, so its free
# list banks keep their borders and are proved apart from the rest.
LAYOUT_EQ_APART_kt_bm_alloc := kt_bm_free_bank
LAYOUT_EQ_PARAMS_kt_bm_alloc.kt_bm_free_bank := ROWS=1024

# The classifier reads past the end of an array only in states that no run from reset
# reaches (a reason register before its first load, a port above the CPU port), so such a
# read of the RTL may be any value in the netlist.
LAYOUT_EQ_X_ANY_kt_classifier := 1

# The allocator reads its context arrays at alloc_ctx_q, which is reset to 0 and loads only
# grant indices of its arbiters (always below 13), and at free_grant_index_q, which is not
# reset but is read only once a free grant has loaded it. A read past the last context is
# thus reached from no reset either.
LAYOUT_EQ_X_ANY_kt_bm_alloc := 1

# The egress block reads its queues at queue numbers from the scheduler's pick and the
# enqueue engine's append, which are 8 times a port of at most the CPU port plus a class,
# so below 56. Beyond that a number would name a port above the CPU port, as in the
# classifier. It reads its streams at indices taken from one-hot vectors of the 13 streams,
# or loaded from them before the read is used.
LAYOUT_EQ_X_ANY_kt_bm_egress := 1

# The FRER unit is synthesized on its own (make pnr-synth-kt_frer) until the classifier
# instantiates it, and is not in the layout list.
LAYOUT_FILES_kt_frer := rtl/frer/kt_frer.f
LAYOUT_SOURCE_kt_frer := rtl/frer/kt_frer.sv
LAYOUT_CORE_CLOCK_kt_frer := clk
LAYOUT_RESET_kt_frer := rst_n

# The stream end pipeline is also synthesized on its own (make
# pnr-synth-kt_classifier_stream_end), at the largest table and port count it is built for.
LAYOUT_FILES_kt_classifier_stream_end := rtl/classifier/kt_classifier.f
LAYOUT_SOURCE_kt_classifier_stream_end := rtl/classifier/kt_classifier_stream_end.sv
LAYOUT_PARAMS_kt_classifier_stream_end := NUM_PORTS=8 NUM_STREAMS=1024
LAYOUT_CORE_CLOCK_kt_classifier_stream_end := core_clk
LAYOUT_RESET_kt_classifier_stream_end := core_rst_n

# CLOCK AND RESET PORTS
# The core clock and reset are core_clk and core_rst_n but in the buffer manager's blocks.
# A database way has no reset.
$(foreach block,$(LAYOUT_BM_BLOCKS),$(eval LAYOUT_CORE_CLOCK_$(block) := clk))
$(foreach block,$(LAYOUT_BM_BLOCKS),$(eval LAYOUT_RESET_$(block) := rst_n))
LAYOUT_RESET_kt_fdb_way := none
LAYOUT_RESET_kt_bm_cell_bank := none
LAYOUT_RESET_kt_bm_cell_link := none

$(foreach unit,$(LAYOUT_UNITS),$(eval LAYOUT_CORE_CLOCK_$(unit) ?= core_clk))
$(foreach unit,$(LAYOUT_UNITS),$(eval LAYOUT_RESET_$(unit) ?= core_rst_n))
$(foreach unit,$(LAYOUT_UNITS),$(eval LAYOUT_CLOCKS_$(unit) := core_clk $(LAYOUT_XGMII_CLOCK_$(unit))))
$(foreach unit,$(LAYOUT_UNITS),$(eval LAYOUT_CLOCK_PORTS_$(unit) := \
	$(LAYOUT_CORE_CLOCK_$(unit)) $(LAYOUT_XGMII_CLOCK_$(unit))))

# SIZES
# Core utilization in percent, counting the macros, and placement density. Where a block
# has more pins than a die of its cells holds at every second track, the pins take every
# track (LAYOUT_DENSE_PINS) and the die is sized for them.
LAYOUT_UTILIZATION_kt_fdb_engine := 30
LAYOUT_DENSE_PINS_kt_fdb_engine := 1
LAYOUT_UTILIZATION_kt_fdb_stages := 10
LAYOUT_DENSE_PINS_kt_fdb_stages := 1
LAYOUT_UTILIZATION_kt_bm_alloc := 25
LAYOUT_DENSE_PINS_kt_bm_alloc := 1
LAYOUT_UTILIZATION_kt_bm_meta_ram := 25
LAYOUT_UTILIZATION_kt_classifier := 36
LAYOUT_DENSITY_kt_classifier := 0.50
LAYOUT_UTILIZATION_kt_bm_egress := 36
LAYOUT_DENSITY_kt_bm_egress := 0.50
# The cell RAM stands its macros bank by bank, each half of a bank in a column of its own
# with a channel sized by its pins, so its core is wider than high.
LAYOUT_UTILIZATION_kt_bm_cell_ram := 33
LAYOUT_DENSITY_kt_bm_cell_ram := 0.50
LAYOUT_ASPECT_kt_bm_cell_ram := 0.6

$(foreach unit,$(LAYOUT_UNITS),$(eval LAYOUT_UTILIZATION_$(unit) ?= 40))
$(foreach unit,$(LAYOUT_UNITS),$(eval LAYOUT_DENSITY_$(unit) ?= 0.55))

# MACROS
# The RAM macros of each layout, and the column height and channel width of those placed
# by syn/layout/macros.tcl, in um. A column height of core fills the core's height less
# its margins, and a channel of pins is sized for the nets of the pins that face it.
LAYOUT_MACROS_kt_fdb_way := fakeram7_2048x39
LAYOUT_MACROS_kt_classifier := fakeram7_256x32 fakeregfile_128x64
LAYOUT_MACROS_kt_egress_sched := fakeregfile_128x64
LAYOUT_MACROS_kt_bm_alloc := fakeregfile_128x64
LAYOUT_MACROS_kt_bm_egress := fakeregfile_128x64
LAYOUT_MACROS_kt_bm_meta_ram := fakeregfile_128x64
LAYOUT_MACROS_kt_bm_cell_ram := fakeram7_256x256 fakeregfile_128x64

LAYOUT_MACRO_COLUMN_kt_bm_alloc := 70
LAYOUT_MACRO_CHANNEL_kt_bm_alloc := 12.96
LAYOUT_MACRO_COLUMN_kt_bm_meta_ram := 140
LAYOUT_MACRO_CHANNEL_kt_bm_meta_ram := 12.96
LAYOUT_MACRO_COLUMN_kt_bm_egress := core
LAYOUT_MACRO_CHANNEL_kt_bm_egress := 12.96
LAYOUT_MACRO_COLUMN_kt_egress_sched := core
LAYOUT_MACRO_CHANNEL_kt_egress_sched := 12.96
LAYOUT_MACRO_COLUMN_kt_classifier := core
LAYOUT_MACRO_CHANNEL_kt_classifier := 12.96
LAYOUT_MACRO_COLUMN_kt_bm_cell_ram := 340
LAYOUT_MACRO_CHANNEL_kt_bm_cell_ram := pins
LAYOUT_MACRO_ORDER_kt_bm_cell_ram := columns

# The data bank's two columns of 84 um macros are 340 um high, so its core is twice as
# high as it is wide.
LAYOUT_MACROS_kt_bm_cell_bank := fakeram7_256x256
LAYOUT_UTILIZATION_kt_bm_cell_bank := 30
LAYOUT_ASPECT_kt_bm_cell_bank := 2
LAYOUT_MACRO_COLUMN_kt_bm_cell_bank := 340
LAYOUT_MACRO_CHANNEL_kt_bm_cell_bank := pins
LAYOUT_MACRO_ORDER_kt_bm_cell_bank := columns
LAYOUT_MACROS_kt_bm_cell_link := fakeregfile_128x64
LAYOUT_UTILIZATION_kt_bm_cell_link := 20
LAYOUT_MACRO_COLUMN_kt_bm_cell_link := core
LAYOUT_MACRO_CHANNEL_kt_bm_cell_link := 12.96

# CLOCK TREES
# In blocks with many macros the tree reached the registers 200 to 530 ps late, and every
# input then needed that much hold buffering against its 40 ps minimum delay. There the
# tree is built within the skew given here, in ps, and the port delays count from the
# clock's arrival at a register of the layout (LAYOUT_PORTS_FOLLOW_TREE, see layout.sdc),
# as the top's tree is balanced to each block's insertion delay.
LAYOUT_TREE_BLOCKS := kt_egress_sched kt_classifier kt_bm_egress kt_bm_meta_ram \
	kt_bm_cell_ram kt_bm_cell_bank kt_bm_cell_link
$(foreach unit,$(LAYOUT_TREE_BLOCKS),$(eval LAYOUT_TREE_SKEW_$(unit) := 100))
$(foreach unit,$(LAYOUT_TREE_BLOCKS),$(eval LAYOUT_PORTS_FOLLOW_TREE_$(unit) := 1))

# The settings that layout.sdc reads, for synthesis, which has no clock tree to follow.
layout_sdc_env = LAYOUT_CORE_CLOCK='$(LAYOUT_CORE_CLOCK_$(1))' LAYOUT_RESET='$(LAYOUT_RESET_$(1))' \
	LAYOUT_XGMII_CLOCK='$(LAYOUT_XGMII_CLOCK_$(1))' LAYOUT_SWITCH_PORTS='$(LAYOUT_SWITCH_PORTS_$(1))'

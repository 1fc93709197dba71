`verilator_config
// Linting the unit alone leaves its interface ports undriven or unread at the top.
lint_off -rule UNDRIVEN -file "*rtl/common/kt_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kt_*_if.sv"
// The shared package serves every unit and this one uses part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kt_pkg.sv"

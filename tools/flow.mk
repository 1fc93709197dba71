# Simulator, synthesis and equivalence commands of this team's flow.

# Simulation with assertions: Poppy builds the Verilator-style harnesses.
VERILATE := poppy verilate

# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net.
ELAB_CHECK = gatesyn lint --rules chip --no-latches --blackbox kt_clock_gate

# Simulation of a formal harness, compiled and run in one call: sim_run(top, files, defines,
# plusargs, seed). Poppy exits non-zero on an error or a failed assertion or assumption.
SIM_RUN = poppy sim --top $(1) $(addprefix -D,$(3)) --seed $(5) --stop-after-errors 20 $(2) $(4)

# Annecy-LPM build and test entry points

BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 -j 0
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: unit

# One unit testbench: dv/unit/<U>/files.f with top module arl_tb_<U>
unit:
	@test -n "$(U)" || { echo "usage: make unit U=<unit>"; exit 1; }
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f dv/unit/$(U)/files.f --top-module arl_tb_$(U) \
		-Mdir $(BUILD)/unit_$(U) -o sim >$(BUILD)/unit_$(U).build.log 2>&1 || \
		{ tail -40 $(BUILD)/unit_$(U).build.log; exit 1; }
	$(BUILD)/unit_$(U)/sim $(SIM_RUN_FLAGS) | tee $(BUILD)/unit_$(U).log
	@grep -q "^TEST PASSED" $(BUILD)/unit_$(U).log

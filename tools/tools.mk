# commands of the simulator, synthesis and equivalence tools; the rest of the build names none of them

SIM_BIN := poppy
SYN_BIN := gatesyn
PNR_BIN := laypnr
EQ_BIN := eqcheck

# cocotb on the simulator: $(call sim_cocotb,run_dir,file_list,top,test_modules,python_path)
define sim_cocotb
mkdir -p $(1) && cd $(1) && rm -f results.xml && \
  COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(3) PYGPI_PYTHON_BIN=$(VENV_PY) \
  GPI_USERS="$$($(VENV_PY) -m cocotb_tools.config --libpython);$$($(VENV_PY) -m cocotb_tools.config --pygpi-entry-point)" \
  PYTHONPATH=$(5) $(EXTRA_ENV) \
  $(SIM_BIN) sim -F $(2) -I $(CURDIR)/rtl --top $(3) --timescale 1ns/1ps $(SIM_ARGS) \
  -vpi $$($(VENV_PY) -m cocotb_tools.config --lib-name-path vpi icarus) > sim.log 2>&1; \
  status=$$?; tail -n 40 sim.log; exit $$status
endef

# a self-checking SystemVerilog testbench: $(call sim_sv,run_dir,file_list,top,seed)
define sim_sv
mkdir -p $(1) && cd $(1) && $(SIM_BIN) sim -F $(2) -I $(CURDIR)/rtl --top $(3) --seed $(4) > sim.log 2>&1; \
  status=$$?; tail -n 20 sim.log; exit $$status
endef

# structural checks of the whole design: latches, loops, undriven and multiply driven nets
define elab_check
cd $(dir $(1)) && $(SYN_BIN) lint --top $(2) --rules chip --no-latches --portable -I . -f $(notdir $(1))
endef

# start every flop of the block from a random value in two-state mode
RANDOM_INIT_ARGS := --two-state=random:7 --two-state-module kc_chol

# every tool that the landing check needs must be on the path
define tools_check
for tool in $(SIM_BIN) $(SYN_BIN) verilator slang sby; do \
  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
done
endef

# a parameter of the simulated top: $(call sim_param,name,value)
sim_param = -G $(1)=$(2)

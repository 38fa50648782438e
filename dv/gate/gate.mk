# GATE-LEVEL CHECKS
# Outside CI. They read the netlists that make pnr and make synth leave in the flow's run
# folder, with the platform's cell models and the macro models of dv/gate.
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS = $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v dv/gate/tnb_gate_macros.v
GATE_UNITS ?= $(PNR_DESIGNS)
# final is the routed netlist of make pnr, synth the netlist of its synthesis step
GATE_STAGE ?= final
GATE_NETLIST_final := 6_final.v
GATE_NETLIST_synth := 1_2_yosys.v
GATE_X = $(PYTHON) dv/gate/x_reset.py --models $(GATE_MODELS)

.PHONY: gate-x gate-x-top

# Each unit from X through reset, with every control output known afterwards
gate-x: syn-flow-check
	@status=0; \
	for unit in $(GATE_UNITS); do \
	  $(GATE_X) --top $$unit --work $(BUILD)/gate/$$unit-$(GATE_STAGE) \
	    --netlist $(SYN_DIR)/results/asap7/$$unit/base/$(GATE_NETLIST_$(GATE_STAGE)) || status=1; \
	done; \
	exit $$status

# The same on the full design from make synth. Both sides must then take RX and issue grants,
# which shows that their function resets ended.
GATE_X_TOP_ACTIVE := o_a_rx_tready o_b_rx_tready o_a_np_grant o_b_np_grant

gate-x-top: syn-flow-check
	@$(GATE_X) --top tnb_top --work $(BUILD)/gate/tnb_top --active $(GATE_X_TOP_ACTIVE) \
	  --netlist $(SYN_DIR)/results/asap7/$(SYN_NAME)/base/1_2_yosys.v

# One top-level test through the ports of the netlist of make synth, in Icarus with cocotb.
# The test's cycle watchdog ends a stuck run, and the wall-clock limit only a slow machine.
GATE_TOP_NETLIST ?= $(SYN_DIR)/results/asap7/$(SYN_NAME)/base/1_2_yosys.v
GATE_TOP_DIR = $(BUILD)/gate/top-test
GATE_TOP_TIMEOUT ?= 36000
# Flops power up as 0 or 1, as in the RTL run. Counters that the netlist builds as a select on
# their own output stay X from an X start even where both choices give the same bit, which no
# flop of silicon shows. GATE_TOP_INIT=x starts every flop from X instead.
GATE_TOP_INIT ?= random
GATE_TOP_SEED ?= gate_top_rowan
# Forced through the first three clock edges, well inside the 8 cycles of reset of the test
GATE_TOP_RELEASE_PS := 4350
GATE_TOP_ROOTS = -s tnb_top $(if $(filter random,$(GATE_TOP_INIT)),-s tnb_gate_init $(GATE_TOP_DIR)/flop_init.v)

.PHONY: gate-top

gate-top: syn-flow-check
	@[ -f $(GATE_TOP_NETLIST) ] || { echo "gate-top: FAILED, no netlist $(GATE_TOP_NETLIST)"; exit 1; }
	@command -v cocotb-config > /dev/null || { echo "gate-top: FAILED, cocotb is not installed"; exit 1; }
	@case "$(GATE_TOP_INIT)" in random|x) ;; *) echo "gate-top: FAILED, GATE_TOP_INIT must be random or x"; exit 1;; esac
	@rm -rf $(GATE_TOP_DIR) && mkdir -p $(GATE_TOP_DIR)
	@echo "+timescale+1ns/1ps" > $(GATE_TOP_DIR)/cmds.f
	$(if $(filter random,$(GATE_TOP_INIT)),@$(PYTHON) dv/gate/flop_init.py --netlist $(GATE_TOP_NETLIST) --top tnb_top \
	  --seed $(GATE_TOP_SEED) --release-ps $(GATE_TOP_RELEASE_PS) --out $(GATE_TOP_DIR)/flop_init.v)
	@start=$$(date +%s); \
	iverilog -g2012 -f $(GATE_TOP_DIR)/cmds.f $(GATE_TOP_ROOTS) -o $(GATE_TOP_DIR)/sim.vvp $(GATE_TOP_NETLIST) \
	  $(GATE_MODELS) > $(GATE_TOP_DIR)/compile.log 2>&1 \
	  || { echo "gate-top: FAILED to compile ($(GATE_TOP_DIR)/compile.log)"; exit 1; }; \
	echo "gate-top: compiled in $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); \
	cd $(GATE_TOP_DIR) && MODULE=test_gate_top TOPLEVEL=tnb_top TOPLEVEL_LANG=verilog RANDOM_SEED=1 \
	  COCOTB_RESULTS_FILE=$(abspath $(GATE_TOP_DIR))/results.xml LIBPYTHON_LOC=$(LIBPYTHON) \
	  PYTHONPYCACHEPREFIX=$(abspath $(BUILD))/pycache PYTHONPATH=$(abspath dv/gate):$(abspath dv) \
	  timeout -k 10 $(GATE_TOP_TIMEOUT) vvp -M $$(cocotb-config --lib-dir) \
	    -m $$(cocotb-config --lib-name vpi icarus) sim.vvp > sim.log 2>&1 && status=0 || status=$$?; \
	echo "gate-top: simulated in $$(( $$(date +%s) - start )) s, exit status $$status"; \
	[ $$status = 0 ] && grep -q '<testcase' results.xml 2>/dev/null && ! grep -q '<failure\|<error\|<skipped' results.xml \
	  || { tail -n 30 sim.log; echo "gate-top: FAILED ($(GATE_TOP_DIR)/sim.log)"; exit 1; }; \
	echo "gate-top: passed"

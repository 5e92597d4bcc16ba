# Gate-level check from X in Icarus Verilog (make gate, gate-pe, gate-top), outside CI

GATE_DIR := $(BUILD)/gate
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_PE_NETLIST := $(BUILD)/syn/lkb_mmpe/results/asap7/lkb_mmpe/base/1_2_yosys.v
GATE_TOP_NETLIST := $(BUILD)/syn-reduced/lkb_top/results/asap7/lkb_top/base/1_2_yosys.v
GATE_IVERILOG := iverilog -g2005 -Irtl -Idv/gate

# Datapath tests whose PE traffic is replayed: MM with its fix pass, product mode, the quotient
# loop and a flush in mid-operation. Fault tests are left out, because their faults are forced
# inside the RTL PE and the netlist would not see them.
GATE_PE_TESTS := mm prod qloop flush

.PHONY: gate gate-pe gate-top

gate: gate-pe gate-top
	@echo "gate: the PE and the reduced top level pass from X"

# The datapath testbench of the reduced build with the PE recorder bound in
$(GATE_DIR)/dp/tb: $(DP_DEPS) dv/gate/lkb_gate_pe_rec.sv dv/gate/lkb_gate_pe_ports.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(DP_VFLAGS) -Idv/gate $(DP_DEFINES_reduced) -Mdir $(@D)/obj -o ../tb \
	  $(DP_DIR)/lkb_dp_pkg.sv $(DP_RTL) $(DP_CHECKERS) $(DP_DIR)/lkb_dp_mem.sv \
	  $(DP_DIR)/lkb_dp_tb.sv dv/gate/lkb_gate_pe_rec.sv $(DP_DIR)/lkb_dp_exit.c \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# The RTL run must pass for its vectors to count
$(GATE_DIR)/pe-%.vec: $(GATE_DIR)/dp/tb
	$(GATE_DIR)/dp/tb +test=$* +seed=1 $(DP_RUNFLAGS) +GATE_PE=$@.tmp > $(GATE_DIR)/pe-$*.rtl.log 2>&1 \
	  || { tail -n 20 $(GATE_DIR)/pe-$*.rtl.log; exit 1; }
	@tail -n 1 $(GATE_DIR)/pe-$*.rtl.log | grep -Eq '^[0-9]+ passed, 0 failed$$' \
	  || { echo "datapath test $* failed in RTL"; exit 1; }
	mv $@.tmp $@

$(GATE_DIR)/pe.vvp: dv/gate/lkb_gate_pe_tb.v dv/gate/lkb_gate_pe_ports.vh scripts/gate_xmon.py \
  $(wildcard $(GATE_PE_NETLIST))
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_PE_NETLIST) || { echo "no PE netlist: run make synth-pe first"; exit 1; }
	@mkdir -p $(@D)
	python3 scripts/gate_xmon.py $(GATE_PE_NETLIST) lkb_mmpe lkb_gate_pe_tb.dut \
	  $(GATE_DIR)/pe_xmon.v $(GATE_DIR)/pe_xmon.map
	$(GATE_IVERILOG) -s lkb_gate_pe_tb -o $@ dv/gate/lkb_gate_pe_tb.v $(GATE_DIR)/pe_xmon.v \
	  $(GATE_PE_NETLIST) $(GATE_CELLS) > $(GATE_DIR)/pe.compile.log 2>&1 \
	  || { cat $(GATE_DIR)/pe.compile.log; exit 1; }

# One replay per test, so that make -j runs them side by side
gate-pe: $(addprefix gate-pe-run-,$(GATE_PE_TESTS))
	@python3 scripts/gate_check.py pe $(GATE_DIR)/pe.compile.log \
	  $(addprefix $(GATE_DIR)/pe-,$(addsuffix .log,$(GATE_PE_TESTS))) $(GATE_DIR)/pe_xmon.map

gate-pe-run-%: $(GATE_DIR)/pe.vvp $(GATE_DIR)/pe-%.vec
	@start=$$(date +%s); \
	vvp -n $(GATE_DIR)/pe.vvp +VECTORS=$(GATE_DIR)/pe-$*.vec > $(GATE_DIR)/pe-$*.log 2>&1; \
	echo "gate-pe $*: $$(( $$(date +%s) - start )) s" | tee $(GATE_DIR)/pe-$*.time

$(GATE_DIR)/top.vvp: dv/gate/lkb_gate_top_tb.v scripts/gate_xmon.py $(RTL_DIR)/models/fakeram7_2048x39.v \
  $(wildcard $(GATE_TOP_NETLIST))
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_TOP_NETLIST) || { echo "no reduced netlist: run make synth-reduced first"; exit 1; }
	@mkdir -p $(@D)
	python3 scripts/gate_xmon.py $(GATE_TOP_NETLIST) lkb_top lkb_gate_top_tb.dut \
	  $(GATE_DIR)/top_xmon.v $(GATE_DIR)/top_xmon.map
	$(GATE_IVERILOG) -s lkb_gate_top_tb -o $@ dv/gate/lkb_gate_top_tb.v $(GATE_DIR)/top_xmon.v \
	  $(GATE_TOP_NETLIST) $(RTL_DIR)/models/fakeram7_2048x39.v $(GATE_CELLS) \
	  > $(GATE_DIR)/top.compile.log 2>&1 || { cat $(GATE_DIR)/top.compile.log; exit 1; }

gate-top: $(GATE_DIR)/top.vvp
	@start=$$(date +%s); \
	vvp -n $(GATE_DIR)/top.vvp +CASES=dv/tests/cases/gate_jobs.hex > $(GATE_DIR)/top.log 2>&1; \
	echo "gate-top: $$(( $$(date +%s) - start )) s"; \
	python3 scripts/gate_check.py top $(GATE_DIR)/top.compile.log $(GATE_DIR)/top.log \
	  $(GATE_DIR)/top_xmon.map

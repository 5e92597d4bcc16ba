# Synthesis, pre-placement timing and the netlist check (make synth, synth-reduced, synth-pe,
# synth-fadd, synth-fadd-detect)

SYN_RTL := $(abspath rtl)
SYN_WORK := $(abspath $(BUILD))/syn
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_WC_LIBS = $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/fakeram7_2048x39.lib
SYN_TOP_FILES = $(addprefix $(abspath .)/,$(shell grep -E '^rtl/' rtl/lkb_full.f | grep -v '/models/'))
SYN_TABLE := $(abspath syn/redundancy.txt)
SYN_KEEP = $(shell awk '$$1 == "keep" {print $$2}' $(SYN_TABLE))

SYN_REDUCED_DEFINES = $(patsubst +define+%,-D %,$(shell grep -E '^\+define\+' rtl/lkb_reduced.f))

.PHONY: synth synth-pe synth-reduced synth-fadd synth-fadd-detect

synth: SYN_DESIGN = lkb_top
synth: SYN_FILES = $(SYN_TOP_FILES)
synth: SYN_SDC = $(abspath syn/constraint.sdc)
synth-reduced: SYN_DESIGN = lkb_top
synth-reduced: SYN_FILES = $(SYN_TOP_FILES)
synth-reduced: SYN_SDC = $(abspath syn/constraint.sdc)
synth-reduced: SYN_DEFINES = $(SYN_REDUCED_DEFINES)
synth-reduced: SYN_WORK := $(abspath $(BUILD))/syn-reduced
synth-pe: SYN_DESIGN = lkb_mmpe
synth-pe: SYN_FILES = $(SYN_TOP_FILES)
synth-pe: SYN_SDC = $(abspath syn/constraint_pe.sdc)
synth-fadd: SYN_DESIGN = lkb_fadd
synth-fadd: SYN_FILES = $(SYN_TOP_FILES)
synth-fadd: SYN_SDC = $(abspath syn/constraint.sdc)

# lkb_fadd with lkb_opmem and lkb_resid, for the detection-coverage run only
synth-fadd-detect: SYN_DESIGN = lkb_fadd_detect
synth-fadd-detect: SYN_FILES = $(SYN_TOP_FILES) $(abspath dv/detect/lkb_fadd_detect.v)
synth-fadd-detect: SYN_SDC = $(abspath syn/constraint.sdc)

# Every run starts from a clean work folder, because the flow does not see
# changes to the keep list. The netlist check runs even when timing fails.
synth synth-pe synth-reduced synth-fadd synth-fadd-detect:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYN_WORK)/$(SYN_DESIGN)
	mkdir -p $(SYN_WORK)/$(SYN_DESIGN)
	$(MAKE) -C $(SYN_WORK)/$(SYN_DESIGN) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK)/$(SYN_DESIGN) \
	  SYN_DESIGN=$(SYN_DESIGN) SYN_FILES="$(SYN_FILES)" SYN_RTL=$(SYN_RTL) \
	  SYN_SDC=$(SYN_SDC) SYN_DEFINES="$(SYN_DEFINES)" SYN_KEEP_MODULES="$(SYN_KEEP)" \
	  SYN_KEEP_TCL=$(abspath syn/keep.tcl) NUM_CORES=$(JOBS) synth
	status=0; \
	NETLIST=$(SYN_WORK)/$(SYN_DESIGN)/results/asap7/$(SYN_DESIGN)/base/1_2_yosys.v \
	  TOP=$(SYN_DESIGN) SDC=$(SYN_SDC) LIBS="$(SYN_WC_LIBS)" \
	  REPORT=$(SYN_WORK)/$(SYN_DESIGN)/timing.txt \
	  sta -no_init -exit $(abspath syn/sta.tcl) || { echo "timing run failed"; status=1; }; \
	python3 scripts/syn_report.py $(SYN_WORK)/$(SYN_DESIGN) || status=1; \
	python3 scripts/syn_check.py $(SYN_WORK)/$(SYN_DESIGN) $(SYN_TABLE) $(SYN_WC_LIBS) || status=1; \
	exit $$status

# Layout of one PE at 480 MHz (make pnr), outside CI. The flow runs to the
# final report, then syn/pnr_corners.tcl times the routed block at each corner
# and scripts/pnr_report.py prints and checks the figures.
PNR_WORK := $(abspath $(BUILD))/pnr/lkb_mmpe
PNR_CORES ?= $(JOBS)

.PHONY: pnr pnr-report

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_WORK)
	$(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr_pe.mk) WORK_HOME=$(PNR_WORK) \
	  SYN_DESIGN=lkb_mmpe SYN_FILES="$(SYN_TOP_FILES)" SYN_RTL=$(SYN_RTL) \
	  SYN_SDC=$(abspath syn/constraint_pnr_pe.sdc) SYN_DEFINES= \
	  SYN_KEEP_MODULES="$(SYN_KEEP)" SYN_KEEP_TCL=$(abspath syn/keep.tcl) \
	  NUM_CORES=$(PNR_CORES) finish
	$(MAKE) pnr-report

pnr-report:
	@test -f $(PNR_WORK)/results/asap7/lkb_mmpe/base/6_final.odb || \
	  { echo "no routed PE in $(PNR_WORK)"; exit 1; }
	rm -f $(PNR_WORK)/reports/asap7/lkb_mmpe/base/pnr_corners.txt
	cd $(PNR_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr_pe.mk) WORK_HOME=$(PNR_WORK) \
	  SYN_DESIGN=lkb_mmpe SYN_SDC=$(abspath syn/constraint_pnr_pe.sdc) \
	  run RUN_SCRIPT=$(abspath syn/pnr_corners.tcl) RUN_LOG_NAME_STEM=pnr_corners \
	  > $(PNR_WORK)/corners.log 2>&1 || { echo "corner timing failed"; exit 1; }
	python3 scripts/pnr_report.py $(PNR_WORK)

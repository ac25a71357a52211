# Place and route commands

LAYOUT_EXE ?= $(shell command -v laypnr)
LAYOUT_CONFIG := $(abspath syn/config.mk)
LAYOUT_CORES ?= 4

# layout_make WORK_DIR,UNIT,MAKE_ARGUMENTS
layout_make = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(LAYOUT_CONFIG) UNIT=$(2) WORK_HOME=$(1) FLOW_HOME=$(FLOW_HOME) \
  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(LAYOUT_CORES) $(3)

# pnr_unit UNIT,OUT_DIR,PARAMETERS
# The flow takes the netlist through its own synthesis step, which only copies
# it. Later calls get -o on the copied netlist and SDC, or make would synthesize
# again from the empty source list.
pnr_unit = (test -x "$(LAYOUT_EXE)" || { echo "pnr: laypnr not found"; exit 1; }; \
  rm -rf $(2) && mkdir -p $(2)/synth && start=$$(date +%s) && \
  echo "pnr: $(1): synthesis" && \
  $(SYNTHESIS) tools/synth.tcl $(1) $(RTL_F) $(SYNTH_SDC) $(SYNTH_PLATFORM) $(abspath $(2))/synth \
    $(SYNTH_THREADS) "$(3)" > $(2)/synth/synth.log 2>&1 || { echo "pnr: $(1): synthesis failed, see $(2)/synth"; exit 1; }; \
  echo "pnr: $(1): layout" && \
  $(call layout_make,$(abspath $(2)),$(1),do-yosys) > $(2)/flow.log 2>&1 && \
  results=$(abspath $(2))/results/asap7/$(1)/base && \
  $(call layout_make,$(abspath $(2)),$(1),-o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish) \
    >> $(2)/flow.log 2>&1 || { echo "pnr: $(1): the flow failed, see $(2)/flow.log"; tail -5 $(2)/flow.log; exit 1; }; \
  echo "$$(( $$(date +%s) - start ))" > $(2)/seconds; \
  python3 syn/pnr_report.py $(2) $(1))

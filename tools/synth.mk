# Synthesis commands

SYNTHESIS ?= gatesyn
FLOW_HOME ?= /opt/orfs/flow
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_SDC ?= syn/lmf_top.sdc
SYNTH_THREADS ?= 4

# synth_top TOP,OUT_DIR
synth_top = (test -d $(SYNTH_PLATFORM)/lib/NLDM || { echo "synth: no ASAP7 platform at $(SYNTH_PLATFORM)"; exit 1; }; \
  mkdir -p $(2) && { $(SYNTHESIS) tools/synth.tcl $(1) $(RTL_F) $(SYNTH_SDC) $(SYNTH_PLATFORM) $(2) \
  $(SYNTH_THREADS) 2>&1; echo $$? > $(2)/status; } | tee $(2)/synth.log | \
  grep --line-buffered -E '^synth:|FLOW-04[0-2]|ERROR'; exit $$(cat $(2)/status))

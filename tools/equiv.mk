# Equivalence of a changed unit with the repository's own

EQUIVALENCE := eqcheck
EQUIV_LIB_DIR = $(SYNTH_PLATFORM)/lib/NLDM
EQUIV_LIBS = $(addprefix $(EQUIV_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
EQUIV_WALL ?= 600
EQUIV_RESET ?= rst_n
EQUIV_PARAMS ?=
equiv_lib_list = $(patsubst %,'%'$(comma),$(wordlist 2,99,$(EQUIV_LIBS))) '$(firstword $(EQUIV_LIBS))'
comma := ,

# equiv_write_job TOP[,MODE,WALL]
# Write the job of one unit, the reference against the netlist, both from reset
# (a unit without a reset is compared from any start state)
equiv_write_job = { \
  echo "input_paths:"; \
  echo "  - ['in/gold.v', 'in/gold.v.boxes']"; \
  echo "  - ['in/net.v', 'in/gold.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$(equiv_lib_list)]"; \
  $(if $(EQUIV_RESET),echo "mode: $(or $(2),reset)"; echo "reset: {$(EQUIV_RESET): 0}"; echo "reset_cycles: 1";,echo "mode: replace";) \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/st']"; \
  echo "budget_wall_s: $(or $(3),$(EQUIV_WALL))"; \
  echo "report_json: report.json"; \
  echo "log_file: eqcheck.log"; } > job.yaml

# equiv_unit TOP,GOLDEN_ROOT,OUT_DIR
# EQUIV_PARAMS sets parameters of the top (Cfg=lmf_pkg::LmfCfgMin for the min build).
# The reference is read from GOLDEN_ROOT and the netlist is synthesized from the
# current folder, with the macro's ports from GOLDEN_ROOT. eqcheck refuses inputs in its own folder, so they go in in/.
equiv_unit = (test -d $(EQUIV_LIB_DIR) || { echo "equiv: no ASAP7 platform at $(SYNTH_PLATFORM)"; exit 1; }; \
  rm -rf $(3) && mkdir -p $(3)/in && \
  (cd $(2) && $(SYNTHESIS) ref --top $(1) $(addprefix -G ,$(EQUIV_PARAMS)) --empty-blackboxes -o $(abspath $(3))/in/gold.v \
    syn/macros.v $$(cat rtl/rtl.f)) > $(3)/ref.log 2>&1 && \
  $(SYNTHESIS) --top $(1) $(addprefix -G ,$(EQUIV_PARAMS)) $(addprefix --lib ,$(EQUIV_LIBS)) --empty-blackboxes --same-polarity \
    --threads 2 --stages $(3)/in/st -o $(3)/in/net.v $(2)/syn/macros.v $$(cat rtl/rtl.f) > $(3)/synth.log 2>&1 || \
    { echo "equiv: $(1) could not be read or synthesized, see $(3)"; exit 1; }; \
  cd $(3) && $(call equiv_write_job,$(1)) && $(EQUIVALENCE) --config job.yaml > run.log 2>&1; \
  status=$$?; grep -h "Verdict" run.log | tail -1; \
  case $$status in 0) echo "equiv: $(1) equivalent";; 1) echo "equiv: $(1) differs";; \
    *) echo "equiv: $(1) no answer (status $$status)";; esac; exit $$status)

# Equivalence of each unit's synthesized and routed netlist with its RTL

EQUIV_UNITS := lmf_axi_port lmf_coh_port lmf_admit lmf_hazard lmf_wbuf lmf_bank_track lmf_sched \
  lmf_rob lmf_qos lmf_csr lmf_subch lmf_rh_track
PNR_DIR ?= $(OUT)/pnr
EQUIV_THREADS ?= 2
NETLIST_EQUIV_WALL ?= 1800
EQUIV_MIN_PARAMS := Cfg=lmf_pkg::LmfCfgMin

# Set top and params from the unit name, where NAME_min is the unit of the min build
equiv_unit_top = top=$${unit%_min}; params=; [ "$$top" = "$$unit" ] || params="$(EQUIV_MIN_PARAMS)"

# equiv_rebuild DIR
# Synthesize the unit as the layout does, with the stages of the run in DIR/stages.
equiv_rebuild = (rm -rf $(1) && mkdir -p $(1) && \
  $(SYNTHESIS) tools/synth.tcl $$top $(RTL_F) $(SYNTH_SDC) $(SYNTH_PLATFORM) $(abspath $(1)) \
    $(SYNTH_THREADS) "$$params" $(abspath $(1))/stages > $(1)/synth.log 2>&1 || \
  { echo "equiv: $$unit could not be synthesized, see $(1)/synth.log"; exit 1; })

# equiv_check NETLIST,STAGES,WORK_DIR[,DEF]
# Prove NETLIST equal to the RTL of the unit in this folder and write one line to WORK_DIR/result.txt.
# Cells that connect no pin (tap, fill and decap cells) are dropped from the copy that is proved.
# Every cell of the DEF that has a function must be in the netlist.
# The job runs in mode replace after one reset cycle. Synthesis ties a bit of unreset storage
# that is only ever written with a constant to that constant, and an empty FIFO shows it at its
# output, so the RTL must be allowed to power up in whichever state matches the netlist.
equiv_check = (rm -rf $(3)/in && mkdir -p $(3)/in && \
  $(SYNTHESIS) ref --top $$top $$(for p in $$params; do printf -- '-G %s ' "$$p"; done) --empty-blackboxes \
    --findings $(3)/findings.txt -o $(3)/in/gold.v syn/macros.v $$(cat $(RTL_F)) > $(3)/ref.log 2>&1 || \
    { echo "equiv: $$unit reference could not be written, see $(3)/ref.log"; exit 1; }; \
  python3 syn/strip_physical_cells.py $(1) $(3)/in/net.v --report $(3)/dropped.txt \
    $(if $(4),--def $(4) --liberty $(EQUIV_LIBS)) > $(3)/strip.log 2>&1 || \
    { echo "equiv: $$unit netlist could not be read, see $(3)/strip.log"; exit 1; }; \
  cp -rl $(2) $(3)/in/st 2>/dev/null || cp -r $(2) $(3)/in/st; \
  $(call equiv_stage_boxes,$(3)/in); \
  kept=$$(awk 'NR == 1 {print $$4}' $(3)/strip.log); \
  dropped=$$(awk 'NR == 1 {n = $$6} NR == 2 {n += $$2} END {print n}' $(3)/strip.log); \
  echo "equiv: $$unit $$kept cells, $$dropped tap, fill and decap cells left out, proving"; \
  start=$$(date +%s); \
  (cd $(3) && $(call equiv_write_job,$$top,replace,$(NETLIST_EQUIV_WALL)) && \
    echo "threads: $(EQUIV_THREADS)" >> job.yaml && \
    $(EQUIVALENCE) --config job.yaml > run.log 2>&1); \
  status=$$?; seconds=$$(( $$(date +%s) - start )); \
  case $$status in 0) result=equivalent;; 1) result=differs;; *) result="no answer (status $$status)";; esac; \
  grep -h "Verdict" $(3)/run.log | tail -1; \
  echo "equiv: $$unit $$result in $$seconds s"; \
  printf "%-16s %8s %8s %6s  %s\n" $$unit $$kept $$dropped $$seconds "$$result" > $(3)/result.txt; \
  exit $$status)

# equiv_stage_boxes IN_DIR
# The stages name the register-file macro but do not define it, and eqcheck leaves out every
# stage it cannot read, so the reference's black boxes are added to a copy of each such stage.
equiv_stage_boxes = boxes=$$(sed -n 's/^module \([A-Za-z_0-9$$]*\).*/\1/p' $(1)/gold.v.boxes); \
  for stage in $(1)/st/*.v; do for box in $$boxes; do \
    if grep -q "^ *$$box " $$stage; then cat $$stage $(1)/gold.v.boxes > $$stage.boxed && \
      mv $$stage.boxed $$stage; break; fi; \
  done; done

# equiv_table DIR,UNITS
equiv_table = { printf "%-16s %8s %8s %6s  %s\n" unit cells physical time result; \
  for unit in $(2); do cat $(1)/$$unit/result.txt 2>/dev/null || \
    printf "%-16s %8s %8s %6s  %s\n" $$unit - - - "no result"; done; } > $(1)/results.txt; \
  cat $(1)/results.txt

# equiv_routed WORK_DIR
# The hints must come from the synthesis run that the layout read. Its own stages are taken where
# the layout kept them. Otherwise the unit is synthesized again, which gives the same netlist byte
# for byte from the same inputs, and the rebuild counts only if it matches the one laid out.
equiv_routed = (rm -rf $(1) && mkdir -p $(1) && \
  routed=$$(find $(PNR_DIR)/$$unit -path '*/base/6_final.v' 2>/dev/null | head -1); \
  laid=$$(find $(PNR_DIR)/$$unit -path '*/base/1_2_yosys.v' 2>/dev/null | head -1); \
  if [ -z "$$routed" ] || [ -z "$$laid" ]; then \
    echo "equiv: $$unit has no routed netlist in $(PNR_DIR)/$$unit"; \
    printf "%-16s %8s %8s %6s  %s\n" $$unit - - - "missing netlist" > $(1)/result.txt; exit 1; fi; \
  hints=$$(find $(PNR_DIR)/$$unit -name hints.lec 2>/dev/null | head -1); \
  if [ -n "$$hints" ]; then stages=$$(dirname $$hints); else \
    stages=$(1)/synth/stages; \
    echo "equiv: $$unit synthesizing again for the stages"; \
    $(call equiv_rebuild,$(1)/synth) || exit 1; \
    cmp -s $(1)/synth/$$top.v $$laid || { \
      echo "equiv: $$unit synthesized again differs from $$laid, so the RTL or constraints have changed"; \
      printf "%-16s %8s %8s %6s  %s\n" $$unit - - - "no hints" > $(1)/result.txt; exit 1; }; fi; \
  sha256sum $$routed > $(1)/netlist.sha256; \
  echo "equiv: $$unit routed netlist $$routed (sha256 $$(cut -c1-16 $(1)/netlist.sha256)), stages $$stages"; \
  $(call equiv_check,$$routed,$$stages,$(1),$$(dirname $$routed)/6_final.def))

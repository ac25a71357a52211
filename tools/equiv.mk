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
  lmf_rob lmf_qos lmf_csr lmf_subch
PNR_DIR ?= $(OUT)/pnr
EQUIV_THREADS ?= 2
NETLIST_EQUIV_WALL ?= 1800

# equiv_rebuild TOP,DIR
# Synthesize TOP as the layout does, with the stages of the run in DIR/stages.
equiv_rebuild = (rm -rf $(2) && mkdir -p $(2) && \
  $(SYNTHESIS) tools/synth.tcl $(1) $(RTL_F) $(SYNTH_SDC) $(SYNTH_PLATFORM) $(abspath $(2)) \
    $(SYNTH_THREADS) $(abspath $(2))/stages > $(2)/synth.log 2>&1 || \
  { echo "equiv: $(1) could not be synthesized, see $(2)/synth.log"; exit 1; })

# equiv_check TOP,NETLIST,STAGES,WORK_DIR[,DEF]
# Prove NETLIST equal to the RTL of TOP in this folder and write one line to WORK_DIR/result.txt.
# Cells that connect no pin (tap, fill and decap cells) are dropped from the copy that is proved.
# Every cell of the DEF that has a function must be in the netlist.
# The job runs in mode replace after one reset cycle. Synthesis ties a bit of unreset storage
# that is only ever written with a constant to that constant, and an empty FIFO shows it at its
# output, so the RTL must be allowed to power up in whichever state matches the netlist.
equiv_check = (rm -rf $(4)/in && mkdir -p $(4)/in && \
  $(SYNTHESIS) ref --top $(1) --empty-blackboxes --findings $(4)/findings.txt -o $(4)/in/gold.v \
    syn/macros.v $$(cat $(RTL_F)) > $(4)/ref.log 2>&1 || \
    { echo "equiv: $(1) reference could not be written, see $(4)/ref.log"; exit 1; }; \
  python3 syn/strip_physical_cells.py $(2) $(4)/in/net.v --report $(4)/dropped.txt \
    $(if $(5),--def $(5) --liberty $(EQUIV_LIBS)) > $(4)/strip.log 2>&1 || \
    { echo "equiv: $(1) netlist could not be read, see $(4)/strip.log"; exit 1; }; \
  cp -rl $(3) $(4)/in/st 2>/dev/null || cp -r $(3) $(4)/in/st; \
  kept=$$(awk 'NR == 1 {print $$4}' $(4)/strip.log); \
  dropped=$$(awk 'NR == 1 {n = $$6} NR == 2 {n += $$2} END {print n}' $(4)/strip.log); \
  echo "equiv: $(1) $$kept cells, $$dropped tap, fill and decap cells left out, proving"; \
  start=$$(date +%s); \
  (cd $(4) && $(call equiv_write_job,$(1),replace,$(NETLIST_EQUIV_WALL)) && \
    echo "threads: $(EQUIV_THREADS)" >> job.yaml && \
    $(EQUIVALENCE) --config job.yaml > run.log 2>&1); \
  status=$$?; seconds=$$(( $$(date +%s) - start )); \
  case $$status in 0) result=equivalent;; 1) result=differs;; *) result="no answer (status $$status)";; esac; \
  grep -h "Verdict" $(4)/run.log | tail -1; \
  echo "equiv: $(1) $$result in $$seconds s"; \
  printf "%-16s %8s %8s %6s  %s\n" $(1) $$kept $$dropped $$seconds "$$result" > $(4)/result.txt; \
  exit $$status)

# equiv_table DIR,UNITS
equiv_table = { printf "%-16s %8s %8s %6s  %s\n" unit cells physical time result; \
  for unit in $(2); do cat $(1)/$$unit/result.txt 2>/dev/null || \
    printf "%-16s %8s %8s %6s  %s\n" $$unit - - - "no result"; done; } > $(1)/results.txt; \
  cat $(1)/results.txt

# equiv_routed TOP,WORK_DIR
# The hints must come from the synthesis run that the layout read. Its own stages are taken where
# the layout kept them. Otherwise the unit is synthesized again, which gives the same netlist byte
# for byte from the same inputs, and the rebuild counts only if it matches the one laid out.
equiv_routed = (rm -rf $(2) && mkdir -p $(2) && \
  routed=$$(find $(PNR_DIR)/$(1) -path '*/base/6_final.v' 2>/dev/null | head -1); \
  laid=$$(find $(PNR_DIR)/$(1) -path '*/base/1_2_yosys.v' 2>/dev/null | head -1); \
  if [ -z "$$routed" ] || [ -z "$$laid" ]; then \
    echo "equiv: $(1) has no routed netlist in $(PNR_DIR)/$(1)"; \
    printf "%-16s %8s %8s %6s  %s\n" $(1) - - - "missing netlist" > $(2)/result.txt; exit 1; fi; \
  hints=$$(find $(PNR_DIR)/$(1) -name hints.lec 2>/dev/null | head -1); \
  if [ -n "$$hints" ]; then stages=$$(dirname $$hints); else \
    stages=$(2)/synth/stages; \
    echo "equiv: $(1) synthesizing again for the stages"; \
    $(call equiv_rebuild,$(1),$(2)/synth) || exit 1; \
    cmp -s $(2)/synth/$(1).v $$laid || { echo "equiv: $(1) rebuilt netlist differs from $$laid"; \
      printf "%-16s %8s %8s %6s  %s\n" $(1) - - - "no hints" > $(2)/result.txt; exit 1; }; fi; \
  echo "equiv: $(1) routed netlist $$routed, stages $$stages"; \
  $(call equiv_check,$(1),$$routed,$$stages,$(2),$$(dirname $$routed)/6_final.def))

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

# Write the job of one unit, the reference against the netlist, both from reset
# (a unit without a reset is compared from any start state)
equiv_write_job = { \
  echo "input_paths:"; \
  echo "  - ['in/gold.v', 'in/gold.v.boxes']"; \
  echo "  - ['in/net.v', 'in/gold.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$(equiv_lib_list)]"; \
  $(if $(EQUIV_RESET),echo "mode: reset"; echo "reset: {$(EQUIV_RESET): 0}"; echo "reset_cycles: 1";,echo "mode: replace";) \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/st']"; \
  echo "budget_wall_s: $(EQUIV_WALL)"; \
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

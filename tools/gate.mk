# Gate-level simulation commands

GATE_CELL_DIR ?= $(SYNTH_PLATFORM)/verilog/stdcell
GATE_CELLS = $(addprefix -v $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_TESTS ?= rd_smoke wr_random

# Run the cells without timing, so every register starts unknown. The cell
# files carry a time unit, and the testbench is given the same one.
GATE_OPTIONS = -nospecify --timescale 1ns/1ps

gate_netlist = $(OUT)/synth/$(1)/$(1).v
gate_define = $(call build_define,$(if $(filter lmf_top_min,$(1)),min,default))

# gate_inputs TOP
gate_inputs = (test -d $(GATE_CELL_DIR) || { echo "gate: no ASAP7 cell models at $(GATE_CELL_DIR)"; exit 1; }; \
  test -f $(call gate_netlist,$(1)) || { echo "gate: no netlist $(call gate_netlist,$(1))," \
    "run make synth OUT=$(OUT) first"; exit 1; }; \
  newer=$$(find rtl -name '*.sv' -newer $(call gate_netlist,$(1)) | head -3 | paste -sd ' '); \
  test -z "$$newer" || echo "gate: warning: $$newer newer than the netlist of $(1)")

# gate_reset TOP,LOG
gate_reset = (start=$$(date +%s); \
  $(SIMULATOR) sim $(GATE_OPTIONS) $(call gate_define,$(1)) -f dv/gate/reset.f \
    $(call gate_netlist,$(1)) $(GATE_CELLS) --top lmf_reset_x_tb > $(2) 2>&1; \
  status=$$?; echo "simulator exit status $$status" >> $(2); \
  grep -q '^reset_x: PASSED' $(2) || status=1; \
  grep '^reset_x:' $(2) || tail -20 $(2); \
  echo "gate: $(1) reset from X, $$(( $$(date +%s) - start )) s, exit status $$status"; exit $$status)

# gate_test TOP,TEST,SEED,LOG
gate_test = (start=$$(date +%s); \
  $(SIMULATOR) sim $(GATE_OPTIONS) $(call gate_define,$(1)) -f dv/gate/gate.f \
    $(call gate_netlist,$(1)) $(GATE_CELLS) $(MODEL_C) --top lmf_tb --seed $(3) +TEST=$(2) > $(4) 2>&1; \
  status=$$?; echo "simulator exit status $$status" >> $(4); \
  grep -qE '^TEST .* PASSED$$' $(4) || status=1; \
  grep -E '^TEST ' $(4) || tail -20 $(4); \
  echo "gate: $(1) $(2), $$(( $$(date +%s) - start )) s, exit status $$status"; exit $$status)

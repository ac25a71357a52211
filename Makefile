# Luskentyre-MCFE build and test

BUILD ?=
TEST ?=
SEED ?= 1
JOBS ?= $(shell nproc)
OUT ?= build

RTL_F := rtl/rtl.f
SIM_F := rtl/sim.f
TB_F := dv/tb/tb.f
MODEL_C := $(filter-out dv/model/test_%,$(wildcard dv/model/*.c))
MODEL_LIB = $(OUT)/model/libmodel.so
SUITE := dv/tests/suite.txt
TOPS := lmf_top lmf_top_min
UNIT ?=
COVERAGE_RUNS ?= dv/coverage/runs.txt

# Units of each build that hold logic, laid out one at a time
PNR_UNITS := lmf_csr lmf_qos lmf_coh_port lmf_axi_port lmf_subch lmf_rob lmf_rh_track
PNR_UNITS_MIN := lmf_csr lmf_axi_port lmf_subch lmf_rob lmf_rh_track
pnr_min = $(filter min,$(BUILD))

include tools/flow.mk
include tools/synth.mk
include tools/equiv.mk
include tools/gate.mk
include tools/pnr.mk

.PHONY: all lint lint-format lint-verilator lint-slang test run-one elab unit coverage formal model synth gate $(addprefix gate-,$(TOPS)) mutants equiv \
  pnr synth-equiv pnr-equiv clean

all: lint test elab

# Lint both shipped builds
lint: lint-format lint-verilator lint-slang

# Every RTL file as the formatter writes it
lint-format:
	@echo "lint: verible-verilog-format on rtl/"
	@status=0; for file in $(wildcard rtl/*.sv rtl/sim/*.sv); do \
	  verible-verilog-format $$file | cmp -s - $$file || { echo "lint: $$file differs from the formatter's output"; status=1; }; \
	done; exit $$status

# Lint both tops at once, then print their logs
lint-verilator:
	@mkdir -p $(OUT)/lint
	@pids=; for top in $(TOPS); do \
	  echo "lint: verilator -Wall, top $$top"; \
	  verilator --lint-only -Wall --top-module $$top -f $(SIM_F) -f $(RTL_F) > $(OUT)/lint/$$top.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	cat $(addprefix $(OUT)/lint/,$(addsuffix .log,$(TOPS))); exit $$status

lint-slang:
	@for top in $(TOPS); do \
	  echo "lint: slang, top $$top"; \
	  slang -q --top $$top -f $(SIM_F) -f $(RTL_F) || exit 1; \
	done

# Run one test, or the suite of one build (both builds when BUILD is empty)
ifeq ($(TEST),)
test: unit $(MODEL_LIB)
	@mkdir -p $(OUT)/tests
	@dv/run_suite.sh $(SUITE) "$(BUILD)" $(JOBS) $(OUT)/tests "$(MAKE) --no-print-directory run-one"
else
test: run-one
endif

run-one: $(MODEL_LIB)
	@mkdir -p $(OUT)/tests
	@echo "test: $(TEST) seed $(SEED) build $(or $(BUILD),default)"
	@$(call sim_test,$(TEST),$(SEED),$(or $(BUILD),default),$(OUT)/tests/$(TEST).$(SEED).$(or $(BUILD),default).log)

# Unit benches of the scheduler, the ROB, the write buffer, the RAM FIFO and the row-hammer tracker
unit:
	@for bench in sched rob wbuf fifo_ram rh_track; do \
	  $(call sim_unit,$${bench},$(SEED),$(OUT)/unit/$${bench}.$(SEED).log) || exit 1; \
	done

# Formal proofs at 8 entries, outside CI
formal:
	@dv/formal/run_formal.sh $(abspath $(OUT))/formal

# Elaborate each build for synthesis: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(OUT)/elab
	@for top in $(TOPS); do \
	  echo "elab: $$top"; \
	  $(call elab_check,$$top,$(OUT)/elab/$$top.log) || exit 1; \
	done

# Line, branch and cover-point coverage of both builds under Verilator, on the
# suite lines of COVERAGE_RUNS
coverage:
	@COVERAGE_RUNS=$(COVERAGE_RUNS) dv/coverage/run_coverage.sh $(OUT)/coverage $(JOBS)

# Synthesize both builds at the slow corner, outside CI
synth:
	@for top in $(TOPS); do \
	  echo "synth: $$top"; \
	  $(call synth_top,$$top,$(OUT)/synth/$$top) || exit 1; \
	done

# Simulate each synthesized netlist from an unknown start, outside CI
gate: $(addprefix gate-,$(TOPS))

$(addprefix gate-,$(TOPS)): gate-%:
	@mkdir -p $(OUT)/gate
	@$(call gate_inputs,$*)
	@echo "gate: $* reset from X"
	@$(call gate_reset,$*,$(OUT)/gate/$*.reset_x.log)
	@for test in $(GATE_TESTS); do \
	  echo "gate: $* test $$test seed $(SEED)"; \
	  $(call gate_test,$*,$$test,$(SEED),$(OUT)/gate/$*.$$test.$(SEED).log) || exit 1; \
	done

# Place and route every unit of the build, or UNIT alone, outside CI
pnr:
	@status=0; for unit in $(or $(UNIT),$(if $(pnr_min),$(PNR_UNITS_MIN),$(PNR_UNITS))); do \
	  $(call pnr_unit,$$unit,$(OUT)/pnr/$${unit}$(if $(pnr_min),_min),$(if $(pnr_min),Cfg=lmf_pkg::LmfCfgMin)) \
	    || status=1; \
	done; exit $$status

# Reference model for the simulator
$(MODEL_LIB): $(MODEL_C) $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	@echo "model: compiling $@"
	@gcc -w -O1 -shared -fPIC -Idv/tb -Idv/tests -o $@.tmp $(MODEL_C) && mv $@.tmp $@

# Planted one-line faults against their tests
mutants:
	@OUT=$(abspath $(OUT)) JOBS=$(JOBS) dv/mutants/run.sh

# Prove UNIT of this folder equal to the one in GOLDEN
equiv:
	@$(call equiv_unit,$(UNIT),$(GOLDEN),$(OUT)/equiv/$(UNIT))

# Prove each unit's synthesized netlist equal to its RTL, outside CI
synth-equiv:
	@mkdir -p $(OUT)/synth-equiv
	@failed=0; for unit in $(or $(UNIT),$(EQUIV_UNITS)); do \
	  $(equiv_unit_top); \
	  rm -f $(OUT)/synth-equiv/$$unit/result.txt; \
	  echo "equiv: $$unit synthesizing"; \
	  { $(call equiv_rebuild,$(OUT)/synth-equiv/$$unit/synth) && \
	    $(call equiv_check,$(OUT)/synth-equiv/$$unit/synth/$$top.v,$(OUT)/synth-equiv/$$unit/synth/stages,$(OUT)/synth-equiv/$$unit); } || \
	    failed=1; \
	done; \
	$(call equiv_table,$(OUT)/synth-equiv,$(or $(UNIT),$(EQUIV_UNITS))); exit $$failed

# Prove each routed netlist in PNR_DIR equal to its RTL, outside CI
pnr-equiv:
	@mkdir -p $(OUT)/pnr-equiv
	@units="$(or $(UNIT),$(notdir $(patsubst %/,%,$(wildcard $(PNR_DIR)/lmf_*/))))"; \
	if [ -z "$$units" ]; then echo "equiv: no units in $(PNR_DIR)"; exit 1; fi; \
	failed=0; for unit in $$units; do \
	  $(equiv_unit_top); \
	  $(call equiv_routed,$(OUT)/pnr-equiv/$$unit) || failed=1; \
	done; \
	$(call equiv_table,$(OUT)/pnr-equiv,$$units); exit $$failed

# Ordering models, outside CI
model:
	@$(MAKE) --no-print-directory -C model OUT=$(abspath $(OUT))/model

clean:
	rm -rf $(OUT)

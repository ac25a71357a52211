# Tool commands: simulator, synthesis front end

SIMULATOR := poppy
SYNTHESIS := gatesyn

ifeq ($(shell command -v $(SIMULATOR)),)
$(error $(SIMULATOR) not found on PATH)
endif
ifeq ($(shell command -v $(SYNTHESIS)),)
$(error $(SYNTHESIS) not found on PATH)
endif

# Build define of the min configuration
build_define = $(if $(filter min,$(1)),+define+LMF_BUILD_MIN,)

# Random register contents at start for the random-start test
random_start = $(if $(filter random_start,$(1)),--two-state=random:$(2) --two-state-module lmf_top,)

# Threads of one run, all cores when SIM_THREADS is empty
sim_threads = $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS),)

# sim_test TEST,SEED,BUILD,LOG
# The reference model is loaded as the library MODEL_LIB. The simulator keeps no
# compiled image of a bench that loads a DPI library, so each test compiles the
# design again and takes no cache.
sim_test = ($(SIMULATOR) sim $(sim_threads) -f $(TB_F) \
  -sv_lib $(basename $(MODEL_LIB)) --top lmf_tb --seed $(2) $(call build_define,$(3)) $(call random_start,$(1),$(2)) \
  +TEST=$(1) > $(4) 2>&1; \
  status=$$?; echo "simulator exit status $$status" >> $(4); grep -E '^TEST ' $(4) || tail -20 $(4); \
  exit $$status)

# sim_unit BENCH,SEED,LOG
sim_unit = (mkdir -p $(dir $(3)) $(OUT)/cache/unit && $(SIMULATOR) sim --cache $(OUT)/cache/unit $(sim_threads) -I dv/unit/$(1) \
  -f $(SIM_F) -f $(RTL_F) -f dv/unit/$(1)/bench.f --top lmf_$(1)_tb --seed $(2) > $(3) 2>&1; \
  status=$$?; tail -3 $(3); exit $$status)

# elab_check TOP,LOG
elab_check = ($(SYNTHESIS) lint --top $(1) --rules chip --no-latches --check-all \
  --ours syn/macros.v --empty-blackboxes -f $(RTL_F) > $(2) 2>&1; \
  status=$$?; tail -5 $(2); exit $$status)

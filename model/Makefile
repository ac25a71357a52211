# Ordering models: generate, compile and run each one

OUT ?= ../build/model
MODELS := credit_loops hazard_pipeline
RUMUR_FLAGS_credit_loops := --deadlock-detection stuck
RUMUR_FLAGS_hazard_pipeline :=

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS):
	@command -v rumur > /dev/null || { echo "model: rumur not found (Debian package rumur)"; exit 1; }
	@mkdir -p $(OUT)
	@echo "model: $@"
	@rumur $(RUMUR_FLAGS_$@) $@.m --output $(OUT)/$@.c
	@cc -std=c11 -O2 -mcx16 -o $(OUT)/$@ $(OUT)/$@.c -lpthread
	@$(OUT)/$@ | tee $(OUT)/$@.log | tail -5
	@grep -q "No error found" $(OUT)/$@.log || { echo "model: $@ failed"; exit 1; }

# Ordering models: generate, compile and run each one

OUT ?= ../build/model
MODELS := credit_loops credit_loops_min hazard_pipeline
RUMUR_FLAGS_credit_loops := --threads 2 --deadlock-detection stuck
RUMUR_FLAGS_credit_loops_min := --threads 2 --deadlock-detection stuck
RUMUR_FLAGS_hazard_pipeline := --threads 2

SOURCE_credit_loops := credit_loops.m
SOURCE_credit_loops_min := $(OUT)/credit_loops_min.m
SOURCE_hazard_pipeline := hazard_pipeline.m

.PHONY: all $(MODELS)

all: $(MODELS)

# Derive the min build: the credit model without the coherent port
$(OUT)/credit_loops_min.m: credit_loops.m
	@mkdir -p $(OUT)
	@sed -e 's/^  CohEn: true;/  CohEn: false;/' -e 's/^--min //' \
	  -e '/^cover "coherent read holding its ROB line"/,+1d' $< > $@
	@grep -q '^  CohEn: false;' $@ || { echo "model: CohEn not found in $<"; exit 1; }

credit_loops_min: $(OUT)/credit_loops_min.m

$(MODELS):
	@command -v rumur > /dev/null || { echo "model: rumur not found (Debian package rumur)"; exit 1; }
	@mkdir -p $(OUT)
	@echo "model: $@"
	@rumur $(RUMUR_FLAGS_$@) $(SOURCE_$@) --output $(OUT)/$@.c
	@cc -std=c11 -O2 -mcx16 -o $(OUT)/$@ $(OUT)/$@.c -lpthread
	@$(OUT)/$@ | tee $(OUT)/$@.log | tail -5
	@grep -q "No error found" $(OUT)/$@.log || { echo "model: $@ failed"; exit 1; }

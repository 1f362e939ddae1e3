# =============================================================================
# Makefile
# Builds and runs the fetch protocol Murphi models
# =============================================================================

BUILD   ?= ../../build/murphi
RUMUR   ?= rumur
CC      ?= gcc
MODELS  := fetch_msgs fetch_pipe fetch_preempt
LIMIT   := 300

.PHONY: all $(MODELS)

all: $(MODELS)

$(BUILD)/%.c: %.m
	@mkdir -p $(@D)
	$(RUMUR) --threads 2 $< --output $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

# A model passes only when the verifier exits 0 and reports no error
$(MODELS): %: $(BUILD)/%
	timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; \
	  rc=$$?; tail -4 $(BUILD)/$@.log; \
	  [ $$rc -eq 0 ] && grep -q "No error found" $(BUILD)/$@.log

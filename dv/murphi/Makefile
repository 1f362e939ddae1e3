# =============================================================================
# Makefile
# Builds and runs the fetch protocol Murphi models
# =============================================================================

BUILD    ?= ../../build/murphi
RUMUR    ?= rumur
CC       ?= gcc
MODELS   := fetch_msgs fetch_pipe fetch_preempt
LIMIT    := 300

.PHONY: all check_tools models variants $(MODELS)

all: check_tools
	@failed=""; \
	for m in $(MODELS); do \
	  $(MAKE) --no-print-directory $$m || failed="$$failed $$m"; \
	done; \
	$(MAKE) --no-print-directory variants || failed="$$failed variants"; \
	if [ -n "$$failed" ]; then echo "model FAIL:$$failed"; exit 1; fi; \
	echo "model PASS: $(MODELS) and every variant"

models: $(MODELS)

check_tools:
	@command -v $(RUMUR) > /dev/null || { echo "$(RUMUR) not found (apt package rumur)"; exit 1; }
	@command -v $(CC) > /dev/null || { echo "$(CC) not found"; exit 1; }

$(BUILD)/%.c: %.m
	@mkdir -p $(@D)
	$(RUMUR) --threads 2 $< --output $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

# A model passes only when the verifier exits 0 within the limit, reports no
# error and hits every cover
$(MODELS): %: $(BUILD)/%
	@start=$$(date +%s); \
	  timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  states=$$(grep -E '^[[:space:]]*[0-9]+ states, ' $(BUILD)/$@.log | tail -1 | awk '{print $$1}'); \
	  if [ $$rc -eq 0 ] && grep -q "No error found" $(BUILD)/$@.log \
	     && ! grep -q "not hit" $(BUILD)/$@.log; then \
	    echo "$@ PASS states $$states time $$secs s"; \
	  else \
	    [ $$rc -eq 124 ] && echo "$@ timed out after $(LIMIT) s"; \
	    grep -v "states explored" $(BUILD)/$@.log | grep -E "error|Assertion|not hit|deadlock" | head -5; \
	    echo "$@ FAIL rc $$rc, log in $(BUILD)/$@.log"; exit 1; \
	  fi

# Each line of variants.txt names a wrong rule, which must be reported with
# its expected error. A variant that passes, times out or fails otherwise
# fails the target.
variants: check_tools
	@mkdir -p $(BUILD)/variants; rm -f $(BUILD)/variants/failed; \
	grep -v '^#' variants.txt | while read -r model name value expect; do \
	  [ -n "$$model" ] || continue; \
	  out=$(BUILD)/variants/$${model}_$${name}; \
	  sed -E "s/^  ($$name +): [0-9]+;/  \1: $$value;/" $$model.m > $$out.m; \
	  if ! grep -qE "^  $$name +: $$value;" $$out.m; then \
	    echo "$$model $$name=$$value FAIL constant not found"; echo x >> $(BUILD)/variants/failed; continue; fi; \
	  if ! { $(RUMUR) --threads 2 $$out.m --output $$out.c > $$out.rumur.log 2>&1 \
	         && $(CC) -O2 -mcx16 -o $$out $$out.c -lpthread; }; then \
	    echo "$$model $$name=$$value FAIL does not build"; echo x >> $(BUILD)/variants/failed; continue; fi; \
	  timeout $(LIMIT) $$out > $$out.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] && [ $$rc -ne 124 ] && grep -q "error(s) found" $$out.log \
	     && grep -qF "$$expect" $$out.log; then \
	    echo "$$model $$name=$$value rejected: $$expect"; \
	  else \
	    echo "$$model $$name=$$value FAIL rc $$rc, expected \"$$expect\", log in $$out.log"; \
	    echo x >> $(BUILD)/variants/failed; \
	  fi; \
	done; \
	if [ -s $(BUILD)/variants/failed ]; then rm -f $(BUILD)/variants/failed; exit 1; fi

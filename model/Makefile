# Murphi models

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
LIMIT ?= 300
THREADS ?= 0

MODELS := completion pipeline

.PHONY: all $(MODELS) clean
.SECONDARY:

all: $(MODELS)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --deadlock-detection stuck --threads $(THREADS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(MODELS): %: $(BUILD)/%
	@echo "model $@: checking"
	@status=0; \
	  ( time -p timeout $(LIMIT) $< ) > $(BUILD)/$@.log 2>&1 || status=$$?; \
	  grep -v "states explored in" $(BUILD)/$@.log | grep -A3 "error trace for" || true; \
	  grep -A2 "^State Space Explored" $(BUILD)/$@.log | tail -1 | sed "s/^[[:space:]]*/model $@: /"; \
	  grep "^real" $(BUILD)/$@.log | sed "s/^/model $@: /"; \
	  if [ $$status -eq 124 ]; then echo "model $@: FAIL, ran past $(LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	    echo "model $@: FAIL, see $(BUILD)/$@.log"; exit 1; fi; \
	  echo "model $@: pass"

clean:
	rm -rf $(BUILD)

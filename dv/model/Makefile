# ==============================================================================
# Makefile : protocol models, checked with rumur
# ==============================================================================

RUMUR    ?= rumur
CC       ?= cc
CFLAGS   ?= -O2 -mcx16
BUILD    ?= ../../build/model
MODELS   := $(basename $(wildcard *.m))

.PHONY: all $(MODELS) clean

all: $(MODELS)

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(MODELS): %: $(BUILD)/%
	timeout 300 $(BUILD)/$@

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)

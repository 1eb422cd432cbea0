# Protocol models

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_THREADS ?= 2
MODEL_BUILD ?= build/model
MODEL_DIR := dv/rumur
MODELS := tky_l2_msg tky_ctrl_pipe

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# Generate the verifier
$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection stuck --output $@ $<

# Compile it
$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# Run it and keep the log
$(addprefix model-,$(MODELS)): model-%: $(MODEL_BUILD)/%.bin
	@echo "checking $*"
	@/usr/bin/time -f "$* took %e s" $< 2>&1 | tee $(MODEL_BUILD)/$*.log
	@grep -q "No error found" $(MODEL_BUILD)/$*.log

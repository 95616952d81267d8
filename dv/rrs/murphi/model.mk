# =============================================================================
# model.mk
# Murphi model checks of the sequencer protocol
# =============================================================================

RUMUR ?= rumur
CC    ?= cc

MURPHI_DIR     := dv/rrs/murphi
MURPHI_BUILD   := $(BUILD)/rrs-murphi
MURPHI_MODELS  := ryg_rrs_protocol ryg_rrs_sched_pipe
MURPHI_CFLAGS  ?= -O2 -mcx16
MURPHI_FLAGS   ?= --deadlock-detection stuck --set-capacity 268435456
MURPHI_TIMEOUT ?= 1800

.PHONY: model model-rrs-protocol model-rrs-sched-pipe
.PRECIOUS: $(MURPHI_BUILD)/%.c $(MURPHI_BUILD)/%.bin

model: model-rrs-protocol model-rrs-sched-pipe

model-rrs-protocol: $(MURPHI_BUILD)/ryg_rrs_protocol.log
model-rrs-sched-pipe: $(MURPHI_BUILD)/ryg_rrs_sched_pipe.log

# -----------------------------------------------------------------------------
# Verifiers
# -----------------------------------------------------------------------------
$(MURPHI_BUILD)/%.c: $(MURPHI_DIR)/%.m
	@mkdir -p $(MURPHI_BUILD)
	$(RUMUR) $(MURPHI_FLAGS) --output $@ $<

$(MURPHI_BUILD)/%.bin: $(MURPHI_BUILD)/%.c
	$(CC) $(MURPHI_CFLAGS) -o $@ $< -lpthread

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# The log is written only by a run that finds no error and reaches every
# cover, so a failed or cut-off run is repeated by the next make. On failure
# the trace is printed without the progress lines.
$(MURPHI_BUILD)/%.log: $(MURPHI_BUILD)/%.bin
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MURPHI_TIMEOUT) $< > $@.run 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -v 'states explored in' $@.run > $@.trace; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $@.run; then \
	  cat $@.trace; \
	  echo "$*: failed with status $$status after $$((end - start)) s"; \
	  exit 1; \
	fi; \
	grep -E 'hit|states, ' $@.trace; \
	echo "$*: passed in $$((end - start)) s"; \
	mv $@.trace $@

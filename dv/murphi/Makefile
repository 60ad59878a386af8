# Murphi models of the translation fence

RUMUR ?= rumur
MODEL_BUILD ?= ../../build/murphi
THREADS ?= 2
TIME_LIMIT ?= 300

MODELS := sk_fence_msg sk_walker_pipe

RUMUR_FLAGS := --threads $(THREADS) --pack-state off --deadlock-detection stuttering
VERIFIER_CFLAGS := -std=c11 -O2 -mcx16

.PHONY: all clean $(MODELS)
.SECONDARY:

all: $(MODELS)

# Generate and compile each verifier
$(MODEL_BUILD)/%.c: %.m
	@command -v $(RUMUR) > /dev/null || { echo "FAIL: $(RUMUR) not found, install the Debian package rumur"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@echo "generating $@"
	@$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	@echo "compiling $@"
	@$(CC) $(VERIFIER_CFLAGS) -o $@ $< -lpthread

# Run a verifier and fail on an error, a counterexample or the time limit
$(MODELS): %: $(MODEL_BUILD)/%.bin
	@echo "checking $@ (limit $(TIME_LIMIT) s)"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $(MODEL_BUILD)/$@.bin > $(MODEL_BUILD)/$@.log 2>&1; \
	status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(MODEL_BUILD)/$@.log | tail -n 1); \
	if [ $$status -eq 124 ]; then \
	  echo "FAIL: $@ ran past $(TIME_LIMIT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$@.log; then \
	  sed -n '/error trace for/{n;n;p;}' $(MODEL_BUILD)/$@.log; \
	  grep -E '^(Startstate|Rule) ' $(MODEL_BUILD)/$@.log; \
	  tail -n 3 $(MODEL_BUILD)/$@.log; \
	  echo "FAIL: $@ (exit $$status), full trace in $(MODEL_BUILD)/$@.log"; exit 1; \
	fi; \
	echo "PASS: $@, $$states states in $$elapsed s"

clean:
	rm -f $(foreach model,$(MODELS),$(MODEL_BUILD)/$(model).c $(MODEL_BUILD)/$(model).bin $(MODEL_BUILD)/$(model).log)

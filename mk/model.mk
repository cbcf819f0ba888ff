RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_TIMEOUT ?= 300
MODEL_DIR := $(BUILD_DIR)/model
MODELS := $(basename $(notdir $(wildcard model/*.m)))

# one verifier per model, run with a time limit, passing only on a clean finish
define model_rule
model-$(1): model/$(1).m
	@command -v $$(RUMUR) > /dev/null || { echo "rumur not found, install it with: apt-get install -y rumur"; exit 1; }
	@mkdir -p $$(MODEL_DIR)
	$$(RUMUR) --quiet --pack-state off --output $$(MODEL_DIR)/$(1).c $$<
	$$(MODEL_CC) $$(MODEL_CFLAGS) -o $$(MODEL_DIR)/$(1) $$(MODEL_DIR)/$(1).c -lpthread
	@start=$$$$(date +%s); \
	timeout $$(MODEL_TIMEOUT) $$(MODEL_DIR)/$(1) > $$(MODEL_DIR)/$(1).log 2>&1; status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	states=$$$$(sed -n 's/^[[:space:]]*\([0-9]*\) states,.*/\1/p' $$(MODEL_DIR)/$(1).log); \
	if [ $$$$status -eq 0 ] && grep -q 'No error found' $$(MODEL_DIR)/$(1).log; then \
	  echo "model $(1): passed, $$$${states} states in $$$${seconds} s"; \
	else \
	  sed -n '/error trace for/,/^End of the error trace/p' $$(MODEL_DIR)/$(1).log | head -n 400; \
	  echo "model $(1): failed (exit $$$$status after $$$${seconds} s), log in $$(MODEL_DIR)/$(1).log"; \
	  exit 1; \
	fi
.PHONY: model-$(1)
endef

$(foreach name,$(MODELS),$(eval $(call model_rule,$(name))))

.PHONY: model
model: $(addprefix model-,$(MODELS))
	@test -n "$(MODELS)" || { echo "no models found in model/"; exit 1; }

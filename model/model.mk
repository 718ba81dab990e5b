# Murphi models of the order protocol and the slot pipeline, checked with Rumur.
# Include from the top Makefile, or run alone with `make -f model/model.mk model`.

MODEL_DIR     := model
MODEL_OUT     := $(or $(BUILD),build)/model
MODEL_LIMIT   ?= 300
MODEL_THREADS ?= 2
MODEL_CC      ?= cc

# Each run names its model and the constants it overrides
MODEL_RUNS ?= order_protocol slot_pipeline slot_pipeline_deep

order_protocol_MODEL     := order_protocol
slot_pipeline_MODEL      := slot_pipeline
slot_pipeline_deep_MODEL := slot_pipeline
slot_pipeline_deep_SET   := Operations=4 Stalls=false

# Extra overrides for every selected run, as Name=value words
MODEL_SET ?=

# Run every model even when one fails
MAKEFLAGS += --keep-going

.PHONY: model $(addprefix model-,$(MODEL_RUNS))

model: $(addprefix model-,$(MODEL_RUNS))

$(addprefix model-,$(MODEL_RUNS)): model-%:
	@command -v rumur >/dev/null 2>&1 || { echo "FAIL  model $*  (rumur is missing: apt-get install rumur)"; exit 1; }
	@mkdir -p $(MODEL_OUT)
	@cp $(MODEL_DIR)/$($*_MODEL).m $(MODEL_OUT)/$*.m
	@for pair in $($*_SET) $(MODEL_SET); do \
	  name=$${pair%%=*}; value=$${pair#*=}; \
	  grep -q -E "^  $$name : [^;]*;" $(MODEL_OUT)/$*.m || { echo "FAIL  model $*  (no constant $$name)"; exit 1; }; \
	  sed -i -E "s/^(  $$name : )[^;]*;/\1$$value;/" $(MODEL_OUT)/$*.m; \
	done
	@rumur --quiet --deadlock-detection stuck --threads $(MODEL_THREADS) \
	  --output $(MODEL_OUT)/$*.c $(MODEL_OUT)/$*.m > $(MODEL_OUT)/$*.log 2>&1 \
	  || { echo "FAIL  model $*  (rumur, $(MODEL_OUT)/$*.log)"; exit 1; }
	@$(MODEL_CC) -std=c11 -O2 -mcx16 -pthread -o $(MODEL_OUT)/$* $(MODEL_OUT)/$*.c >> $(MODEL_OUT)/$*.log 2>&1 \
	  || { echo "FAIL  model $*  (compile, $(MODEL_OUT)/$*.log)"; exit 1; }
	@status=0; (cd $(MODEL_OUT) && timeout $(MODEL_LIMIT) ./$* > $*.log 2>&1) || status=$$?; \
	states=$$(sed -n -E 's/^[[:space:]]*([0-9]+) states,.*/\1/p' $(MODEL_OUT)/$*.log | tail -n 1); \
	if [ $$status -eq 0 ]; then \
	  echo "ok    model $*  ($$states states)"; \
	elif [ $$status -eq 124 ]; then \
	  echo "FAIL  model $*  (no result within $(MODEL_LIMIT) s, $(MODEL_OUT)/$*.log)"; exit 1; \
	else \
	  echo "FAIL  model $*  ($(MODEL_OUT)/$*.log)"; \
	  grep -E 'failed|deadlock|not hit|out-of-range|undefined' $(MODEL_OUT)/$*.log | sed 's/^[[:space:]]*/      /' | head -n 5; \
	  exit 1; \
	fi

# =============================================================================
# model.mk : record cache Murphi models checked with rumur
# =============================================================================

RUMUR      ?= rumur
MODEL_CC   ?= gcc
MODEL_TIME ?= 300
MODEL_DIR   = $(BUILD)/model

MODELS       = rec_msg rec_pipe
MODEL_FLAGS  = --threads 2 --pack-state off
MODEL_CFLAGS = -O2 -mcx16

# Pipeline variants without one of the set stalls; each must fail
MODEL_MUTANTS = rec_pipe_no_p1 rec_pipe_no_p2
rec_pipe_no_p1_SED = s/^  STALL_P1 : true;/  STALL_P1 : false;/
rec_pipe_no_p2_SED = s/^  STALL_P2 : true;/  STALL_P2 : false;/

.PHONY: model $(addprefix model-,$(MODELS)) $(addprefix model-,$(MODEL_MUTANTS))

model: $(addprefix model-,$(MODELS)) $(addprefix model-,$(MODEL_MUTANTS))

$(addprefix model-,$(MODELS)): model-%:
	mkdir -p $(MODEL_DIR)
	$(RUMUR) $(MODEL_FLAGS) --output $(MODEL_DIR)/$*.c model/$*.m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	timeout $(MODEL_TIME) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; \
	  status=$$?; grep -v 'thread [0-9]*:' $(MODEL_DIR)/$*.log | tail -n 4; \
	  if [ $$status -ne 0 ]; then echo "$*: verifier exit $$status"; exit 1; fi; \
	  grep -q 'No error found' $(MODEL_DIR)/$*.log || { echo "$*: no verdict"; exit 1; }

$(addprefix model-,$(MODEL_MUTANTS)): model-%:
	mkdir -p $(MODEL_DIR)
	sed -e '$($*_SED)' model/rec_pipe.m > $(MODEL_DIR)/$*.m
	! cmp -s model/rec_pipe.m $(MODEL_DIR)/$*.m
	$(RUMUR) $(MODEL_FLAGS) --output $(MODEL_DIR)/$*.c $(MODEL_DIR)/$*.m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	timeout $(MODEL_TIME) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; \
	  status=$$?; grep -E 'failed' $(MODEL_DIR)/$*.log | head -n 1; \
	  if [ $$status -ne 1 ]; then echo "$*: expected a counterexample, exit $$status"; exit 1; fi; \
	  grep -q 'error trace' $(MODEL_DIR)/$*.log || { echo "$*: no counterexample"; exit 1; }

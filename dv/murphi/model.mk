MURPHI_SRC_DIR     ?= dv/murphi
MURPHI_BUILD_DIR   ?= $(BUILD)/murphi
RUMUR              ?= rumur
MURPHI_RUMUR_FLAGS ?= --colour off
MURPHI_CC          ?= gcc
MURPHI_CFLAGS      ?= -O2 -mcx16
MURPHI_LDLIBS      ?= -lpthread
MURPHI_TIMEOUT     ?= 300

MURPHI_MODELS   := tk_messages tk_build
MURPHI_SOURCES  := $(addprefix $(MURPHI_SRC_DIR)/,$(addsuffix .m,$(MURPHI_MODELS)))
MURPHI_CHECKERS := $(addprefix $(MURPHI_BUILD_DIR)/,$(MURPHI_MODELS))

# FAULT VARIANTS
# One variant per FAULT_* constant above zero in a model, named after the model with -faultN.
# Their checkers run on one thread so that each trace is a shortest one.
murphi_fault_numbers = $(shell sed -n 's/^  FAULT_[A-Z0-9_]*: *\([1-9][0-9]*\);.*/\1/p' $(MURPHI_SRC_DIR)/$(1).m)

MURPHI_VARIANTS         := $(foreach m,$(MURPHI_MODELS),$(addprefix $(m)-fault,$(call murphi_fault_numbers,$(m))))
MURPHI_VARIANT_SOURCES  := $(addprefix $(MURPHI_BUILD_DIR)/faults/,$(addsuffix .m,$(MURPHI_VARIANTS)))
MURPHI_VARIANT_CHECKERS := $(addprefix $(MURPHI_BUILD_DIR)/faults/,$(MURPHI_VARIANTS))

.PHONY: model model-faults

# CHECK THE MODELS
model: $(MURPHI_CHECKERS)
	@status=0; \
	for m in $(MURPHI_MODELS); do \
	  log=$(MURPHI_BUILD_DIR)/$$m.log; \
	  start=$$(date +%s); \
	  rc=0; \
	  timeout $(MURPHI_TIMEOUT) $(MURPHI_BUILD_DIR)/$$m > $$log 2>&1 || rc=$$?; \
	  wall=$$(( $$(date +%s) - start )); \
	  explored=$$(grep -E '[0-9]+ states, [0-9]+ rules fired' $$log | tail -n 1 | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -eq 124 ]; then \
	    echo "$$m: FAIL, no result within $(MURPHI_TIMEOUT) s ($$log)"; status=1; \
	  elif [ $$rc -ne 0 ]; then \
	    echo "$$m: FAIL, exit $$rc after $$wall s ($$log)"; \
	    grep -m 1 -E 'failed|violated|not hit|deadlock' $$log; status=1; \
	  else \
	    echo "$$m: pass, $$explored Wall time $$wall s."; \
	  fi; \
	done; \
	exit $$status

# CHECK THAT EVERY PLANTED FAULT IS FOUND
model-faults: $(MURPHI_VARIANT_CHECKERS)
	@status=0; \
	for v in $(MURPHI_VARIANTS); do \
	  log=$(MURPHI_BUILD_DIR)/faults/$$v.log; \
	  rc=0; \
	  timeout $(MURPHI_TIMEOUT) $(MURPHI_BUILD_DIR)/faults/$$v > $$log 2>&1 || rc=$$?; \
	  found=$$(grep -m 1 -E 'Assertion failed|invariant .* failed|violated|deadlock' $$log | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -eq 124 ]; then \
	    echo "$$v: FAIL, no result within $(MURPHI_TIMEOUT) s"; status=1; \
	  elif [ $$rc -eq 0 ] || [ -z "$$found" ]; then \
	    echo "$$v: FAIL, fault not found ($$log)"; status=1; \
	  else \
	    echo "$$v: found, $$found"; \
	  fi; \
	done; \
	exit $$status

# GENERATE AND COMPILE
$(addsuffix .c,$(MURPHI_CHECKERS)): $(MURPHI_BUILD_DIR)/%.c: $(MURPHI_SRC_DIR)/%.m
	@mkdir -p $(@D)
	$(RUMUR) $(MURPHI_RUMUR_FLAGS) --output $@ $<

$(MURPHI_CHECKERS): $(MURPHI_BUILD_DIR)/%: $(MURPHI_BUILD_DIR)/%.c
	$(MURPHI_CC) $(MURPHI_CFLAGS) -o $@ $< $(MURPHI_LDLIBS)

$(MURPHI_VARIANT_SOURCES): $(MURPHI_BUILD_DIR)/faults/%.m: $(MURPHI_SOURCES)
	@mkdir -p $(@D)
	sed 's/^  FAULT: 0;/  FAULT: $(lastword $(subst -fault, ,$*));/' \
	  $(MURPHI_SRC_DIR)/$(firstword $(subst -fault, ,$*)).m > $@
	grep -q '^  FAULT: $(lastword $(subst -fault, ,$*));' $@

$(addsuffix .c,$(MURPHI_VARIANT_CHECKERS)): $(MURPHI_BUILD_DIR)/faults/%.c: $(MURPHI_BUILD_DIR)/faults/%.m
	$(RUMUR) $(MURPHI_RUMUR_FLAGS) --threads 1 --output $@ $<

$(MURPHI_VARIANT_CHECKERS): $(MURPHI_BUILD_DIR)/faults/%: $(MURPHI_BUILD_DIR)/faults/%.c
	$(MURPHI_CC) $(MURPHI_CFLAGS) -o $@ $< $(MURPHI_LDLIBS)

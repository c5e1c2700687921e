# PROOFS
# A proof is named FILE-TASK after its SymbiYosys file and task. A time-out
# or an undecided result fails the target like a counterexample does.
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 900
FORMAL_PROOFS := inclusion-safe inclusion-cover fusion-safe write_order-safe write_order-fair queue-safe queue-fair fusion-cover
FORMAL_SOURCES := $(wildcard dv/formal/fv_*.sv dv/formal/*.sby) $(RTL_SOURCES) rtl/tk_assert.svh

# An option or engine line may belong to one task ("fair: mode prove").
sby_setting = $(shell awk -v key=$(3) -v task=$(2): \
	'$$1 == key { value = $$2 } $$1 == task && $$2 == key { value = $$3 } END { print value }' \
	dv/formal/$(1).sby)
sby_engine = $(shell awk -v task=$(2): '/^\[/ { section = $$0; next } \
	section == "[engines]" && NF { if ($$1 == task) { $$1 = ""; value = $$0 } \
	else if ($$1 !~ /:$$/) { value = $$0 } } END { sub(/^ /, "", value); print value }' \
	dv/formal/$(1).sby)
proof_file = $(firstword $(subst -, ,$(1)))
proof_task = $(lastword $(subst -, ,$(1)))

$(FORMAL_BUILD)/%.result: $(FORMAL_SOURCES)
	@mkdir -p $(@D)
	@proof=$*; file=$${proof%%-*}; task=$${proof#*-}; \
	mode='$(call sby_setting,$(call proof_file,$*),$(call proof_task,$*),mode)'; \
	depth='$(call sby_setting,$(call proof_file,$*),$(call proof_task,$*),depth)'; \
	engine='$(call sby_engine,$(call proof_file,$*),$(call proof_task,$*))'; \
	start=$$(date +%s); \
	( cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$$proof $$file.sby $$task ) \
		> $(FORMAL_BUILD)/$$proof.log 2>&1 || true; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$proof/status 2>/dev/null || echo ERROR); \
	if [ $$seconds -ge $(FORMAL_TIMEOUT) ]; then status=TIMEOUT; fi; \
	case "$$mode" in \
		bmc) kind="bounded, depth $$depth" ;; \
		cover) kind="every cover reached within depth $$depth" ;; \
		prove) if [ "$${engine%% *}" = abc ]; then kind="unbounded (PDR)"; \
			else kind="unbounded (k-induction, depth $$depth)"; fi ;; \
		*) kind="mode $$mode" ;; \
	esac; \
	echo "$$status $$proof: $$kind, $$engine, $$seconds s" > $@; \
	cat $@

formal:
	@rm -f $(FORMAL_PROOFS:%=$(FORMAL_BUILD)/%.result)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_PROOFS:%=$(FORMAL_BUILD)/%.result) || true
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
		result=$(FORMAL_BUILD)/$$proof.result; \
		if [ -f $$result ] && [ "$$(cut -d' ' -f1 $$result)" = PASS ]; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); \
			echo "FAILED: $$proof: $$(cat $$result 2>/dev/null || echo no result) ($(FORMAL_BUILD)/$$proof.log)"; fi; \
	done; \
	echo "$$passed proofs passed, $$failed failed"; \
	[ $$failed = 0 ]

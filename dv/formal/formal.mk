# ============================================================================
# formal.mk : SymbiYosys proofs on wrappers of the real units
# ============================================================================

SBY            ?= sby
FORMAL_TIMEOUT ?= 900

# name, sby file and task
FORMAL_PROOFS  := deinterleave:deinterleave: \
                  output:output: \
                  viterbi_compare:viterbi_compare:s4 \
                  viterbi_compare_s3:viterbi_compare:s3 \
                  viterbi_compare_s5:viterbi_compare:s5 \
                  viterbi_spread:viterbi_spread:zero \
                  viterbi_spread_known_s3:viterbi_spread:known_s3 \
                  viterbi_spread_known_s4:viterbi_spread:known_s4 \
                  viterbi_spread_known_s5:viterbi_spread:known_s5 \
                  viterbi_separation:viterbi_separation: \
                  rs_syndromes:rs_syndromes: \
                  framer_separation:framer_separation: \
                  engine_prefilter:engine_accumulator:prefilter \
                  engine_matched:engine_accumulator:matched \
                  context_store:context_store:latency1 \
                  context_store_latency2:context_store:latency2 \
                  engine_datapath:engine_datapath:datapath \
                  $(foreach task,pair_pp pair_pn pair_np pair_nn centre_pp centre_pn centre_np centre_nn,\
                    engine_multiplier_$(task):engine_datapath:$(task))

FORMAL_NAMES   := $(foreach proof,$(FORMAL_PROOFS),$(word 1,$(subst :, ,$(proof))))

.PHONY: formal $(addprefix formal-,$(FORMAL_NAMES))

# Every proof runs even when another fails, and each prints one verdict line
formal:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_NAMES)) \
	  > $(BUILD)/formal/summary.log 2>&1; \
	grep "^formal " $(BUILD)/formal/summary.log; \
	passed=$$(grep -c "^formal .*: PASS" $(BUILD)/formal/summary.log); \
	echo "formal: $$passed of $(words $(FORMAL_NAMES)) proofs passed"; \
	[ $$passed -eq $(words $(FORMAL_NAMES)) ]

# A proof passes only on a PASS status; a time-out or an undecided proof fails
define FORMAL_RULE
formal-$(1):
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$(1)
	@timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(BUILD)/formal/$(1) dv/formal/$(2).sby $(3) \
	  > $(BUILD)/formal/$(1).log 2>&1; \
	status=$$$$(cut -d' ' -f1 $(BUILD)/formal/$(1)/status 2>/dev/null); \
	mode=$$$$(sed -n 's/^mode *//p' $(BUILD)/formal/$(1)/config.sby 2>/dev/null); \
	depth=$$$$(sed -n 's/^depth *//p' $(BUILD)/formal/$(1)/config.sby 2>/dev/null); \
	case "$$$$mode" in prove) kind="unbounded, k-induction at depth $$$$depth" ;; *) kind="bounded, depth $$$$depth" ;; esac; \
	if [ "$$$$status" = PASS ]; then \
	  echo "formal $(1): PASS ($$$$kind)"; \
	else \
	  echo "formal $(1): FAIL (status $$$${status:-none}, $$$$kind, log $(BUILD)/formal/$(1).log)"; \
	  exit 1; \
	fi
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULE,$(word 1,$(subst :, ,$(proof))),$(word 2,$(subst :, ,$(proof))),$(word 3,$(subst :, ,$(proof))))))

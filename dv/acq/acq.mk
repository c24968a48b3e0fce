# ============================================================================
# acq.mk : svk_acq unit tests
# ============================================================================

ACQ_SOURCES := -f rtl/common/svk_common.f -f rtl/acq/svk_acq.f \
               -f rtl/checkers/svk_acq_checkers.f dv/acq/tb_acq.sv

# $(1) test name, $(2) case
define acq_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): venv
	mkdir -p $(BUILD)/$(1)
	$(PYTHON) dv/acq/acq_test.py generate $(BUILD)/$(1) --case $(2)
	$(call sim_build,acq,tb_acq,$(ACQ_SOURCES))
	$(BUILD)/tb/acq/tb_acq $(SIM_RUN_ARGS) +stimulus=$(BUILD)/$(1)/stimulus.txt \
	  +results=$(BUILD)/$(1)/results.txt | tee $(BUILD)/$(1)/sim.log
	$(PYTHON) dv/acq/acq_test.py check $(BUILD)/$(1)
endef

$(eval $(call acq_test,acq_target,target))
$(eval $(call acq_test,acq_sweep,sweep))
$(eval $(call acq_test,acq_control,control))
$(eval $(call acq_test,acq_random,random))
$(eval $(call acq_test,acq_merge,merge))
$(eval $(call acq_test,acq_stale,stale))
$(eval $(call acq_test,acq_8psk_target,8psk_target))
$(eval $(call acq_test,acq_8psk_sweep,8psk_sweep))

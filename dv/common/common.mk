# ============================================================================
# common.mk : FIFO and RAM wrapper tests
# ============================================================================

TESTS += common_fifo common_ram common_context_store

COMMON_RAM_SOURCES := rtl/common/svk_ram_pkg.sv rtl/common/svk_fifo.sv rtl/common/svk_ram_1r1w.sv rtl/common/svk_ram_1rw.sv \
                      -f rtl/checkers/svk_common_checkers.f \
                      dv/common/tb_ram_1r1w_agent.sv dv/common/tb_ram_1rw_agent.sv \
                      dv/common/tb_svk_ram.sv

.PHONY: test-common_fifo test-common_ram test-common_context_store

test-common_fifo:
	@set -eo pipefail; dir=$(BUILD)/common_fifo; rm -rf $$dir; mkdir -p $$dir; \
	$(call sim_build,fifo,tb_svk_fifo,rtl/common/svk_fifo.sv rtl/checkers/svk_common_checker_fifo.sv \
	  dv/common/tb_svk_fifo.sv); \
	$(BUILD)/tb/fifo/tb_svk_fifo $(SIM_RUN_ARGS) +verilator+seed+3 | tee $$dir/sim.log; \
	grep -q "^TEST PASSED" $$dir/sim.log && ! grep -q "TEST FAILED" $$dir/sim.log

# Same traffic through the behavioural view and the ASAP7 macro view
test-common_ram: venv
	@set -eo pipefail; dir=$(BUILD)/common_ram; rm -rf $$dir; mkdir -p $$dir; \
	for view in flop macro; do \
	  defines=; [ $$view = macro ] && defines="+define+SVK_ASAP7_MACROS -f rtl/common/asap7/svk_asap7_macros.f"; \
	  $(call sim_build,ram_$$view,tb_svk_ram,$$defines $(COMMON_RAM_SOURCES)); \
	  $(BUILD)/tb/ram_$$view/tb_svk_ram $(SIM_RUN_ARGS) +verilator+seed+5 +trace=$$dir/trace_$$view.txt \
	    > $$dir/sim_$$view.log || { cat $$dir/sim_$$view.log; echo "TEST FAILED simulation"; exit 1; }; \
	  grep -q "^view passed" $$dir/sim_$$view.log || { cat $$dir/sim_$$view.log; echo "TEST FAILED $$view view"; exit 1; }; \
	done; \
	$(PYTHON) dv/common/ram_views.py $$dir/trace_flop.txt $$dir/trace_macro.txt $$dir/sim_macro.log

COMMON_CONTEXT_SOURCES := rtl/common/svk_ram_pkg.sv rtl/common/svk_ram_1r1w.sv rtl/common/svk_context_store.sv \
                          rtl/checkers/svk_common_checker_ram_1r1w.sv \
                          rtl/checkers/svk_common_checker_context_store.sv \
                          dv/common/tb_svk_context_store.sv

# Four shapes in both views, the large ones on macros in the macro view
test-common_context_store:
	@set -eo pipefail; dir=$(BUILD)/common_context_store; rm -rf $$dir; mkdir -p $$dir; \
	for view in flop macro; do \
	  defines=; [ $$view = macro ] && defines="+define+SVK_ASAP7_MACROS -f rtl/common/asap7/svk_asap7_macros.f"; \
	  $(call sim_build,context_$$view,tb_svk_context_store,$$defines $(COMMON_CONTEXT_SOURCES)); \
	  $(BUILD)/tb/context_$$view/tb_svk_context_store $(SIM_RUN_ARGS) +verilator+seed+7 \
	    > $$dir/sim_$$view.log 2>&1 || true; \
	  sed "s/^/$$view view: /" $$dir/sim_$$view.log | grep -v "^$$view view: - "; \
	  grep -q "^TEST PASSED" $$dir/sim_$$view.log || { echo "TEST FAILED $$view view"; exit 1; }; \
	done; echo "TEST PASSED"

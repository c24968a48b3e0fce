# ============================================================================
# viterbi.mk : Viterbi decoder unit tests
# ============================================================================

VITERBI_SOURCES := -f rtl/common/svk_common.f -f rtl/viterbi/svk_viterbi.f \
                   rtl/checkers/svk_common_checker_input_buffer.sv -f rtl/checkers/svk_viterbi_checkers.f \
                   dv/viterbi/tb_svk_viterbi.sv

# build-viterbi-tb: test folder, NUM_CARRIERS, SOFT_WIDTH
define build-viterbi-tb
	mkdir -p $(1)
	$(call sim_build,viterbi_$(2)_$(3),tb_svk_viterbi,-GNUM_CARRIERS=$(2) -GSOFT_WIDTH=$(3) $(VITERBI_SOURCES))
endef

TESTS += viterbi_decode
.PHONY: test-viterbi_decode
test-viterbi_decode: venv
	$(call build-viterbi-tb,$(BUILD)/viterbi_decode,16,4)
	$(PYTHON) dv/viterbi/gen_decode.py --carriers 16 --soft-width 4 --seed 11 \
	  --stimulus $(BUILD)/viterbi_decode/stimulus.txt --expected $(BUILD)/viterbi_decode/expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=11 +ready_percent=35 +valid_percent=70 +stall_start=8000 +stall_cycles=30000 \
	  +min_held_checks=10 \
	  +stimulus=$(BUILD)/viterbi_decode/stimulus.txt +expected=$(BUILD)/viterbi_decode/expected.txt
	@# sixteen carriers at 7/8 at one code bit per clock, 0.875 steps per clock offered
	$(PYTHON) dv/viterbi/gen_decode.py --carriers 16 --soft-width 4 --seed 13 --steps 2800 --rate 7/8 \
	  --stimulus $(BUILD)/viterbi_decode/capacity_stimulus.txt --expected $(BUILD)/viterbi_decode/capacity_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=13 +min_rate_milli=790 +min_timing_checks=10 +min_held_checks=10 \
	  +stimulus=$(BUILD)/viterbi_decode/capacity_stimulus.txt +expected=$(BUILD)/viterbi_decode/capacity_expected.txt
	@# one carrier at 0.315 steps per clock and fifteen at 0.021, 0.63 in all, against the buffer bound
	$(PYTHON) dv/viterbi/gen_decode.py --carriers 16 --soft-width 4 --seed 19 --steps 896 --lead-steps 13440 --rate 7/8 \
	  --stimulus $(BUILD)/viterbi_decode/bound_stimulus.txt --expected $(BUILD)/viterbi_decode/bound_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=19 +valid_percent=72 +level_bound=854 \
	  +min_timing_checks=10 +min_alone_periods=10 +min_held_checks=10 \
	  +stimulus=$(BUILD)/viterbi_decode/bound_stimulus.txt +expected=$(BUILD)/viterbi_decode/bound_expected.txt
	@# every rate at low Eb/N0, where paths do not always merge within the traceback
	$(PYTHON) dv/viterbi/gen_noisy.py --soft-width 4 --seed 17 \
	  --stimulus $(BUILD)/viterbi_decode/noisy_stimulus.txt --expected $(BUILD)/viterbi_decode/noisy_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=17 +ready_percent=60 +valid_percent=90 +min_held_checks=10 \
	  +stimulus=$(BUILD)/viterbi_decode/noisy_stimulus.txt +expected=$(BUILD)/viterbi_decode/noisy_expected.txt

TESTS += viterbi_decode_corner
.PHONY: test-viterbi_decode_corner
test-viterbi_decode_corner: venv
	$(call build-viterbi-tb,$(BUILD)/viterbi_decode_corner,1,5)
	$(PYTHON) dv/viterbi/gen_decode.py --carriers 1 --soft-width 5 --seed 12 --steps 3000 \
	  --stimulus $(BUILD)/viterbi_decode_corner/stimulus.txt --expected $(BUILD)/viterbi_decode_corner/expected.txt
	$(BUILD)/tb/viterbi_1_5/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=12 +ready_percent=90 +valid_percent=100 \
	  +stimulus=$(BUILD)/viterbi_decode_corner/stimulus.txt +expected=$(BUILD)/viterbi_decode_corner/expected.txt

# Four restarts of one carrier inside one of its blocks, while another runs,
# and one restart in the issue clock of a block
TESTS += viterbi_epoch_wrap
.PHONY: test-viterbi_epoch_wrap
test-viterbi_epoch_wrap: venv
	$(call build-viterbi-tb,$(BUILD)/viterbi_epoch_wrap,16,4)
	$(PYTHON) dv/viterbi/gen_wrap.py --soft-width 4 --seed 23 --restarts 4 \
	  --stimulus $(BUILD)/viterbi_epoch_wrap/stimulus.txt --expected $(BUILD)/viterbi_epoch_wrap/expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=23 +ready_percent=80 +valid_percent=100 \
	  +min_block_restarts=4 \
	  +stimulus=$(BUILD)/viterbi_epoch_wrap/stimulus.txt +expected=$(BUILD)/viterbi_epoch_wrap/expected.txt
	@# one restart in the clock that the carrier's block issues in, a clock after its pick
	$(PYTHON) dv/viterbi/gen_wrap.py --soft-width 4 --seed 29 --issue-restart \
	  --stimulus $(BUILD)/viterbi_epoch_wrap/issue_stimulus.txt --expected $(BUILD)/viterbi_epoch_wrap/issue_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=29 +ready_percent=80 +valid_percent=100 \
	  +min_issue_restarts=1 \
	  +stimulus=$(BUILD)/viterbi_epoch_wrap/issue_stimulus.txt +expected=$(BUILD)/viterbi_epoch_wrap/issue_expected.txt

# Rate-1/2 BER against the floating-point decoder, 200,000 bits per point
TESTS += viterbi_ber_target

.PHONY: test-viterbi_ber_target
test-viterbi_ber_target: venv
	$(call build-viterbi-tb,$(BUILD)/viterbi_ber_target,16,4)
	$(PYTHON) dv/viterbi/gen_ber.py --points 2.5,2.75,3.0,3.25,3.5,3.75,4.0 --seed 5 \
	  --stimulus $(BUILD)/viterbi_ber_target/stimulus.txt --expected $(BUILD)/viterbi_ber_target/expected.txt \
	  --reference $(BUILD)/viterbi_ber_target/reference.json
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=5 +count_only +max_cycles=8000000 \
	  +stimulus=$(BUILD)/viterbi_ber_target/stimulus.txt +expected=$(BUILD)/viterbi_ber_target/expected.txt \
	  > $(BUILD)/viterbi_ber_target/sim.log
	$(PYTHON) dv/viterbi/ber_check.py --reference $(BUILD)/viterbi_ber_target/reference.json \
	  --log $(BUILD)/viterbi_ber_target/sim.log

# Rate-2/3 8PSK with max-log soft values against the floating-point decoder
# on the unquantized values, 200,000 bits per point
TESTS += viterbi_ber_8psk_target

.PHONY: test-viterbi_ber_8psk_target
test-viterbi_ber_8psk_target: venv
	$(call build-viterbi-tb,$(BUILD)/viterbi_ber_8psk_target,16,4)
	$(PYTHON) dv/viterbi/gen_ber_8psk.py --points 4.75,5.0,5.25,5.5,5.75,6.0,6.25 --seed 7 \
	  --stimulus $(BUILD)/viterbi_ber_8psk_target/stimulus.txt --expected $(BUILD)/viterbi_ber_8psk_target/expected.txt \
	  --reference $(BUILD)/viterbi_ber_8psk_target/reference.json
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=7 +count_only +max_cycles=8000000 \
	  +stimulus=$(BUILD)/viterbi_ber_8psk_target/stimulus.txt +expected=$(BUILD)/viterbi_ber_8psk_target/expected.txt \
	  > $(BUILD)/viterbi_ber_8psk_target/sim.log
	$(PYTHON) dv/viterbi/ber_check.py --reference $(BUILD)/viterbi_ber_8psk_target/reference.json \
	  --log $(BUILD)/viterbi_ber_8psk_target/sim.log

# The same comparison on 2,000,000 bits per point, where the error counts
# near BER 1e-4 resolve a fraction of a decibel. Three points keep 1e-4
# bracketed for either decoder. About fifteen minutes.
.PHONY: test-viterbi_ber_long_target
test-viterbi_ber_long_target: venv
	$(call build-viterbi-tb,$(BUILD)/viterbi_ber_long_target,16,4)
	$(PYTHON) dv/viterbi/gen_ber.py --points 3.0,3.5,4.0 --seed 21 --bits 2000000 \
	  --stimulus $(BUILD)/viterbi_ber_long_target/stimulus.txt --expected $(BUILD)/viterbi_ber_long_target/expected.txt \
	  --reference $(BUILD)/viterbi_ber_long_target/reference.json
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=21 +count_only +max_cycles=20000000 \
	  +stimulus=$(BUILD)/viterbi_ber_long_target/stimulus.txt +expected=$(BUILD)/viterbi_ber_long_target/expected.txt \
	  > $(BUILD)/viterbi_ber_long_target/sim.log
	$(PYTHON) dv/viterbi/ber_check.py --reference $(BUILD)/viterbi_ber_long_target/reference.json \
	  --log $(BUILD)/viterbi_ber_long_target/sim.log

# Bursts of terminated code bits from the burst transmitter's encoder: every
# rate and soft width, 1, 3 and 16 packets, bursts back to back, last blocks
# of every length, continuous carriers beside, noise, a restart with a last
# block pending, and the heaviest burst load against the buffer bound
TESTS += viterbi_flush
.PHONY: test-viterbi_flush
test-viterbi_flush: venv
	$(call build-viterbi-tb,$(BUILD)/viterbi_flush,16,4)
	$(call build-viterbi-tb,$(BUILD)/viterbi_flush,16,3)
	$(call build-viterbi-tb,$(BUILD)/viterbi_flush,16,5)
	$(call build-viterbi-tb,$(BUILD)/viterbi_flush,1,5)
	@# every rate with 1, 16 and 3 packets, noise, continuous carriers, a restart, at each soft width
	for width in 3 4 5; do \
	  $(PYTHON) dv/viterbi/gen_flush.py --scenario mixed --carriers 16 --soft-width $$width --seed 3$$width \
	    --stimulus $(BUILD)/viterbi_flush/mixed_$$width.txt --expected $(BUILD)/viterbi_flush/mixed_$${width}_expected.txt && \
	  $(BUILD)/tb/viterbi_16_$$width/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=3$$width +ready_percent=80 +valid_percent=90 \
	    +min_flush_restarts=1 +min_flush_checks=25 \
	    +stimulus=$(BUILD)/viterbi_flush/mixed_$$width.txt +expected=$(BUILD)/viterbi_flush/mixed_$${width}_expected.txt \
	  || exit 1; \
	done
	@# last blocks of every length from 1 to 128 at every rate (even lengths only at 2/3)
	$(PYTHON) dv/viterbi/gen_flush.py --scenario sweep --carriers 15 --soft-width 4 --seed 37 \
	  --stimulus $(BUILD)/viterbi_flush/sweep.txt --expected $(BUILD)/viterbi_flush/sweep_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=37 +ready_percent=90 +valid_percent=100 \
	  +max_cycles=4000000 +min_flush_checks=576 \
	  +stimulus=$(BUILD)/viterbi_flush/sweep.txt +expected=$(BUILD)/viterbi_flush/sweep_expected.txt
	@# the same lengths at low Eb/N0, bit-exact against the model's burst decoder
	$(PYTHON) dv/viterbi/gen_flush.py --scenario sweep --carriers 15 --soft-width 4 --seed 41 --ebn0 2.5 --exact \
	  --stimulus $(BUILD)/viterbi_flush/exact.txt --expected $(BUILD)/viterbi_flush/exact_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=41 +ready_percent=70 +valid_percent=90 \
	  +max_cycles=4000000 +min_flush_checks=576 \
	  +stimulus=$(BUILD)/viterbi_flush/exact.txt +expected=$(BUILD)/viterbi_flush/exact_expected.txt
	@# three-packet bursts back to back at 5/6 and 7/8, odd last blocks of 41 and 43 steps
	$(PYTHON) dv/viterbi/gen_flush.py --scenario packets --carriers 2 --rates 5/6,7/8 --packets 3 --bursts 4 \
	  --soft-width 4 --seed 43 --ebn0 6.5 \
	  --stimulus $(BUILD)/viterbi_flush/back.txt --expected $(BUILD)/viterbi_flush/back_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=43 +min_flush_checks=8 \
	  +stimulus=$(BUILD)/viterbi_flush/back.txt +expected=$(BUILD)/viterbi_flush/back_expected.txt
	@# the same on a one-carrier build, each burst's first bit in the clock after the last bit of the one before
	$(PYTHON) dv/viterbi/gen_flush.py --scenario packets --carriers 1 --rates 7/8 --packets 3 --bursts 3 \
	  --soft-width 5 --seed 47 \
	  --stimulus $(BUILD)/viterbi_flush/alone.txt --expected $(BUILD)/viterbi_flush/alone_expected.txt
	$(BUILD)/tb/viterbi_1_5/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=47 +min_flush_checks=3 \
	  +stimulus=$(BUILD)/viterbi_flush/alone.txt +expected=$(BUILD)/viterbi_flush/alone_expected.txt
	@# heaviest case: one-packet bursts at 7/8 on sixteen carriers, one code bit per clock offered
	$(PYTHON) dv/viterbi/gen_flush.py --scenario packets --carriers 16 --rates 7/8 --packets 1 --bursts 6 \
	  --soft-width 4 --seed 53 \
	  --stimulus $(BUILD)/viterbi_flush/heavy.txt --expected $(BUILD)/viterbi_flush/heavy_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=53 +min_rate_milli=683 +min_flush_checks=96 \
	  +stimulus=$(BUILD)/viterbi_flush/heavy.txt +expected=$(BUILD)/viterbi_flush/heavy_expected.txt
	@# one carrier at 0.315 steps per clock and fifteen at 0.021, one-packet bursts at 7/8, against the buffer bound
	$(PYTHON) dv/viterbi/gen_flush.py --scenario packets --carriers 16 --rates 7/8 --packets 1 --bursts 1 --lead \
	  --soft-width 4 --seed 59 \
	  --stimulus $(BUILD)/viterbi_flush/bound.txt --expected $(BUILD)/viterbi_flush/bound_expected.txt
	$(BUILD)/tb/viterbi_16_4/tb_svk_viterbi $(SIM_RUN_ARGS) +seed=59 +valid_percent=72 +level_bound=921 \
	  +min_flush_checks=30 \
	  +stimulus=$(BUILD)/viterbi_flush/bound.txt +expected=$(BUILD)/viterbi_flush/bound_expected.txt

# ============================================================================
# m31.eqy : mutant 31, epoch field of a norm job
# ============================================================================
# The gate file list is written by run.sh before eqy starts. Every read of a
# job's epoch in the lane and its datapath is gated by the job not being a
# norm job, so the field is free for norm jobs.

[gold]
read_slang -f rtl/common/svk_common.f -f rtl/engine/svk_filter_engine.f --top svk_engine_prefilter_lane -G LANE_CARRIERS=2
prep -top svk_engine_prefilter_lane
memory -nomap

[gate]
read_slang -f rtl/common/svk_common.f -f build/eqy/m31/gate.f --top svk_engine_prefilter_lane -G LANE_CARRIERS=2
prep -top svk_engine_prefilter_lane
memory -nomap

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

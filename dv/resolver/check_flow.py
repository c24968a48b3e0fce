# ============================================================================
# check_flow.py : Resolver flow control and idle against the queue model
# ============================================================================

import argparse
import json
import sys
from collections import defaultdict

import check_resolver as cr

# stale symbols leave in one clock each, behind at most a full FIFO of
# symbols of three code bits and the pipeline
IDLE_LOW_LIMIT = 3 * 32 + 8
# the last restart of the plan drops at least this many code bits of its
# carrier from the FIFO
RESTART_DROPPED = 12


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--plan", required=True)
    parser.add_argument("--queue", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args()
    with open(args.plan) as f:
        cases = json.load(f)
    with open(args.queue) as f:
        queue = json.load(f)
    sent = defaultdict(int)
    idle = {}
    flow = None
    with open(args.log) as f:
        for line in f:
            w = line.split()
            if not w:
                continue
            if w[0] == "EMIT":
                sent[(int(w[1]), int(w[2]))] += 1
            elif w[0] == "IDLE":
                idle[(int(w[1]), int(w[2]))] = int(w[3])
            elif w[0] == "FLOW":
                flow = (int(w[1]), int(w[2]))
    failures = []
    if flow is None:
        print("TEST FAILED flow figures missing from the log")
        sys.exit(1)
    holds, peak = flow
    if holds:
        failures.append("carrier_resolver held for %d clocks, want none" % holds)
    if peak != queue["peak"]:
        failures.append("peak FIFO level %d, queue model %d" % (peak, queue["peak"]))

    # a restart that drops code bits found them inside the unit, so the idle
    # report falls in the next clock and rises once they have left
    restarts = 0
    deepest = 0
    last = max(cases, key=lambda case: (case["carrier"] == 0, case["generation"]))
    for case in cases:
        key = (case["carrier"], case["generation"])
        if key not in idle:
            continue
        dropped = len(cr.run_reference(case).emitted) - sent[key]
        low = idle[key]
        restarts += 1
        if dropped > 0 and low == 0:
            failures.append("carrier %d generation %d: %d code bits dropped at the restart, idle stayed high"
                            % (key[0], key[1], dropped))
        if low > IDLE_LOW_LIMIT:
            failures.append("carrier %d generation %d: idle low for %d clocks after the restart" % (*key, low))
        if case is last:
            deepest = dropped
            if dropped < RESTART_DROPPED:
                failures.append("last restart of carrier 0 dropped %d code bits, want at least %d"
                                % (dropped, RESTART_DROPPED))
    if restarts == 0:
        failures.append("no restart with an idle report in the log")
    for f in failures[:20]:
        print(f)
    if failures:
        print("TEST FAILED %d faults" % len(failures))
        sys.exit(1)
    print("TEST PASSED %d symbols in %d clocks without a hold, peak FIFO level %d of %d, %d restarts, "
          "%d code bits dropped at the last one" % (queue["symbols"], queue["clocks"], peak, queue["fifo_depth"],
                                                    restarts, deepest))


if __name__ == "__main__":
    main()

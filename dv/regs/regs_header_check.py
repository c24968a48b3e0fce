# ============================================================================
# regs_header_check.py : header, register table and package agree
# ============================================================================
"""Compares sw/svk_regs.h with the register tables and reports every mismatch."""

import re
import sys

import regs_map


def main():
    global_regs, carrier_regs = regs_map.load_doc()
    header = regs_map.load_header()
    errors = []

    def expect(name, value):
        if name not in header:
            errors.append(f"{name} missing from header")
        elif header[name] != value:
            errors.append(f"{name} = {header[name]:#x}, table gives {value:#x}")

    params = {"NUM_CARRIERS": 16, "INPUT_WIDTH": 14, "SOFT_WIDTH": 4}
    for registers in (global_regs, carrier_regs):
        for register in registers.values():
            expect(f"SVK_{register.name}", register.offset)
            reset = regs_map.register_reset(register, params)
            if f"SVK_{register.name}_RESET" in header and reset is not None:
                expect(f"SVK_{register.name}_RESET", reset)
            if register.name in ("EVENT_STATUS", "EVENT_ENABLE", "COUNTER_CLEAR"):
                continue
            if register.name.endswith("_COUNT"):
                continue
            for f in register.fields:
                expect(f"SVK_{register.name}_{f.name}_SHIFT", f.lsb)
                expect(f"SVK_{register.name}_{f.name}_MASK", f.mask)

    # Event bits come from the event table
    text = open(regs_map.DOC_PATH).read()
    events = regs_map.parse_list_table(text, "Events and counters")
    for bit, name, _source, _increment in events:
        expect(f"SVK_EVENT_{name}_SHIFT", int(bit))
    expect("SVK_EVENT_ALL_MASK", (1 << len(events)) - 1)
    expect("SVK_COUNTER_CLEAR_ALL_MASK",
           (1 << sum(1 for e in events if e[3] != "none")) - 1)
    expect("SVK_COUNTER_NUMBER", sum(1 for e in events if e[3] != "none"))

    # Counters are consecutive words in event order
    counters = sorted((r for r in carrier_regs.values() if r.name.endswith("_COUNT")),
                      key=lambda r: r.offset)
    for index, register in enumerate(counters):
        if not register.fields[0].description.startswith(f"Counter {index},"):
            errors.append(f"{register.name} is not counter {index}")
        expect(f"SVK_{register.name}", header["SVK_COUNTER_FIRST"] + 4 * index)

    # Address map constants stated in the map section
    expect("SVK_CARRIER_BASE", 0x1000)
    expect("SVK_CARRIER_STRIDE", 0x100)
    expect("SVK_COEF_BASE", 0x8000)
    expect("SVK_COEF_CARRIER_STRIDE", 0x800)
    expect("SVK_COEF_BANK_STRIDE", 0x100)
    banks = regs_map.parse_list_table(text, "Coefficient banks")
    for bank, name, index in banks:
        macro = {"HB1": "HALFBAND1", "HB2": "HALFBAND2", "HB3": "HALFBAND3",
                 "Compensator": "COMPENSATOR", "Matched filter": "MATCHED"}[name]
        expect(f"SVK_COEF_BANK_{macro}", int(bank))
        top = int(index.split()[-1])
        expect("SVK_COEF_MATCHED_SLOTS" if macro == "MATCHED" else "SVK_COEF_PREFILTER_SLOTS",
               top + 1)

    # Wait states
    waits = regs_map.parse_list_table(text, "Wait states")
    expect("SVK_WAIT_STATES", int(waits[0][1]))
    m = re.match(r"NUM_CARRIERS \+ (\d+)", waits[1][1])
    if not m or header["SVK_START_WAIT_STATES_BASE"] != int(m.group(1)):
        errors.append("START wait states differ between table and header")

    # Rule limit
    m = re.search(r"= (0x[0-9A-F]+)", text[text.index("aggregate symbol rate"):])
    limit = (2 ** 47 * 8000) // 33333
    if not m or int(m.group(1), 16) != limit:
        errors.append("rule 4 limit in the table is not floor(2^47 x 80 / 333.33)")

    # Modulation and code rate values from the MODE descriptions
    mode = {f.name: f.description for f in carrier_regs["MODE"].fields}
    for value, name in re.findall(r"(\d) (BPSK|QPSK|OQPSK|8PSK)", mode["MODULATION"]):
        expect(f"SVK_MODULATION_{name}", int(value))
    if len(re.findall(r"\d (?:BPSK|QPSK|OQPSK|8PSK)", mode["MODULATION"])) != 4:
        errors.append("MODULATION description does not name four modulations")

    # Start checks of the shadow set
    checks = {name: rule for name, rule in regs_map.parse_list_table(text, "Start checks of the shadow set")}
    m = re.fullmatch(r"ENABLE of BURST = 0, MODULATION = (\d) and FRAMES of ACQUISITION below (\d+)",
                     checks.get("8PSK acquisition frames", ""))
    if not m or int(m.group(1)) != header["SVK_MODULATION_8PSK"]:
        errors.append("8PSK frames check missing from the start check table")
    else:
        expect("SVK_ACQUISITION_FRAMES_MIN_8PSK", int(m.group(2)))

    m = re.fullmatch(r"ENABLE of BURST = 1 and MODULATION = (\d)", checks.get("OQPSK in burst mode", ""))
    if not m or int(m.group(1)) != header["SVK_MODULATION_OQPSK"]:
        errors.append("OQPSK burst check missing from the start check table")
    if not checks.get("Lock timer", "").startswith("ENABLE of BURST = 0, "):
        errors.append("lock timer check does not exempt burst carriers")

    # Legal ranges of BURST stated in the illegal values list
    m = re.search(r"\* PACKETS of BURST outside (\d+) to (\d+)\n\* CONFIRM of BURST above (\d+)", text)
    if not m:
        errors.append("BURST ranges missing from the illegal values")
    else:
        expect("SVK_BURST_PACKETS_MIN", int(m.group(1)))
        expect("SVK_BURST_PACKETS_MAX", int(m.group(2)))
        expect("SVK_BURST_CONFIRM_MAX", int(m.group(3)))

    m = re.fullmatch(r"MODULATION and CODE_RATE have ties \(G above 1\) and MAP_TIMEOUT of FRAMER "
                     r"is below (\d+)", checks.get("Map timeout", ""))
    if not m:
        errors.append("map timeout check missing from the start check table")
    else:
        expect("SVK_FRAMER_MAP_TIMEOUT_MIN_TIE", int(m.group(1)))

    m = re.fullmatch(r"MODULATION and CODE_RATE have ties \(G above 1\) and HITS of FRAMER "
                     r"is below (\d+)", checks.get("Framer hits", ""))
    if not m:
        errors.append("framer hits check missing from the start check table")
    else:
        expect("SVK_FRAMER_HITS_MIN_TIE", int(m.group(1)))

    # Decoded bits per symbol
    m = re.search(r"with b = (\d) for BPSK, (\d) for QPSK and OQPSK\s+and (\d) for 8PSK", text)
    if not m:
        errors.append("bits per symbol b missing from the lock timer rule")
        bits = {"BPSK": 1, "QPSK": 2, "8PSK": 3}
    else:
        bits = {"BPSK": int(m.group(1)), "QPSK": int(m.group(2)), "8PSK": int(m.group(3))}
        for name, value in (("BPSK", bits["BPSK"]), ("QPSK", bits["QPSK"]),
                            ("OQPSK", bits["QPSK"]), ("8PSK", bits["8PSK"])):
            expect(f"SVK_SYMBOL_BITS_{name}", value)

    # Lock timer: tie groups per rate and the smallest TIMEOUT of every modulation
    from fractions import Fraction
    timer = regs_map.parse_list_table(text, "Lock timer per code rate")
    names = ("1_2", "2_3", "3_4", "5_6", "7_8")
    if len(timer) != len(names):
        errors.append("lock timer table does not list five rates")
    settings = {name: header[f"SVK_RESOLVER_RATE_{name}_VALUE"] for name in names}
    map_timeout = (header["SVK_FRAMER_RESET"] & header["SVK_FRAMER_MAP_TIMEOUT_MASK"]) >> header["SVK_FRAMER_MAP_TIMEOUT_SHIFT"]
    hits = (header["SVK_FRAMER_RESET"] & header["SVK_FRAMER_HITS_MASK"]) >> header["SVK_FRAMER_HITS_SHIFT"]
    reset_timeout = header["SVK_CARRIER_TIMEOUT_RESET"]
    for index, row in enumerate(timer[:len(names)]):
        rate, period, group_quadrature, group_8psk = row[:4]
        name = names[index]
        expect(f"SVK_QPSK_TIE_GROUP_RATE_{name}", int(group_quadrature))
        expect(f"SVK_8PSK_TIE_GROUP_RATE_{name}", int(group_8psk))
        numerator, denominator = (int(v) for v in rate.split("/"))
        r = Fraction(numerator, denominator)
        if int(period) != denominator:
            errors.append(f"rate {rate}: puncturing period {period} is not the rate's")
        window = (settings[name] & header["SVK_RESOLVER_WINDOW_LOG2_MASK"]) >> header["SVK_RESOLVER_WINDOW_LOG2_SHIFT"]
        groups = {"BPSK": 1, "QPSK": int(group_quadrature), "8PSK": int(group_8psk)}
        for modulation, cell in zip(("BPSK", "QPSK", "8PSK"), row[4:7]):
            group = groups[modulation]
            bound = (r * (2 * 2 ** window + int(period)) +
                     ((group - 1) * map_timeout + max(hits, 1) + 1) * header["SVK_FRAMER_PERIOD_BITS"])
            least = -(-bound // (header["SVK_CARRIER_TIMEOUT_UNIT_SYMBOLS"] * bits[modulation] * r))
            checked = modulation == "8PSK" or group > 1
            value, _, note = cell.partition(",")
            if least != int(value):
                errors.append(f"rate {rate} {modulation}: smallest TIMEOUT is {least}, table gives {value}")
            if (note.strip() == "not checked") == checked or note.strip() not in ("", "not checked"):
                errors.append(f"rate {rate} {modulation}: cell {cell!r} marks the check wrongly")
            if least > reset_timeout:
                errors.append(f"rate {rate} {modulation}: reset TIMEOUT {reset_timeout} below {least}")

    # RESOLVER value of each rate from the resolver chapter's settings per rate
    rows = regs_map.parse_list_table(open(regs_map.RESOLVER_DOC_PATH).read(), "Settings per rate")
    if [row[0] for row in rows] != [name.replace("_", "/") for name in names]:
        errors.append("settings per rate do not list the five rates in order")
    for name, row in zip(names, rows):
        window, threshold, margin = (int(cell) for cell in row[1:4])
        value = ((window << header["SVK_RESOLVER_WINDOW_LOG2_SHIFT"]) |
                 (margin << header["SVK_RESOLVER_MARGIN_SHIFT"]) |
                 (threshold << header["SVK_RESOLVER_THRESHOLD_SHIFT"]))
        if int(row[5], 16) != value:
            errors.append(f"rate {row[0]}: RESOLVER value {row[5]} does not hold its fields")
        if value == 0:
            errors.append(f"rate {row[0]}: setting is the reserved RESOLVER value 0")
        expect(f"SVK_RESOLVER_RATE_{name}_VALUE", value)

    # Hypothesis number layout
    m = re.search(r"hypothesis number of the resolver, map x (\d+) \+\s+phase", text)
    if not m:
        errors.append("hypothesis number layout missing from the live status section")
    else:
        expect("SVK_HYPOTHESIS_MAP_SHIFT", int(m.group(1)).bit_length() - 1)
        expect("SVK_HYPOTHESIS_PHASE_MASK", int(m.group(1)) - 1)

    # Every shadow field and every field formed at START names a field of svk_carrier_config_t
    package = open("rtl/common/svk_pkg.sv").read()
    struct = package[package.index("typedef struct packed {\n    // tuner"):]
    struct = struct[:struct.index("} svk_carrier_config_t")]
    struct_fields = re.findall(r"^\s*(?:logic|svk_\w+)\b[^;/]*\s(\w+);", struct, re.M)
    shadow = [f.description.split()[0].rstrip(",") for r in carrier_regs.values() if r.offset >= 0x80
              for f in r.fields]
    shadow += [row[0] for row in regs_map.parse_list_table(text, "Fields formed at START")]
    if sorted(shadow) != sorted(struct_fields):
        errors.append(f"shadow fields {sorted(set(struct_fields) ^ set(shadow))} differ "
                      "from svk_carrier_config_t")

    for line in errors:
        print("header check:", line)
    if errors:
        print(f"TEST FAILED {len(errors)} mismatches between header and register table")
        return 1
    print(f"header check: {len(global_regs) + len(carrier_regs)} registers compared")
    print("TEST PASSED regs_header")
    return 0


if __name__ == "__main__":
    sys.exit(main())

# ============================================================================
# svk_regmap.py : register header reader and APB program writer
# ============================================================================

import re

DEFINE = re.compile(r"^\s*#define\s+(SVK_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")


def read_header(path):
    """Object-like SVK_ defines of the register header as integers."""
    values = {}
    with open(path) as header:
        for line in header:
            match = DEFINE.match(line)
            if match:
                values[match.group(1)] = int(match.group(2), 0)
    return values


class CarrierAddress(int):
    """Address of a carrier register that keeps the carrier and the register
    name, so that a failed read can name both."""

    def __new__(cls, address, carrier, name):
        value = super().__new__(cls, address)
        value.carrier = carrier
        value.name = name
        return value


class RegisterMap:
    def __init__(self, path):
        self.values = read_header(path)
        for needed in ("SVK_CARRIER_BASE", "SVK_CARRIER_STRIDE", "SVK_COEF_BASE", "SVK_CONTROL",
                       "SVK_STATUS", "SVK_MER_ERROR", "SVK_MER_SIGNAL"):
            if needed not in self.values:
                raise KeyError(f"{path} has no {needed}")

    def __getitem__(self, name):
        return self.values["SVK_" + name]

    def carrier(self, carrier, name):
        return CarrierAddress(self["CARRIER_BASE"] + carrier * self["CARRIER_STRIDE"] + self[name],
                              carrier, name)

    def coefficient(self, carrier, bank, index):
        return (self["COEF_BASE"] + carrier * self["COEF_CARRIER_STRIDE"]
                + bank * self["COEF_BANK_STRIDE"] + index * self["COEF_INDEX_STRIDE"])

    def field(self, register, field, value):
        shift = self[f"{register}_{field}_SHIFT"]
        mask = self[f"{register}_{field}_MASK"]
        encoded = (int(value) << shift) & mask
        if (encoded >> shift) != int(value) & (mask >> shift) or int(value) < 0:
            raise ValueError(f"{register}.{field} = {value} does not fit")
        return encoded

    def pack(self, register, **fields):
        word = 0
        for field, value in fields.items():
            word |= self.field(register, field, value)
        return word


# poll interval of the testbench where a line gives none
POLL_INTERVAL = 64


def label(address):
    """Carrier and register name after a read or poll of a carrier register."""
    if isinstance(address, CarrierAddress):
        return f" {address.carrier} {address.name}"
    return ""


class Program:
    """Operations for the testbench's program interpreter, one per line."""

    def __init__(self, regmap, num_carriers=16):
        self.regmap = regmap
        self.start_waits = num_carriers + regmap["START_WAIT_STATES_BASE"]
        self.lines = []

    def comment(self, text):
        self.lines.append(f"# {text}")

    def write(self, address, data, error=False, waits=None):
        waits = self.regmap["WAIT_STATES"] if waits is None else waits
        self.lines.append(f"write {address:04x} {data & 0xFFFFFFFF:08x} "
                          f"{'ERROR' if error else 'OKAY'} {waits}")

    def read(self, address, expect, mask=0xFFFFFFFF, error=False):
        self.lines.append(f"read {address:04x} {expect & 0xFFFFFFFF:08x} {mask:08x} "
                          f"{'ERROR' if error else 'OKAY'}" + label(address))

    def poll(self, address, value, mask, timeout, interval=None):
        # a labelled poll always gives its interval, which comes before the label
        if interval is None and label(address):
            interval = POLL_INTERVAL
        self.lines.append(f"poll {address:04x} {value:08x} {mask:08x} {int(timeout)}"
                          + ("" if interval is None else f" {interval}") + label(address))

    def capture(self, address, name):
        self.lines.append(f"capture {address:04x} {name}")

    def op(self, *words):
        self.lines.append(" ".join(str(word) for word in words))

    def save(self, path):
        with open(path, "w") as output:
            output.write("\n".join(self.lines) + "\nfinish\n")

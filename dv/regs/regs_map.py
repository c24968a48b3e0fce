# ============================================================================
# regs_map.py : register map read from the register chapter and the header
# ============================================================================
"""Parses the register tables of doc/interface/regs.rst and sw/svk_regs.h."""

import re
from dataclasses import dataclass, field

DOC_PATH = "doc/interface/regs.rst"
RESOLVER_DOC_PATH = "doc/interface/resolver.rst"
HEADER_PATH = "sw/svk_regs.h"


@dataclass
class Field:
    name: str
    msb: int
    lsb: int
    access: str
    reset: str
    description: str

    @property
    def width(self):
        return self.msb - self.lsb + 1

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    offset: int
    name: str
    fields: list = field(default_factory=list)

    def access(self):
        kinds = {f.access for f in self.fields}
        return kinds.pop() if len(kinds) == 1 else "mixed"


def parse_list_table(text, title):
    """Rows of the list-table with the given title, header row dropped."""
    start = text.index(f".. list-table:: {title}")
    rows = []
    row = None
    cell = None
    for line in text[start:].splitlines()[1:]:
        if line.strip().startswith(":"):
            continue
        if line.startswith("   * - "):
            if row is not None:
                rows.append(row)
            row = [line[7:].strip()]
        elif line.startswith("     - "):
            row.append(line[7:].strip())
        elif line.startswith("       ") and row is not None:
            row[-1] += " " + line.strip()
        elif line.strip() == "":
            continue
        else:
            break
    if row is not None:
        rows.append(row)
    return rows[1:]


def parse_registers(text, title):
    registers = {}
    for offset, name, fname, bits, access, reset, description in parse_list_table(text, title):
        msb, _, lsb = bits.partition(":")
        lsb = lsb or msb
        register = registers.setdefault(name, Register(int(offset, 16), name))
        register.fields.append(Field(fname, int(msb), int(lsb), access, reset, description))
    return registers


def load_doc(path=DOC_PATH):
    text = open(path).read()
    return parse_registers(text, "Global registers"), parse_registers(text, "Carrier registers")


def field_reset(f, params):
    if f.reset == "live":
        return None
    if f.reset in params:
        return params[f.reset]
    return int(f.reset, 16)


def register_reset(register, params):
    value = 0
    for f in register.fields:
        r = field_reset(f, params)
        if r is None:
            return None
        value |= r << f.lsb
    return value


def load_header(path=HEADER_PATH):
    defines = {}
    for line in open(path):
        m = re.match(r"#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line.strip())
        if m:
            defines[m.group(1)] = int(m.group(2), 0)
    return defines

# ============================================================================
# gls_bench.py : Icarus reset bench for a synthesized netlist
# ============================================================================

import re
import sys

CONTROL = re.compile(r"(valid|ready|tlast|pslverr|irq|idle)$")
DECLARATION = re.compile(r"^\s*(input|output|wire)\s+(?:signed\s+)?(\[\d+:\d+\]\s+)?([A-Za-z_][A-Za-z0-9_]*)\s*;")
# One bit of a vector split into single-bit wires, an escaped name such as \tuner_engine_valid[0]
SPLIT_BIT = re.compile(r"^\s*wire\s+\\([A-Za-z_][A-Za-z0-9_]*)\[(\d+)\]\s+;")


def module_text(netlist, top):
    text = open(netlist).read()
    start = re.search(rf"^module\s+{re.escape(top)}\s*\(", text, re.M)
    if start is None:
        sys.exit(f"gls_bench: no module {top} in {netlist}")
    return text[start.start():text.index("endmodule", start.start())]


def declarations(text):
    found = {"input": {}, "output": {}, "wire": {}, "split": {}}
    for line in text.splitlines():
        match = DECLARATION.match(line)
        if match:
            kind, width, name = match.groups()
            found[kind][name] = (width or "").strip()
            continue
        match = SPLIT_BIT.match(line)
        if match:
            found["split"].setdefault(match.group(1), []).append(int(match.group(2)))
    return found


def main():
    netlist, top, bench, reset_clocks, run_clocks = sys.argv[1:6]
    found = declarations(module_text(netlist, top))
    inputs = found["input"]
    outputs = found["output"]
    if "clk" not in inputs or "rst_n" not in inputs:
        sys.exit(f"gls_bench: {top} has no clk or rst_n port")

    # Inputs idle: every valid low, every ready high, everything else zero
    lines = ["`timescale 1ns / 1ps", "", "module svk_gls_tb;", ""]
    for name, width in inputs.items():
        lines.append(f"  reg {width} {name};")
    for name, width in outputs.items():
        lines.append(f"  wire {width} {name};")
    lines.append("  integer unknown;")
    lines.append("")
    ports = ",\n".join(f"      .{name}({name})" for name in list(inputs) + list(outputs))
    lines += [f"  {top} u_dut (", ports, "  );", ""]

    # Boundary nets inside the netlist top, and the control outputs
    checked = [name for name in outputs if CONTROL.search(name)]
    internal = [(name, name) for name in found["wire"] if CONTROL.search(name)
                and name not in outputs and name not in inputs]
    internal += [(f"\\{name}[{bit}] ", f"{name}[{bit}]") for name, bits in found["split"].items()
                 if CONTROL.search(name) and name not in outputs and name not in inputs
                 for bit in sorted(bits)]
    if not checked:
        sys.exit(f"gls_bench: {top} has no control output")

    lines += ["  always #1.5 clk = ~clk;", "", "  initial begin", "    clk = 1'b0;", "    rst_n = 1'b0;"]
    for name in inputs:
        if name in ("clk", "rst_n"):
            continue
        value = "'1" if name.endswith("ready") else "'0"
        lines.append(f"    {name} = {value};")
    lines += [f"    repeat ({reset_clocks}) @(posedge clk);", "    #0.5 rst_n = 1'b1;",
              f"    repeat ({run_clocks}) begin", "      @(negedge clk);", "      unknown = 0;"]
    for name in checked:
        lines.append(f"      if (^{name} === 1'bx) begin unknown = unknown + 1; "
                     f"$display(\"GLS unknown output {name} = %b\", {name}); end")
    for reference, label in internal:
        lines.append(f"      if (^u_dut.{reference} === 1'bx) begin unknown = unknown + 1; "
                     f"$display(\"GLS unknown net {label} = %b\", u_dut.{reference}); end")
    lines += ["      if (unknown != 0) begin",
              "        $display(\"GLS FAILED at %0t ns, %0d unknown control signals\", $time, unknown);",
              "        $finish;", "      end", "    end",
              f"    $display(\"GLS PASSED {top}: {len(checked)} control outputs and {len(internal)} "
              f"boundary nets known for {run_clocks} clocks after reset\");",
              "    $finish;", "  end", "", "endmodule", ""]
    open(bench, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()

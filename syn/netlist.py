#!/usr/bin/env python3
"""Netlist check sources."""

import re
import sys
from pathlib import Path

CLOCKS = ("clk_i", "clk_core_i", "clk_ingest_i")
RESETS = ("rst_ni", "rst_core_ni", "rst_ingest_ni")


def fail(message):
    print(f"netlist: ERROR {message}")
    sys.exit(1)


def netlist_modules(text):
    names = re.findall(r"^module\s+(\\\S+|\w+)\s*\(", text, re.MULTILINE)
    if not names:
        fail("the netlist defines no module")
    return names


def gate(source, target, top, prefix):
    """Prefix every module of the netlist, so that it can sit beside the RTL and other netlists."""
    text = Path(source).read_text()
    names = netlist_modules(text)
    if top not in names:
        fail(f"{source} does not define {top}")
    for name in names:
        if name.startswith("\\"):
            pattern = re.escape(name) + r"(?=\s)"
            text = re.sub(pattern, lambda _: "\\" + prefix + name[1:], text)
        else:
            text = re.sub(rf"(?<![\w$\\]){re.escape(name)}(?![\w$])", prefix + name, text)
    Path(target).write_text(text)
    print(f"netlist: {len(names)} modules of {source} renamed with the prefix {prefix}")


def split_top_level(text, separator):
    parts, depth, current = [], 0, ""
    for char in text:
        depth += char in "([{"
        depth -= char in ")]}"
        if char == separator and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    return [part.strip() for part in parts if part.strip()]


def header(text, module):
    """Return the parameter list, the port list and the end of the module header."""
    match = re.search(rf"^module\s+{module}\b", text, re.MULTILINE)
    if not match:
        fail(f"no module {module}")
    position = match.end()
    lists = []
    while len(lists) < 2:
        while text[position].isspace():
            position += 1
        hashed = text[position] == "#"
        if hashed:
            position = text.index("(", position)
        elif text[position] != "(":
            break
        depth, start = 0, position
        while True:
            depth += text[position] == "("
            depth -= text[position] == ")"
            position += 1
            if depth == 0:
                break
        lists.append((hashed, text[start + 1:position - 1]))
    parameters = next((body for hashed, body in lists if hashed), "")
    ports = next((body for hashed, body in lists if not hashed), None)
    if ports is None:
        fail(f"no port list in module {module}")
    end = text.index(";", position) + 1
    return parameters, ports, match.start(), end


def declared_name(declaration):
    declaration = re.sub(r"//.*", "", declaration).split("=")[0].strip()
    match = re.search(r"(\w+)\s*$", declaration)
    if not match:
        fail(f"cannot read the name of '{declaration}'")
    return match.group(1)


def wrap(rtl_file, module, out_dir, prefix, settings):
    """Write the RTL renamed, and a wrapper that picks the netlist for the synthesized parameters."""
    text = Path(rtl_file).read_text()
    parameters, ports, start, end = header(text, module)
    out = Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    renamed = re.sub(rf"^module\s+{module}\b", f"module {module}_rtl", text, count=1,
                     flags=re.MULTILINE)
    (out / f"{module}_rtl.sv").write_text(renamed)

    parameter_names = [declared_name(item) for item in split_top_level(parameters, ",")
                       if not item.lstrip().startswith("localparam")]
    port_names = [declared_name(item) for item in split_top_level(ports, ",")]
    chosen = dict(setting.split("=") for setting in settings)
    for name in chosen:
        if name not in parameter_names:
            fail(f"{module} has no parameter {name}")
    condition = " && ".join(f"({name} == {value})" for name, value in chosen.items()) or "1"
    connections = ",\n".join(f"        .{name}({name})" for name in port_names)
    overrides = ",\n".join(f"        .{name}({name})" for name in parameter_names)
    lines = [
        f"// {module} with the netlist in place of the RTL",
        "",
        text[start:end],
        "",
        "  // Take the netlist where the parameters are the synthesized ones",
        f"  if ({condition}) begin : g_gate",
        f"    initial $display(\"netlist: %m runs the gate-level netlist of {module}\");",
        f"    {prefix}{module} u_gate (",
        connections,
        "    );",
        "  end else begin : g_rtl",
        f"    {module}_rtl #(",
        overrides,
        "    ) u_rtl (",
        connections,
        "    );",
        "  end",
        "",
        "endmodule",
        "",
    ]
    if not parameter_names:
        lines[lines.index(f"    {module}_rtl #("):lines.index("    ) u_rtl (") + 1] = \
            [f"    {module}_rtl u_rtl ("]
    (out / f"{module}_wrap.sv").write_text("\n".join(lines))
    print(f"netlist: wrapper of {module} with {len(port_names)} ports, netlist where {condition}")


def port_widths(text, module):
    body = text[text.index(f"module {module}("):]
    body = body[:body.index("endmodule")]
    ports = []
    for direction, width, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", body, re.MULTILINE):
        ports.append((direction, int(width) + 1 if width else 1, name))
    if not ports:
        fail(f"no ports found in {module}")
    return ports


def xtb(netlist, module, pattern, target, slices=""):
    """Write an Icarus testbench that resets the netlist from unknown state."""
    text = Path(netlist).read_text()
    ports = port_widths(text, module)
    checked = [(name, width) for direction, width, name in ports
               if direction == "output" and pattern and re.search(pattern, name)]

    # Add bit ranges of outputs whose other bits are data, such as a valid flag in a struct
    outputs = {name: width for direction, width, name in ports if direction == "output"}
    for item in slices.split():
        match = re.fullmatch(r"(\w+)\[(\d+):(\d+)\]", item)
        if not match or match.group(1) not in outputs:
            fail(f"'{item}' is not a bit range of an output of {module}")
        high, low = int(match.group(2)), int(match.group(3))
        if high < low or high >= outputs[match.group(1)]:
            fail(f"'{item}' is outside {match.group(1)}")
        checked.append((item, high - low + 1))
    if not checked:
        fail(f"no output of {module} matches '{pattern}'")
    clocks = [name for _, _, name in ports if name in CLOCKS]
    resets = [name for _, _, name in ports if name in RESETS]
    if not clocks or not resets:
        fail(f"{module} has no clock or no reset port")
    lines = ["// Reset from unknown state", "", "`timescale 1ns / 1ps", "", "module tb_xcheck;", ""]
    for direction, width, name in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines += ["  integer cycle;", "  integer unknown;", "",
              f"  gate_{module} u_dut (",
              ",\n".join(f"      .{name}({name})" for _, _, name in ports), "  );", ""]
    periods = {"clk_ingest_i": 28}
    lines.append("  // Run the clocks 7:4 and hold every data input low")
    lines.append("  initial begin")
    for direction, _, name in ports:
        if direction == "input" and name not in CLOCKS and name not in RESETS:
            lines.append(f"    {name} = '0;")
    for name in clocks:
        lines.append(f"    {name} = 1'b0;")
    for name in resets:
        lines.append(f"    {name} = 1'b1;")
    lines.append("  end")
    for name in clocks:
        lines.append(f"  always #{periods.get(name, 16) // 2} {name} = ~{name};")
    lines += [
        "",
        "  // Assert reset after a few cycles, release it, then check every cycle",
        "  initial begin",
        "    unknown = 0;",
        "    repeat (4) @(posedge " + clocks[0] + ");",
    ]
    lines += [f"    {name} = 1'b0;" for name in resets]
    lines += ["    repeat (20) @(posedge " + clocks[0] + ");"]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += [f"    $display(\"xcheck: reset released, checking {len(checked)} outputs\");",
              "    for (cycle = 0; cycle < 200; cycle = cycle + 1) begin",
              f"      @(negedge {clocks[0]});"]
    for name, _ in checked:
        lines += [f"      if (^{name} === 1'bx) begin",
                  "        unknown = unknown + 1;",
                  f"        if (unknown <= 10) $display(\"xcheck: {name} unknown in cycle %0d: %b\", "
                  f"cycle, {name});",
                  "      end"]
    lines += ["    end",
              f"    if (unknown == 0) $display(\"TEST netlist_xcheck_{module} PASS\");",
              f"    else $display(\"TEST netlist_xcheck_{module} FAIL\");",
              "    $finish;",
              "  end",
              "",
              "endmodule",
              ""]
    Path(target).write_text("\n".join(lines))
    print(f"netlist: X check of {module} on {' '.join(name for name, _ in checked)}")


def main():
    if len(sys.argv) < 2:
        fail("usage: netlist.py gate|wrap|xtb ...")
    command, arguments = sys.argv[1], sys.argv[2:]
    if command == "gate" and len(arguments) == 4:
        gate(*arguments)
    elif command == "wrap" and len(arguments) >= 4:
        wrap(arguments[0], arguments[1], arguments[2], arguments[3], arguments[4:])
    elif command == "xtb" and len(arguments) in (4, 5):
        xtb(*arguments)
    else:
        fail(f"bad arguments for {command}")


if __name__ == "__main__":
    main()

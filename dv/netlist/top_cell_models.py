#!/usr/bin/env python3
"""ASAP7 cell logic from the Liberty functions, for the top-level netlist test."""

import argparse
import gzip
import re
import sys

OPERATORS = {"!": "~", "*": " & ", "+": " | ", "^": " ^ ", "(": "(", ")": ")"}


def open_liberty(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_cells(paths):
    # Keep the pins, the output functions and any flip-flop group of each cell.
    cells = {}
    for path in paths:
        cell = None
        pin = None
        flop = None
        with open_liberty(path) as liberty:
            for line in liberty:
                line = line.strip()
                match = re.match(r"cell \((\w+)\)", line)
                if match:
                    cell = {"inputs": [], "outputs": {}, "flop": None, "other_state": False}
                    cells[match.group(1)] = cell
                    pin = None
                    flop = None
                    continue
                if cell is None:
                    continue
                match = re.match(r"pin \((\w+)\)", line)
                if match:
                    pin = match.group(1)
                    flop = None
                    continue
                match = re.match(r"ff \((\w+), *(\w+)\)", line)
                if match:
                    flop = {"state": match.group(1), "inverse": match.group(2)}
                    cell["flop"] = flop
                    pin = None
                    continue
                if re.match(r"(latch|statetable) ", line):
                    cell["other_state"] = True
                    continue
                match = re.match(r"(\w+) : \"?([^\";]*)\"?;", line)
                if not match:
                    continue
                key, value = match.groups()
                if flop is not None and key in ("clocked_on", "next_state", "clear", "preset"):
                    flop[key] = value
                elif pin is not None and key == "direction":
                    if value == "input" and pin not in cell["inputs"]:
                        cell["inputs"].append(pin)
                elif pin is not None and key == "function":
                    cell["outputs"][pin] = value
    return {
        name: cell
        for name, cell in cells.items() if cell["outputs"] and not cell["other_state"]
    }


def to_verilog(function, names):
    # Map the Liberty operators onto Verilog ones and refuse anything else.
    text = []
    for token in re.findall(r"\w+|\S", function):
        if token in names:
            text.append(names[token])
        elif token in ("0", "1"):
            text.append("1'b" + token)
        elif token in OPERATORS:
            text.append(OPERATORS[token])
        else:
            raise ValueError(f"unexpected token {token!r} in {function!r}")
    return "".join(text)


def control_pin(expression):
    # Give the pin of a clock or control and the value at which it acts.
    match = re.fullmatch(r"(!?)(\w+)", expression.strip())
    if not match:
        raise ValueError(f"unsupported control {expression!r}")
    return match.group(2), "0" if match.group(1) else "1"


def edge(expression, names):
    # Turn an active clock or asynchronous control into its event.
    pin, active = control_pin(expression)
    return ("posedge " if active == "1" else "negedge ") + names[pin]


def cell_logic(cell, names, state, constants=None):
    # Give the statements of one cell, with each pin replaced by names[pin].
    # A flip-flop keeps its Liberty state variable in the register state. A
    # clear or preset whose pin is tied to its inactive value is left out.
    constants = constants or {}
    lines = []
    flop = cell["flop"]
    output_names = dict(names)
    if flop is not None:
        inputs = {pin: names[pin] for pin in cell["inputs"]}
        events = [edge(flop["clocked_on"], inputs)]
        branches = []
        controls = {}
        for key in ("clear", "preset"):
            if key not in flop:
                continue
            pin, active = control_pin(flop[key])
            tied = constants.get(names[pin])
            literal = re.fullmatch(r"\(1'[bh]([01])\)", names[pin])
            if literal:
                tied = literal.group(1)
            if tied == active:
                raise ValueError(f"{key} of a flip-flop is tied active")
            if tied is None:
                controls[key] = to_verilog(flop[key], inputs)
                events.append(edge(flop[key], inputs))
        clear = controls.get("clear")
        preset = controls.get("preset")
        if clear and preset:
            # An edge model is exact for one asynchronous control but not for
            # the release of one of two active controls, so refuse that case.
            raise ValueError("flip-flop with both clear and preset driven")
        if clear:
            branches.append((clear, "1'b0"))
        if preset:
            branches.append((preset, "1'b1"))
        lines.append(f"reg {state};")
        lines.append(f"always @({' or '.join(events)})")
        keyword = "if"
        for condition, value in branches:
            lines.append(f"  {keyword} ({condition}) {state} <= {value};")
            keyword = "else if"
        next_state = to_verilog(flop["next_state"], inputs)
        lines.append(f"  {'else ' if branches else ''}{state} <= {next_state};")
        output_names[flop["state"]] = state
        output_names[flop["inverse"]] = f"(~{state})"
    for pin, function in cell["outputs"].items():
        if names.get(pin):
            lines.append(f"assign {names[pin]} = {to_verilog(function, output_names)};")
    return lines


def variants(cell):
    # Give each form in which the netlist rewrite can use a cell, as the
    # inactive value of a tied control pin, or none.
    flop = cell["flop"]
    if flop and "clear" in flop and "preset" in flop:
        return [{pin: "0" if active == "1" else "1"}
                for pin, active in (control_pin(flop["clear"]), control_pin(flop["preset"]))]
    return [{}]


def variant_name(name, tied):
    return name + "".join(f"_{pin.lower()}_tied" for pin in tied)


def write_models(cells, suffix, out):
    for name in sorted(cells):
        cell = cells[name]
        for tied in variants(cell):
            ports = [f"    output {pin}" for pin in cell["outputs"]]
            ports += [f"    input {pin}" for pin in cell["inputs"]]
            out.write(f"module {variant_name(name, tied)}{suffix} (\n")
            out.write(",\n".join(ports) + "\n);\n")
            names = {pin: pin for pin in cell["inputs"] + list(cell["outputs"])}
            for line in cell_logic(cell, names, "state_q", tied):
                out.write(f"  {line}\n")
            out.write("endmodule\n\n")


def rewrite_netlist(cells, source, out):
    # Replace each cell instance by its logic, with the instance's nets in
    # place of the pin names. Macros and every other line are copied unchanged.
    start = re.compile(r"^\s+(\w+) (\S+|\\\S+ ) \($")
    connection = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
    counts = {"combinational": 0, "flip-flop": 0}
    used = set()
    constants = {}
    instance = None
    for line in source:
        if line.startswith("module "):
            constants = {}
        if instance is not None:
            match = connection.match(line)
            if match:
                instance["pins"][match.group(1)] = match.group(2)
                continue
            if line.strip() != ");":
                raise ValueError(f"unexpected line in {instance['name']}: {line.rstrip()}")
            cell = cells[instance["cell"]]
            names = {}
            for pin in cell["inputs"]:
                if not instance["pins"].get(pin):
                    raise ValueError(f"input {pin} of {instance['name']} is not connected")
                names[pin] = "(" + instance["pins"][pin] + ")"
            for pin in cell["outputs"]:
                names[pin] = instance["pins"].get(pin, "")
            counts["flip-flop" if cell["flop"] else "combinational"] += 1
            used.add(instance["cell"])
            for pin, function in cell["outputs"].items():
                if function in ("0", "1") and names[pin]:
                    constants["(" + names[pin] + ")"] = function
            state = f"liberty_state_{counts['flip-flop']}_q"
            try:
                statements = cell_logic(cell, names, state, constants)
            except ValueError as error:
                raise ValueError(f"{instance['name']}: {error}") from error
            for statement in statements:
                out.write(f"  {statement}\n")
            instance = None
            continue
        match = start.match(line)
        if match and match.group(1) in cells:
            instance = {"cell": match.group(1), "name": match.group(2), "pins": {}}
            continue
        out.write(line)
    if instance is not None:
        raise ValueError(f"netlist ends inside {instance['name']}")
    return counts, used


def write_compare(cell, name, tied, index, out):
    out.write("      #1;\n")
    for pin in cell["outputs"]:
        out.write(f"      if (stock_{index}_{pin} !== 1'bx && liberty_{index}_{pin} !== 1'bx) begin\n")
        out.write("        checked = checked + 1;\n        cell_checked = cell_checked + 1;\n")
        out.write(f"        if (stock_{index}_{pin} !== liberty_{index}_{pin}) begin\n")
        out.write("          mismatches = mismatches + 1;\n")
        out.write(f'          $display("ERROR {variant_name(name, tied)} {pin} inputs %b '
                  f'stock %b liberty %b", in_{index}, stock_{index}_{pin}, '
                  f"liberty_{index}_{pin});\n")
        out.write("        end\n      end\n")


def write_check(cells, suffix, out):
    # Drive every input combination of a combinational cell, or a random
    # sequence into a flip-flop, into the stock model and the Liberty model
    # side by side, and count the outputs that differ. The Liberty flip-flop
    # stays unknown until its first clock edge or control, where the stock one
    # may already be known, so a step counts only with both known. A tied
    # control pin is held at its inactive value in both.
    out.write("`timescale 1ns / 1ps\n\nmodule tb_top_cell_models;\n\n")
    out.write("  integer mismatches = 0;\n  integer checked = 0;\n  integer cell_checked;\n\n")
    checks = []
    for name in sorted(cells):
        for tied in variants(cells[name]):
            checks.append((name, tied))
    for index, (name, tied) in enumerate(checks):
        cell = cells[name]
        width = max(len(cell["inputs"]), 1)
        out.write(f"  // {variant_name(name, tied)}\n")
        out.write(f"  reg [{width - 1}:0] in_{index} = 0;\n")
        for pin in cell["outputs"]:
            out.write(f"  wire stock_{index}_{pin};\n  wire liberty_{index}_{pin};\n")
        for kind, module in (("stock", name), ("liberty", variant_name(name, tied) + suffix)):
            connections = [f".{pin}({kind}_{index}_{pin})" for pin in cell["outputs"]]
            for bit, pin in enumerate(cell["inputs"]):
                value = f"1'b{tied[pin]}" if pin in tied else f"in_{index}[{bit}]"
                connections.append(f".{pin}({value})")
            out.write(f"  {module} u_{kind}_{index} ({', '.join(connections)});\n")
        out.write("\n")
    out.write("  initial begin\n")
    for index, (name, tied) in enumerate(checks):
        cell = cells[name]
        out.write("    cell_checked = 0;\n")
        out.write(f"    for (int step = 0; step < {400 if cell['flop'] else 2 ** len(cell['inputs'])}; "
                  "step++) begin\n")
        if cell["flop"]:
            # Move the clock apart from the other inputs, since a clock edge
            # and a data change in one time step race in the stock model.
            clock = cell["inputs"].index(control_pin(cell["flop"]["clocked_on"])[0])
            mask = f"{len(cell['inputs'])}'d{1 << clock}"
            out.write(f"      in_{index} = ($random & ~{mask}) | (in_{index} & {mask});\n")
            write_compare(cell, name, tied, index, out)
            out.write(f"      in_{index}[{clock}] = $random;\n")
        else:
            out.write(f"      in_{index} = step;\n")
        write_compare(cell, name, tied, index, out)
        out.write("    end\n")
        out.write("    if (cell_checked == 0) begin\n      mismatches = mismatches + 1;\n")
        out.write(f'      $display("ERROR {variant_name(name, tied)} never known");\n    end\n')
        out.write(f'    $display("checked {variant_name(name, tied)}, %0d outputs", cell_checked);\n')
    out.write('    $display("cell check: %0d outputs checked, %0d mismatches", '
              "checked, mismatches);\n")
    out.write('    if (mismatches == 0 && checked > 0) $display("cell check: PASS");\n')
    out.write('    else $display("cell check: FAIL");\n')
    out.write("    $finish;\n  end\n\nendmodule\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("liberty", nargs="+", help="Liberty files of the cells")
    parser.add_argument("--netlist", help="synthesized netlist")
    parser.add_argument("--netlist-out", help="the netlist with each cell written as its logic")
    parser.add_argument("--check", help="testbench of the Liberty models against the stock ones")
    arguments = parser.parse_args()

    # Cells
    cells = read_cells(arguments.liberty)
    if not cells:
        sys.exit("top_cell_models: no cell with a function in " + " ".join(arguments.liberty))
    flops = sum(1 for cell in cells.values() if cell["flop"])
    print(f"top_cell_models: {len(cells) - flops} combinational cells and {flops} flip-flops "
          "read from the Liberty files")

    # Netlist
    if arguments.netlist:
        with open(arguments.netlist) as source, open(arguments.netlist_out, "w") as out:
            out.write("// Generated by dv/netlist/top_cell_models.py from "
                      f"{arguments.netlist.split('/')[-1]}, do not edit\n")
            counts, used = rewrite_netlist(cells, source, out)
        print(f"top_cell_models: {counts['combinational']} combinational cells and "
              f"{counts['flip-flop']} flip-flops written as their logic to "
              f"{arguments.netlist_out}")
        cells = {name: cells[name] for name in sorted(used)}

    # Check against the stock models
    # With a netlist, only the cells that it uses are checked.
    if arguments.check:
        with open(arguments.check, "w") as out:
            out.write("// Generated by dv/netlist/top_cell_models.py, do not edit\n\n")
            write_models(cells, "_liberty", out)
            write_check(cells, "_liberty", out)
        print(f"top_cell_models: check of {len(cells)} cells written to {arguments.check}")


if __name__ == "__main__":
    main()

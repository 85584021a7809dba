#!/usr/bin/env python3
"""Reset registers at the memory inputs of a netlist"""

import argparse
import re
import sys
from collections import defaultdict

# Macro pins by role
ADDRESS_PINS = {"addr_in", "waddr_in", "raddr_in"}
DATA_PINS = {"wd_in", "wdata_in", "wmask_in"}
ENABLE_PINS = {"ce_in", "we_in", "wen_in", "ren_in"}
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L", "rd_out", "rdata_out"}
CLOCK_PINS = {"CLK", "clk", "rclk", "wclk"}
RESET_PINS = {"RESETN", "SETN"}

# A register of the table path, and one that carries a table select, address or entry
TABLE_PATH = re.compile(r"tbl|_lt_")
TABLE_VALUE = re.compile(r"(tbl_(sel|addr|data|wdata)|_lt_(row|lane|bank|trans))")


def say(text):
    print(f"reset_reach: {text}", flush=True)


def strip_comments(source):
    source = re.sub(r"/\*.*?\*/", " ", source, flags=re.S)
    return re.sub(r"//[^\n]*", " ", source)


def split_terms(expression):
    """Split a connection into single-bit terms, widest bit first"""
    expression = expression.strip()
    if expression.startswith("{"):
        if not expression.endswith("}"):
            raise ValueError(f"unparsed connection '{expression[:80]}'")
        terms = []
        for part in expression[1:-1].split(","):
            terms += split_terms(part)
        return terms
    if not expression:
        return []
    return [expression]


def parse(path):
    """Read a flat netlist into cells, bus widths and input ports"""
    source = strip_comments(open(path, errors="replace").read())
    buses = {}
    cells = []
    inputs = []
    for statement in source.split(";"):
        statement = statement.strip()
        if not statement or statement.startswith(("module", "endmodule")):
            if statement.startswith("endmodule") and "module" in statement[9:]:
                raise ValueError("more than one module: the netlist must be flat")
            continue
        words = statement.split(None, 1)
        if words[0] in ("input", "output", "inout", "wire", "reg"):
            found = re.match(r"\w+\s*(?:\[(\d+):(\d+)\])?\s*(.*)$", statement, re.S)
            for name in found.group(3).split(","):
                if found.group(1) is not None:
                    buses[name.strip()] = (int(found.group(1)), int(found.group(2)))
                if words[0] == "input":
                    inputs.append(name.strip())
            continue
        if words[0] == "assign":
            found = re.match(r"assign\s+(.*?)\s*=\s*(.*)$", statement, re.S)
            if not found:
                raise ValueError(f"unparsed line '{statement[:80]}'")
            cells.append(("assign", f"assign {found.group(1)}", {"Y": found.group(1), "A": found.group(2)}))
            continue
        found = re.match(r"([\w$]+)\s+(\\\S+|[\w$]+)\s*\((.*)\)$", statement, re.S)
        if not found:
            raise ValueError(f"unparsed line '{statement[:80]}'")
        pins = {}
        for pin in re.finditer(r"\.(\w+)\s*\(([^()]*)\)", found.group(3)):
            pins[pin.group(1)] = pin.group(2)
        cells.append((found.group(1), found.group(2).lstrip("\\"), pins))
    return cells, buses, {bit for name in inputs for bit in bits(name, buses)}


def bits(expression, buses):
    """Name every bit of a connection"""
    names = []
    for term in split_terms(expression):
        if re.match(r"^\d*'[bhdo]", term):
            names.append("<constant>")
        elif term in buses:
            high, low = buses[term]
            step = -1 if high >= low else 1
            names += [f"{term}[{index}]" for index in range(high, low + step, step)]
        else:
            names.append(term.rstrip())
    return names


def register_name(instance):
    """Drop the bit and the synthesis suffix from a register instance"""
    name = instance.split("$")[0]
    return re.sub(r"(\[\d+\])+$", "", name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="flat gate-level netlist of the top")
    parser.add_argument("--table-only", action="store_true",
                        help="list only the registers of the table path")
    args = parser.parse_args()

    # Read the netlist
    say(f"reading {args.netlist}")
    try:
        cells, buses, inputs = parse(args.netlist)
    except (OSError, ValueError) as error:
        say(f"FAIL cannot read the netlist: {error}")
        return 2

    # Find the driver of every net
    driver = {}
    for kind, instance, pins in cells:
        for pin, expression in pins.items():
            if pin in OUTPUT_PINS:
                for net in bits(expression, buses):
                    driver[net] = (kind, instance, pins)
    ties = {net for net, (kind, _, _) in driver.items() if kind.startswith("TIE")}

    # Mark the registers with an asynchronous set or clear
    reset_registers = set()
    registers = 0
    for kind, instance, pins in cells:
        if CLOCK_PINS & pins.keys() and not kind.startswith("fake"):
            registers += 1
            nets = [net for pin in RESET_PINS & pins.keys() for net in bits(pins[pin], buses)]
            if any(net not in ties and net != "<constant>" for net in nets):
                reset_registers.add(instance)
    macros = [(kind, instance, pins) for kind, instance, pins in cells if kind.startswith("fake")]
    say(f"{len(cells)} cells, {registers} registers, {len(reset_registers)} with asynchronous reset, "
        f"{len(macros)} macros")
    if not macros:
        say("FAIL the netlist has no memory macro")
        return 2

    # Collect the reset registers behind a net through combinational cells only
    reach = {}
    undriven = set()

    def reset_bits(start):
        stack = [start]
        while stack:
            net = stack[-1]
            if net in reach:
                stack.pop()
                continue
            source = driver.get(net)
            if source is None or source[0].startswith("fake"):
                if source is None and net not in inputs and net != "<constant>":
                    undriven.add(net)
                reach[net] = frozenset()
                stack.pop()
                continue
            kind, instance, pins = source
            if CLOCK_PINS & pins.keys():
                reach[net] = frozenset([instance]) if instance in reset_registers else frozenset()
                stack.pop()
                continue
            fanin = [bit for pin, expression in pins.items() if pin not in OUTPUT_PINS
                     for bit in bits(expression, buses)]
            waiting = [bit for bit in fanin if bit not in reach]
            if waiting:
                stack += waiting
                continue
            found = set()
            for bit in fanin:
                found |= reach[bit]
            reach[net] = frozenset(found)
            stack.pop()
        return reach[start]

    # Group the registers of each macro by name and pin role
    results = {}
    for kind, instance, pins in macros:
        roles = defaultdict(lambda: defaultdict(set))
        for pin, expression in pins.items():
            role = ("address" if pin in ADDRESS_PINS else "write data" if pin in DATA_PINS
                    else "enable" if pin in ENABLE_PINS else None)
            if role is None:
                continue
            for net in bits(expression, buses):
                for register in reset_bits(net):
                    roles[register_name(register)][role].add(register)
        results[instance] = (kind, roles)
    if undriven:
        say(f"FAIL {len(undriven)} nets before the macros have no driver that this script knows, "
            f"for example {sorted(undriven)[0]}")
        return 2

    # List the macros, those with the same registers together
    groups = defaultdict(list)
    for instance, (kind, roles) in results.items():
        summary = tuple(sorted((name, tuple(sorted((role, len(found)) for role, found in role_bits.items())))
                               for name, role_bits in roles.items()
                               if TABLE_PATH.search(name) or not args.table_only))
        groups[(kind, summary)].append(instance)
    failures = []
    for (kind, listing), instances in sorted(groups.items(), key=lambda item: item[1][0]):
        print(f"\n{kind} x{len(instances)}: {', '.join(sorted(instances))}")
        for name, roles in listing:
            shown = ", ".join(f"{role} {count} bits" for role, count in roles)
            mark = ""
            on_port = any(role in ("address", "write data") for role, _ in roles)
            if TABLE_PATH.search(name) and (on_port or TABLE_VALUE.search(name)):
                mark = "  <- table path"
                failures.append((name, instances))
            print(f"  {name:60} {shown}{mark}")
        if not listing:
            print("  no register with asynchronous reset" + (" on the table path" if args.table_only else ""))

    # Name the table path registers that reach a memory
    print()
    if failures:
        names = sorted({name for name, _ in failures})
        for name in names:
            count = sum(len(instances) for found, instances in failures if found == name)
            say(f"FAIL {name} has an asynchronous reset and reaches the address, data or select "
                f"of {count} macros")
        return 1
    say(f"no table path register with asynchronous reset reaches the address, data or select "
        f"of any of the {len(macros)} macros")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Replace the standard cells of a gate netlist by assigns and always blocks of their logic."""

import argparse
import gzip
import itertools
import re
import sys

CELL_START = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
PRIMITIVES = {"and": "&", "or": "|", "buf": None, "not": None}


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.gates = {}
        self.clock = None
        self.state = {}

    def expression(self, output):
        """The output as a Verilog expression of the input pins."""
        def build(net):
            if net in self.inputs:
                return net
            if net in ("1'b0", "1'b1"):
                return net
            if net not in self.gates:
                raise ValueError(f"{self.name}: net {net} has no driver")
            kind, operands = self.gates[net]
            terms = [build(operand) for operand in operands]
            if kind == "buf":
                return terms[0]
            if kind == "not":
                return f"~{terms[0]}" if re.fullmatch(r"\w+", terms[0]) else f"~({terms[0]})"
            return "(" + f" {PRIMITIVES[kind]} ".join(terms) + ")"
        return build(output)


def read_models(paths):
    cells = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        for match in re.finditer(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", text, re.M | re.S):
            cell = Cell(match.group(1))
            body = re.sub(r"specify.*?endspecify", "", match.group(3), flags=re.S)
            body = re.sub(r"//[^\n]*", "", body)
            for kind, names in re.findall(r"^\s*(input|output)\s+(?:reg\s+)?([\w\s,]+);", body, re.M):
                target = cell.inputs if kind == "input" else cell.outputs
                target.extend(name.strip() for name in names.split(","))
            for kind, arguments in re.findall(r"^\s*(and|or|buf|not)\s*\(([^;]*)\);", body, re.M):
                nets = [net.strip() for net in arguments.split(",")]
                cell.gates[nets[0]] = (kind, nets[1:])
            clocked = re.search(r"always\s*@\s*\(\s*posedge\s+(\w+)\s*\)(.*?)end\b", body, re.S)
            if clocked:
                cell.clock = clocked.group(1)
                for target, value in re.findall(r"(\w+)\s*<=\s*([^;]+);", clocked.group(2)):
                    cell.state[target] = value.strip()
            cells[cell.name] = cell
    return cells


def read_liberty_functions(paths):
    """Pin functions by (cell, pin), and each flip-flop's state as (cell, state name) with
    (clock, next state), its complement's name giving the inverted next state."""
    functions = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            cell = pin = None
            states = None
            for line in handle:
                found = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if found:
                    cell, pin, states = found.group(1), None, None
                    continue
                found = re.match(r"\s*ff\s*\(\s*(\w+)\s*,\s*(\w+)\s*\)", line)
                if found and cell:
                    states = [found.group(1), found.group(2), None, None]
                    continue
                found = re.match(r"\s*(clocked_on|next_state)\s*:\s*\"([^\"]*)\"", line)
                if found and states:
                    states[2 if found.group(1) == "clocked_on" else 3] = found.group(2)
                    if None not in states:
                        functions[(cell, states[0])] = (states[2], states[3])
                        functions[(cell, states[1])] = (states[2], f"!({states[3]})")
                    continue
                found = re.match(r"\s*pin\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if found:
                    pin = found.group(1)
                    continue
                found = re.match(r"\s*function\s*:\s*\"([^\"]*)\"", line)
                if found and cell and pin:
                    functions[(cell, pin)] = found.group(1)
    return functions


def liberty_value(function, scope):
    """Value of a Liberty function: ! and ' invert, ^ before * or & or a space, then + or |."""
    tokens = re.findall(r"[A-Za-z_]\w*|[01]|[!'*&+|^()]", function)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def operand():
        token = take()
        if token == "!":
            value = not operand()
        elif token == "(":
            value = either()
            if take() != ")":
                raise ValueError(f"Liberty function '{function}': unbalanced")
        elif token in ("0", "1"):
            value = token == "1"
        elif token in scope:
            value = scope[token]
        else:
            raise ValueError(f"Liberty function '{function}': unknown '{token}'")
        while peek() == "'":
            take()
            value = not value
        return value

    def exclusive():
        value = operand()
        while peek() == "^":
            take()
            value = value != operand()
        return value

    def both():
        value = exclusive()
        while peek() in ("*", "&") or (peek() is not None and peek() not in ("+", "|", ")")):
            if peek() in ("*", "&"):
                take()
            value = exclusive() and value
        return value

    def either():
        value = both()
        while peek() in ("+", "|"):
            take()
            value = both() or value
        return value

    value = either()
    if position != len(tokens):
        raise ValueError(f"Liberty function '{function}': cannot read past '{tokens[position]}'")
    return value


def python_of_verilog(expression):
    text = expression.replace("1'b1", "True").replace("1'b0", "False")
    return text.replace("~", " not ").replace("&", " and ").replace("|", " or ")


def check_against_liberty(cell, functions):
    """Every output of a gate must match its Liberty function on every input."""
    for output in cell.outputs:
        function = functions.get((cell.name, output))
        if function is None:
            raise ValueError(f"{cell.name}.{output}: no Liberty function")
        model = python_of_verilog(cell.expression(output))
        for values in itertools.product([False, True], repeat=len(cell.inputs)):
            scope = dict(zip(cell.inputs, values))
            if bool(eval(model, {}, scope)) != liberty_value(function, scope):
                raise ValueError(f"{cell.name}.{output}: model {cell.expression(output)} and Liberty "
                                 f"{function} differ at {scope}")


def check_flop_against_liberty(cell, functions):
    """The clock and the stored value of every flip-flop output must match its Liberty ff group."""
    for output, value in cell.state.items():
        state = functions.get((cell.name, output))
        flop = functions.get((cell.name, state)) if isinstance(state, str) else None
        if flop is None:
            raise ValueError(f"{cell.name}.{output}: no Liberty ff group behind its function")
        clock, next_state = flop
        if clock != cell.clock:
            raise ValueError(f"{cell.name}: clocked on {cell.clock} in the model and {clock} in the Liberty")
        data = [name for name in cell.inputs if name != cell.clock]
        for values in itertools.product([False, True], repeat=len(data)):
            scope = dict(zip(data, values))
            if bool(eval(python_of_verilog(value), {}, scope)) != liberty_value(next_state, scope):
                raise ValueError(f"{cell.name}.{output}: model {value} and Liberty {next_state} differ at {scope}")


def substitute(expression, pins):
    # An escaped name ends at white space, so every net is followed by a space.
    return re.sub(r"\b[A-Za-z_]\w*\b", lambda word: f"({pins[word.group(0)]} )" if word.group(0) in pins
                  else word.group(0), expression)


def convert(netlist, out, cells, functions):
    used = {}
    checked = set()
    flop_count = 0
    library_cells = {cell for cell, _ in functions}
    with open(netlist) as source, open(out, "w") as target:
        lines = iter(source)
        for line in lines:
            start = CELL_START.match(line)
            if start and start.group(1) not in cells and start.group(1) in library_cells:
                raise ValueError(f"{start.group(2)}: no model of the library cell {start.group(1)}")
            if not start or start.group(1) not in cells:
                target.write(line)
                continue
            cell = cells[start.group(1)]
            instance = start.group(2)
            pins = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    raise ValueError(f"{instance}: cannot read '{pin_line.strip()}'")
                pins[pin.group(1)] = pin.group(2).strip()
            used[cell.name] = used.get(cell.name, 0) + 1

            if cell.clock:
                if cell.name not in checked:
                    check_flop_against_liberty(cell, functions)
                    checked.add(cell.name)
                flop_count += 1
                for output, value in cell.state.items():
                    if pins.get(output):
                        register = f"gsn_flop_{flop_count}"
                        target.write(f"  reg {register};\n")
                        target.write(f"  always @(posedge {pins[cell.clock]} ) {register} <= "
                                     f"{substitute(value, pins)};\n")
                        target.write(f"  assign {pins[output]} = {register};\n")
                continue

            if cell.name not in checked:
                check_against_liberty(cell, functions)
                checked.add(cell.name)
            for output in cell.outputs:
                if pins.get(output):
                    target.write(f"  assign {pins[output]} = {substitute(cell.expression(output), pins)};\n")
    return used


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--models", nargs="+", required=True, help="Verilog models of the cells")
    parser.add_argument("--liberty", nargs="+", required=True, help="Liberty files of the same cells")
    parser.add_argument("--netlist", required=True, help="gate netlist to read")
    parser.add_argument("--out", required=True, help="netlist to write")
    args = parser.parse_args()

    cells = read_models(args.models)
    functions = read_liberty_functions(args.liberty)
    try:
        used = convert(args.netlist, args.out, cells, functions)
    except ValueError as error:
        print(f"inline_cells: {error}", file=sys.stderr)
        sys.exit(1)
    total = sum(used.values())
    print(f"inline_cells: {total} cells of {len(used)} kinds inlined into {args.out}")


if __name__ == "__main__":
    main()

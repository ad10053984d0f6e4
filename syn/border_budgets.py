#!/usr/bin/env python3
"""Max delays of the unit port bits of gsn_top, from the border times of a flat run and the
port slacks of unit synthesis rounds."""

import argparse
import hashlib
import math
import re
import sys
from pathlib import Path

# The top's own wires between units, with their buffers and inverters, are
# laid out in no unit. Each border keeps this much of the period for them,
# half on either side of the split. A path pays it at every border it
# crosses, and at 40 ps the units that a path only passes through missed
# their budgets, so it is held to 20 ps. That is less than one BUFx2 at the
# slow corner (24 ps or more), so a border net that needs a repeater in the
# top can go over it.
WIRE_ALLOWANCE_PS = 20.0

# A net with no timed path in the flat run is split in the middle of the period.
DEFAULT_SPLIT_SHARE = 0.5

HEADER = ("unit", "port", "direction", "max_delay", "basis")
SLACK_HEADER = ("unit", "port", "direction", "slack")


class TableError(Exception):
    pass


def instances_of_top(path):
    """Instance name to module name, as gsn_top.v writes them."""
    text = re.sub(r"//[^\n]*", "", Path(path).read_text())
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    pattern = re.compile(r"\b(gsn_\w+)\s+(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?(u_\w+)\s*\(")
    found = {}
    for module, instance in pattern.findall(text):
        if instance in found:
            raise TableError(f"{path}: instance {instance} is declared twice")
        found[instance] = module
    if not found:
        raise TableError(f"{path}: no unit instance found")
    return found


def read_times(path):
    records = {"clock": [], "instance": [], "pin": [], "port": [], "cell": [], "net": []}
    widths = {"clock": (3,), "instance": (3,), "pin": (4,), "port": (4,), "cell": (5,), "net": (7, 8)}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        kind = fields[0]
        if kind not in records or len(fields) not in widths[kind]:
            raise TableError(f"{path}:{number}: cannot read '{line[:80]}'")
        records[kind].append(fields)
    if len(records["clock"]) != 1:
        raise TableError(f"{path}: {len(records['clock'])} clock lines, one expected")
    return records


def time_value(text, where):
    if text == "-":
        return None
    try:
        return float(text)
    except ValueError:
        raise TableError(f"{where}: '{text}' is not a time") from None


def split_label(label):
    """kind, name, required time and inversion of a driver or load label."""
    parts = label.split("@")
    kind, _, name = parts[0].partition(":")
    flags = parts[2:]
    if kind not in ("unit", "port", "cell") or not name or flags not in ([], ["inverted"]):
        raise TableError(f"cannot read the pin '{label}'")
    return kind, name, parts[1] if len(parts) > 1 else "-", bool(flags)


def round_up(value):
    return math.ceil(value * 10 - 1e-6) / 10


def port_key(port):
    match = re.fullmatch(r"(.*)\[(\d+)\]", port)
    return (match.group(1), int(match.group(2))) if match else (port, -1)


def read_slacks(path):
    """Setup slack of every unit port bit, None where no path is timed."""
    slacks = {}
    lines = [line for line in Path(path).read_text().splitlines() if not line.startswith("#")]
    if not lines or lines[0].split("\t") != list(SLACK_HEADER):
        raise TableError(f"{path}: no header line {' '.join(SLACK_HEADER)}")
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(SLACK_HEADER):
            raise TableError(f"{path}:{number}: cannot read '{line[:80]}'")
        module, port, direction, slack = fields
        slacks[(module, port)] = (direction, time_value(slack, f"{path}:{number}"))
    return slacks


def budgets(times_path, top_path, slack_paths=(), labels=()):
    records = read_times(times_path)
    period = time_value(records["clock"][0][2], "clock")
    half_wire = WIRE_ALLOWANCE_PS / 2
    default_split = DEFAULT_SPLIT_SHARE * period
    errors = []

    # Units
    modules = instances_of_top(top_path)
    placed = {fields[1] for fields in records["instance"]}
    if placed != set(modules):
        raise TableError(f"the units of the netlist ({' '.join(sorted(placed))}) are not those of"
                         f" {top_path} ({' '.join(sorted(modules))})")

    # Cells of the top itself
    # Buffers and inverters on the nets between units count as part of the
    # top's wires, as long as no load sees its signal inverted.
    logic = [fields[1] for fields in records["cell"] if fields[4] not in ("buffer", "inverter")]
    repeaters = [fields[1] for fields in records["cell"] if fields[4] in ("buffer", "inverter")]
    if logic:
        errors.append(f"gsn_top holds {len(logic)} cells outside its units, such as"
                      f" {', '.join(logic[:5])}: their logic belongs in a unit")

    port_delays = {}
    for _, name, direction, delay in records["port"]:
        port_delays[name] = None if delay in ("-", "clock") else time_value(delay, f"port {name}")

    # Border nets by their unit pins
    driving = {}
    loading = {}
    for fields in records["net"]:
        net = {"name": fields[1], "arrival": time_value(fields[3], fields[1]),
               "required": time_value(fields[4], fields[1]), "status": fields[5]}
        net["driver"] = split_label(fields[2])
        net["loads"] = [split_label(label) for label in fields[6].split()] if fields[6] else []
        kind, name, _, _ = net["driver"]
        if kind == "unit":
            driving[name] = net
        for load_kind, load_name, _, inverted in net["loads"]:
            if inverted:
                errors.append(f"{load_name} takes {net['name']} inverted by cells of gsn_top")
            if load_kind == "unit":
                loading.setdefault(load_name, []).append(net)

    def split_of(net):
        """Split time over the net's unit loads, or None with the reason."""
        if net["arrival"] is None:
            return None, "the driver has no timed arrival"
        unit_required = [time_value(required, net["name"]) for kind, _, required, _ in net["loads"]
                         if kind == "unit"]
        unit_required = [value for value in unit_required if value is not None]
        if not unit_required:
            return None, "no unit load has a timed path"

        # The period is shared in proportion to the delay on either side
        upstream = net["arrival"]
        downstream = period - min(unit_required)
        if upstream < 0 or downstream < 0 or upstream + downstream <= 0:
            raise TableError(f"{net['name']}: arrival {upstream:.1f} and downstream delay"
                             f" {downstream:.1f} ps cannot be split")
        return upstream * period / (upstream + downstream), None

    def flat_delay(net, pin):
        """Time that the flat run spent on the pin's side of its net, or None."""
        if net["driver"][1] == pin:
            return net["arrival"]
        for kind, name, required, _ in net["loads"]:
            if name == pin:
                value = time_value(required, net["name"])
                return None if value is None else period - value
        return None

    # Split times of the nets that a unit drives, from the flat run
    splits = {}
    driving_by_net = {net["name"]: net for net in driving.values()}
    for net in driving.values():
        if any(load[0] == "unit" for load in net["loads"]):
            split, reason = split_of(net)
            splits[net["name"]] = (split, reason, "split")

    def build(splits):
        """Rows of the table, and the delay that each pin's own split asks for."""
        candidates = {}
        own = {}
        errors = []
        for _, full_name, direction, net_name in records["pin"]:
            instance, _, port = full_name.partition("/")
            module = modules[instance]
            row = None
            flat = None
            if net_name == "-":
                row = (default_split + half_wire, f"default {default_split:.1f}: unconnected")
            elif direction == "input":
                nets = loading.get(full_name, [])
                if len(nets) != 1:
                    errors.append(f"{full_name} loads {len(nets)} border nets")
                    continue
                net = nets[0]
                kind, name, _, _ = net["driver"]
                if net["status"] == "clock":
                    continue
                flat = flat_delay(net, full_name)
                if kind == "port":
                    if port_delays.get(name) is None:
                        errors.append(f"{full_name}: chip input {name} has no input delay")
                        continue
                    row = (port_delays[name], f"chip input {name}")
                elif kind == "cell":
                    errors.append(f"{full_name} is driven by {name}, a cell of gsn_top")
                    continue
                else:
                    split, reason, how = splits[net["name"]]
                    if split is None:
                        row = (default_split + half_wire, f"default {default_split:.1f}: {reason}")
                    else:
                        row = (split + half_wire, f"{how} {split:.1f} of {name}")
                    own[full_name] = round_up(row[0])
            else:
                net = driving.get(full_name)
                if net is None:
                    errors.append(f"{full_name} drives no border net")
                    continue
                flat = net["arrival"]
                options = []
                unit_loads = [load for load in net["loads"] if load[0] == "unit"]
                for kind, name, _, _ in net["loads"]:
                    if kind == "cell":
                        errors.append(f"{full_name} drives {name}, a cell of gsn_top")
                    elif kind == "port" and port_delays.get(name) is not None:
                        options.append((port_delays[name], f"chip output {name}"))
                if unit_loads:
                    split, reason, how = splits[net["name"]]
                    if split is None:
                        option = (period - default_split + half_wire, f"default {default_split:.1f}: {reason}")
                    else:
                        more = f" and {len(unit_loads) - 1} more" if len(unit_loads) > 1 else ""
                        option = (period - split + half_wire, f"{how} {split:.1f} to {unit_loads[0][1]}{more}")
                    options.append(option)
                    own[full_name] = round_up(option[0])
                if not options:
                    reason = "no load" if not net["loads"] else "no load with a timed path"
                    options.append((period - default_split + half_wire, f"default {default_split:.1f}: {reason}"))
                row = max(options)
            delay, basis = row
            candidates.setdefault((module, port), []).append((round_up(delay), direction, basis, instance, flat))

        # A unit placed twice is laid out once, so the larger delay counts
        rows = {}
        short = []
        merge_losses = {}
        for (module, port), entries in candidates.items():
            if len({entry[1] for entry in entries}) != 1:
                errors.append(f"{module} {port} is an input and an output")
                continue
            delay, direction, basis, instance, _ = max(entries, key=lambda entry: (entry[0], entry[3]))
            count = sum(1 for name in modules.values() if name == module)
            if len(entries) != count:
                errors.append(f"{module} {port}: a row for {len(entries)} of its {count} instances")
            if count > 1:
                basis = f"{basis} ({instance})"
            rows[(module, port)] = (direction, delay, basis)

            # Sides left less than the flat run spent on them, and the time that
            # the second instance of a unit takes from the first one's split
            for own_delay, _, own_basis, own_instance, flat in entries:
                loss = delay - own_delay
                if own_basis.startswith(("split", "balanced")) and \
                        loss > merge_losses.get((module, direction), (0.0,))[0]:
                    merge_losses[(module, direction)] = (loss, port, own_instance)
                if flat is not None and period - delay < flat - 1e-6:
                    short.append((flat - (period - delay), own_instance, port, period - delay, flat))
        return rows, own, errors, sorted(short, reverse=True), merge_losses

    # Balancing by the slacks of unit synthesis
    # Each round moves the split of every net between two units by half the
    # difference of their slacks, so that both sides end with the same slack.
    # A port's slack stands for the row of its module, which a unit held twice
    # takes from the tighter instance, so the other instance's pin is credited
    # with the difference.
    rows, own, errors, short, merge_losses = build(splits)
    history = []
    for slack_path in slack_paths:
        if errors:
            break
        slacks = read_slacks(slack_path)
        missing = [key for key in rows if key not in slacks or slacks[key][0] != rows[key][0]]
        if missing:
            raise TableError(f"{slack_path} has no slack for {len(missing)} port bits, such as"
                             f" {', '.join(' '.join(key) for key in missing[:5])}")

        def slack_at(pin):
            instance, _, port = pin.partition("/")
            key = (modules[instance], port)
            slack = slacks[key][1]
            if slack is None or pin not in own:
                return None
            return slack + rows[key][1] - own[pin]

        moved = 0
        moves = []
        unbalanced = []
        adjusted = {}
        for net_name, (split, reason, how) in sorted(splits.items()):
            net = driving_by_net[net_name]
            driver = net["driver"][1]
            driver_slack = slack_at(driver)
            load_slacks = [(slack_at(name), name) for kind, name, _, _ in net["loads"] if kind == "unit"]
            load_slacks = [item for item in load_slacks if item[0] is not None]
            if driver_slack is None or not load_slacks:
                adjusted[net_name] = (split, reason, how)
                continue
            load_slack, load = min(load_slacks)
            if driver_slack + load_slack < 0:
                unbalanced.append((driver_slack + load_slack, f"{modules[driver.split('/')[0]]} {driver}",
                                   driver_slack, f"{modules[load.split('/')[0]]} {load}", load_slack))
            start = default_split if split is None else split
            moved_split = start + (load_slack - driver_slack) / 2
            if moved_split - half_wire <= 0 or period - moved_split - half_wire <= 0:
                raise TableError(f"{net_name}: the split moves to {moved_split:.1f} ps, outside the period")
            adjusted[net_name] = (moved_split, None, "balanced")
            moved += 1
            moves.append((moved_split - start, net_name, driver, driver_slack, load, load_slack))
        splits = adjusted
        label = labels[len(history)] if len(history) < len(labels) else \
            f"unit synthesis round {len(history) + 1}"
        history.append({"slacks": slack_path, "moved": moved, "unbalanced": sorted(unbalanced),
                        "moves": moves, "label": label})
        rows, own, errors, short, merge_losses = build(splits)

    # Both sides and the wire fit in the period
    def side(module, port):
        return period - rows[(module, port)][1] if (module, port) in rows else None

    for fields in records["net"]:
        kind, name, _, _ = split_label(fields[2])
        if kind != "unit":
            continue
        instance, _, port = name.partition("/")
        driver_side = side(modules[instance], port)
        for load_kind, load_name, _, _ in (split_label(label) for label in fields[6].split()):
            if load_kind != "unit":
                continue
            load_instance, _, load_port = load_name.partition("/")
            load_side = side(modules[load_instance], load_port)
            if driver_side is None or load_side is None:
                continue
            total = driver_side + WIRE_ALLOWANCE_PS + load_side
            if total > period + 1e-6:
                errors.append(f"{name} to {load_name}: {driver_side:.1f} + {WIRE_ALLOWANCE_PS:.1f}"
                              f" + {load_side:.1f} ps is more than the period")

    if errors:
        shown = errors[:20]
        if len(errors) > len(shown):
            shown.append(f"and {len(errors) - len(shown)} more")
        raise TableError("\n".join(shown))
    statuses = {}
    for fields in records["net"]:
        statuses[fields[5]] = statuses.get(fields[5], 0) + 1
    return {"period": period, "rows": rows, "repeaters": repeaters, "statuses": statuses,
            "short": short, "merge_losses": merge_losses, "history": history}


def digest(path):
    return hashlib.sha256(Path(path).read_bytes()).hexdigest()[:12]


def write_table(path, result, times_path, made_by, notes=()):
    """The table, with a header that says what it was made from."""
    period = result["period"]
    lines = [
        f"# Generated by {made_by}. Do not edit.",
        "# Split times from the router's border times of the layout-size synthesis of gsn_top with its",
        f"# units kept whole (build/border/times.tsv, sha256 {digest(times_path)}).",
    ]
    for step in result["history"]:
        lines.append(f"# Balanced by the port slacks of {step['label']}"
                     f" (sha256 {digest(step['slacks'])}): {step['moved']} nets moved.")
    lines.extend(f"# {note}" for note in notes)
    lines.append(f"# Max delays in ps outside each unit port bit, for a period of {period:.1f} ps with"
                 f" {WIRE_ALLOWANCE_PS:.1f} ps for the top's wires between units.")
    lines.append("\t".join(HEADER))
    rows = result["rows"]
    for (module, port) in sorted(rows, key=lambda key: (key[0], port_key(key[1]))):
        direction, delay, basis = rows[(module, port)]
        lines.append("\t".join((module, port, direction, f"{delay:.1f}", basis)))
    Path(path).write_text("\n".join(lines) + "\n")


def summary(result, out):
    rows = result["rows"]
    delays = sorted((delay, module, port) for (module, port), (_, delay, _) in rows.items())
    defaults = sum(1 for _, _, basis in rows.values() if basis.startswith("default"))
    print(f"border_budgets.py: {len(rows)} port bits of {len({key[0] for key in rows})} units in"
          f" {out}, {defaults} of them by default")
    print(f"  smallest {delays[0][0]:.1f} ps ({delays[0][1]} {delays[0][2]}),"
          f" largest {delays[-1][0]:.1f} ps ({delays[-1][1]} {delays[-1][2]})")
    print("  border nets: " + ", ".join(f"{count} {status}"
                                        for status, count in sorted(result["statuses"].items())))
    print(f"  {len(result['repeaters'])} buffers and inverters in gsn_top, taken as part of its wires")

    # Every side left less than its flat delay, none of them clamped
    print(f"  {len(result['short'])} port bits get less than their flat delay")
    for shortfall, instance, port, side, flat in result["short"]:
        print(f"    {instance}/{port}: {side:.1f} ps against {flat:.1f} ps, {shortfall:.1f} ps short")
    for (module, direction), (loss, port, instance) in sorted(result["merge_losses"].items()):
        print(f"  {module} {direction}s: up to {loss:.1f} ps less than the split of {instance}"
              f" ({port})")
    for step in result["history"]:
        print(f"  {step['label']}: {step['moved']} nets moved, {len(step['unbalanced'])} with a negative"
              " summed slack")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--times", required=True, help="border times of the router")
    parser.add_argument("--top", required=True, help="gsn_top.v, for the modules of its instances")
    parser.add_argument("--slacks", action="append", default=[],
                        help="port slacks of a round of unit synthesis, in order")
    parser.add_argument("--out", required=True, help="table of budgets to write")
    arguments = parser.parse_args()

    try:
        result = budgets(arguments.times, arguments.top, arguments.slacks)
        write_table(arguments.out, result, arguments.times, "syn/border_budgets.py")
    except (TableError, OSError) as error:
        print(f"border_budgets.py: {error}", file=sys.stderr)
        return 1
    summary(result, arguments.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Summary of a synthesis run: worst slack, area, cells and flops by module."""
import re
import sys
from pathlib import Path

out_dir = Path(sys.argv[1])
SEQUENTIAL = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL)")


def fail(message):
    sys.exit(f"ERROR: {message}")


results = {}
for line in (out_dir / "results.txt").read_text().splitlines():
    match = re.match(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$", line)
    if match:
        results[match.group(1)] = match.group(2)
for key in ("cells", "registers", "area", "worst slack"):
    if key not in results:
        fail(f"results.txt has no '{key}' line")

estimate = None
for line in (out_dir / "synth.log").read_text().splitlines():
    if "[FLOW-040]" in line:
        estimate = line.split("]", 1)[1].strip()
if estimate is None:
    fail("synth.log has no timing estimate (FLOW-040)")

modules = []
current = None
for line in (out_dir / "cells_by_module.txt").read_text().splitlines():
    match = re.match(r"^=== (.+) ===$", line)
    if match:
        name = "whole design" if match.group(1) == "design hierarchy" else match.group(1)
        current = {"name": name, "cells": None, "flops": 0, "macros": 0, "area": None}
        modules.append(current)
        continue
    if current is None:
        continue
    match = re.match(r"^\s+(\d+)\s+([\d.]+) cells$", line)
    if match:
        current["cells"] = int(match.group(1))
        current["area"] = float(match.group(2))
        continue
    match = re.match(r"^\s+(\d+)\s+[\d.]+\s+(\S+)$", line)
    if match:
        if SEQUENTIAL.match(match.group(2)):
            current["flops"] += int(match.group(1))
        elif match.group(2).startswith("fake"):
            current["macros"] += int(match.group(1))
if not modules or any(module["cells"] is None for module in modules):
    fail("cells_by_module.txt could not be read")

lines = [
    f"worst slack (ideal clock, fan-out wires): {results['worst slack']} ps",
    f"total negative slack: {results.get('total negative slack', 'n/a')} ps",
    f"estimate after layout: {estimate}",
    f"cells {results['cells']}, registers {results['registers']}, area {results['area']} um2",
    "",
    "Cells of each module without its instances, then of the whole design:",
    f"{'module':32} {'cells':>8} {'flops':>8} {'macros':>7} {'area um2':>10}",
]
for module in modules:
    lines.append(
        f"{module['name']:32} {module['cells']:8d} {module['flops']:8d} "
        f"{module['macros']:7d} {module['area']:10.1f}"
    )
# Totals of each unit under the top, from the instances of the netlist
own = {module["name"]: module for module in modules}
children = {}
current = None
with open(out_dir / "netlist.v") as netlist:
    for line in netlist:
        match = re.match(r"^module (\S+?)\(", line)
        if match:
            current = match.group(1)
            children[current] = []
            continue
        match = re.match(r"^\s+\\?(\S+)\s+(\\?\S+)\s*\(", line)
        if current and match and match.group(1) in own:
            children[current].append((match.group(1), match.group(2).lstrip("\\")))
top = sys.argv[2] if len(sys.argv) > 2 else "dh_mimo_top"
if top not in children:
    fail(f"netlist.v has no module {top}")


def totals(name):
    module = own[name]
    result = [module["cells"], module["flops"], module["macros"], module["area"]]
    for child, _ in children.get(name, []):
        for index, value in enumerate(totals(child)):
            result[index] += value
    return result


grand = totals(top)
if grand[0] != int(results["cells"]):
    fail(f"the units add up to {grand[0]} cells, results.txt has {results['cells']}")
lines += ["", "Cells of each unit under the top, with its instances:",
          f"{'unit':32} {'cells':>8} {'flops':>8} {'macros':>7} {'area um2':>10}"]
for child, instance in children[top] + [(None, "top-level glue")]:
    cells, flops, macros, area = totals(child) if child else (
        own[top]["cells"], own[top]["flops"], own[top]["macros"], own[top]["area"])
    lines.append(f"{instance:32} {cells:8d} {flops:8d} {macros:7d} {area:10.1f}")
text = "\n".join(lines) + "\n"
(out_dir / "summary.txt").write_text(text)
print(text, end="")

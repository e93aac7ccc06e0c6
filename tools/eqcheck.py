"""Equivalence of the synthesized top and of each routed unit with the RTL, one eqcheck run per netlist."""
import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

# Cells of a routed netlist that carry no logic: fill, tap and decap cells, which no Liberty file of the
# kit describes, so eqcheck is told to drop them by name and the report's count of dropped instances must
# match ours
PHYSICAL_CELLS = ["FILLER*", "TAPCELL*", "DECAP*"]
PHYSICAL_PATTERN = re.compile(r"^(FILLER|TAPCELL|DECAP)")

KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1",
            "tri", "parameter", "localparam", "defparam", "specify", "endspecify", "function", "endfunction"}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*|\\\S+)\s+(?:#\s*\(.*?\)\s*)?([A-Za-z_][\w$]*|\\\S+)\s*\(")
MODULE = re.compile(r"^\s*module\s+([A-Za-z_][\w$]*|\\\S+)")


def read_netlist(path):
    """Cell and submodule instances of each module of a structural netlist."""
    modules = {}
    current = None
    with open(path, errors="replace") as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                current = modules.setdefault(match.group(1), {})
                continue
            if current is None:
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                current[match.group(1)] = current.get(match.group(1), 0) + 1
    return modules


def count_cells(modules, top):
    """Library cells under top, each module counted as often as it is instantiated, and the fill and tap
    cells among them."""
    totals = {}

    def walk(name, depth):
        if name in totals:
            return totals[name]
        if depth > 1000:
            raise ValueError(f"module {name} holds itself")
        cells = physical = 0
        for kind, count in modules[name].items():
            if kind in modules:
                below = walk(kind, depth + 1)
                cells += count * below[0]
                physical += count * below[1]
            else:
                cells += count
                if PHYSICAL_PATTERN.match(kind):
                    physical += count
        totals[name] = (cells, physical)
        return totals[name]

    return walk(top, 0)


def netlist_top(modules, preferred):
    """The netlist's top: the module of that name, or the one module that no other instantiates."""
    if preferred in modules:
        return preferred
    used = {kind for cells in modules.values() for kind in cells}
    tops = [name for name in modules if name not in used]
    return tops[0] if len(tops) == 1 else None


def quoted(items):
    return "[" + ", ".join("'" + str(item) + "'" for item in items) + "]"


def write_job(path, module, top, libs, clocks, budget, threads, memory, routed, control_rule, x_dont_care):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{module}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: {quoted(libs)}",
        "mode: replace",
        f"golden_x: {'dont_care' if x_dont_care else 'free'}",
        "coarse_cells: true",
        f"clock: {quoted(clocks)}",
        "hints: ['in/stages']",
        "report_json: report.json",
        "log_file: eqcheck.log",
        f"threads: {threads}",
        f"budget_wall_s: {budget}",
    ]
    if memory:
        lines.append(f"budget_rss_gb: {memory}")
    if routed:
        lines.append(f"ignored_cells: {quoted(PHYSICAL_CELLS)}")
    if not control_rule:
        lines.append("control_rule: off")
    path.write_text("\n".join(lines) + "\n")


def run_check(args, name, module, parameters, netlist, stages, routed, boxes=()):
    """One check; returns (passed, line)."""
    begin = time.time()
    work = (Path(args.work) / name).absolute()
    if work.resolve() != work:
        return False, f"FAIL {name}: {work} lies behind a symbolic link, which the checker refuses"
    if not netlist.is_file():
        return False, f"FAIL {name}: no netlist {netlist}"
    if not stages.is_dir():
        return False, f"FAIL {name}: no synthesis stages {stages}"

    shutil.rmtree(work, ignore_errors=True)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    shutil.copyfile(netlist, inputs / "netlist.v")
    shutil.copytree(stages, inputs / "stages", symlinks=False)

    modules = read_netlist(inputs / "netlist.v")
    top = netlist_top(modules, module)
    if top is None:
        return False, f"FAIL {name}: cannot tell the top module of {netlist}"
    cells, physical = count_cells(modules, top)
    if physical and not routed:
        return False, f"FAIL {name}: {physical} fill or tap cells in a netlist taken as synthesized"

    # Reference from the RTL
    command = [args.gatesyn, "ref", "--top", module]
    for parameter in parameters:
        command += ["-G", parameter]
    if boxes:
        command += ["--boxes-by-parameters", "--modules-apart"]
        for box in boxes:
            command += ["--blackbox", box]
    for lib in args.lib:
        command += ["--lib", lib]
    command += ["-o", str(inputs / "ref.v"), "--findings", str(inputs / "findings.txt"), "-f", args.file_list]
    # A layout group of several units has its own top beside the unit list
    group = Path(args.units).parent / f"{module}.sv"
    if group.is_file():
        command.append(str(group))
    with open(work / "ref.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0 or not (inputs / "ref.v").is_file():
        return False, f"FAIL {name}: the reference was not written (exit {status}, log {work / 'ref.log'})"
    if not (inputs / "ref.v.boxes").is_file():
        (inputs / "ref.v.boxes").write_text("")

    control_rule = name not in args.control_rule_off
    x_dont_care = name in args.x_dont_care
    # The reference's reads past an array's end, which the RTL leaves open and synthesis fills at will
    if not (inputs / "findings.txt").is_file():
        return False, f"FAIL {name}: the reference's findings were not written (log {work / 'ref.log'})"
    findings = (inputs / "findings.txt").read_text(errors="replace").splitlines()
    past_end = sum("can pass the end of" in line for line in findings)
    if x_dont_care and not any(line.startswith("x ") for line in findings):
        return False, f"FAIL {name}: x taken as don't care, but the reference holds no x ({inputs / 'findings.txt'})"
    write_job(work / "job.yaml", module, top, args.lib, args.clock, args.timeout, args.threads, args.memory,
              routed, control_rule, x_dont_care)
    # The checker's own budget ends it first; past that, its whole process group is stopped
    with open(work / "eqcheck.out", "w") as log:
        process = subprocess.Popen([args.eqcheck, "--config", "job.yaml"], cwd=work, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=args.timeout + 300)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            seconds = time.time() - begin
            return False, f"FAIL {name}: {cells - physical} cells, {seconds:.0f} s, timed out"
    seconds = time.time() - begin

    # The verdict, from the exit status and the report alike
    try:
        report = json.loads((work / "report.json").read_text())
    except (OSError, ValueError):
        report = {}
    verdict = report.get("verdict", "no report")
    wall = report.get("resources", {}).get("wall_s")
    peak = report.get("resources", {}).get("peak_rss_mb")
    detail = f"{cells - physical} cells, {seconds:.0f} s" + (f" ({wall:.0f} s checking)" if wall else "")
    if peak:
        detail += f", peak {peak / 1024:.1f} GB"
    if routed:
        detail += f", {physical} fill and tap cells dropped"
    if not control_rule:
        detail += ", control rule off"
    if x_dont_care:
        detail += f", x of the RTL as don't care ({past_end} reads past an end)"
    problems = []
    if status != 0:
        problems.append(f"exit {status}")
    if report.get("exit_code") != 0 or verdict != "EQUIVALENT":
        problems.append(f"verdict {verdict}")
        problems += [str(reason) for reason in report.get("reasons", [])][:3]
    dropped = report.get("counted", {}).get("instances_dropped", [None, None])
    if not problems and (dropped[0] != 0 or dropped[1] != physical):
        problems.append(f"instances dropped {dropped}, expected [0, {physical}]")
    if problems:
        return False, f"FAIL {name}: {detail}; " + "; ".join(problems) + f" (log {work / 'eqcheck.out'})"
    return True, f"PASS {name}: {detail}, exit 0"


def synthesize_glue(args, folder, boxes):
    """The top with every unit as a black box, synthesized flat; returns an error or None."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    command = [args.gatesyn, "--run-record", str(folder / "record.json"), "--top", args.top]
    for lib in args.lib:
        command += ["--lib", lib]
    command += ["--sdc", args.sdc, "--reset", "rst_ni", "--same-polarity",
                "--boxes-by-parameters", "--stages", str(folder / "stages"), "--threads", str(args.threads),
                "-o", str(folder / "netlist.v")]
    for box in boxes:
        command += ["--blackbox", box]
    command += ["-f", args.file_list]
    environment = dict(os.environ, DESIGN_NAME=args.top)
    with open(folder / "synth.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=environment).returncode
    try:
        end = json.loads((folder / "record.json").read_text()).get("end")
    except (OSError, ValueError):
        end = None
    if status != 0 or end != "pass" or not (folder / "netlist.v").is_file():
        return f"synthesis of the top with the units as boxes ended '{end}', exit {status} (log {folder / 'synth.log'})"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="folder for the checks' work folders")
    parser.add_argument("--file-list", required=True, help="file list of the build")
    parser.add_argument("--top", required=True, help="top module of the synthesized netlist")
    parser.add_argument("--synth-dir", required=True, help="folder of the top's synthesis")
    parser.add_argument("--pnr-dir", required=True, help="folder of the units' layouts")
    parser.add_argument("--units", required=True, help="unit list: name module [PARAMETER=value ...]")
    parser.add_argument("--sdc", required=True, help="constraints, for the synthesis of the top's glue")
    parser.add_argument("--only", nargs="*", help="names of the checks to run (top and unit names)")
    parser.add_argument("--control-rule-off", nargs="*", default=[],
                        help="checks whose job leaves out the checker's rule against pulses on clocks and clears")
    parser.add_argument("--x-dont-care", nargs="*", default=[],
                        help="checks in which an x of the RTL may take whatever value the netlist has")
    parser.add_argument("--clock", nargs="+", default=["clk_i"], help="every clock input")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per check")
    parser.add_argument("--memory", type=int, default=0, help="memory budget per check in GB")
    parser.add_argument("--threads", type=int, default=3)
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    parser.add_argument("--lib", nargs="+", required=True, help="Liberty files, macros last")
    args = parser.parse_args()

    for tool in (args.gatesyn, args.eqcheck):
        if shutil.which(tool) is None:
            print(f"FAIL: {tool} not found\n0 passed, 1 failed")
            return 1

    checks = []
    pnr = Path(args.pnr_dir)
    if not Path(args.units).is_file():
        print(f"FAIL: no unit list {args.units}\n0 passed, 1 failed")
        return 1
    for line in Path(args.units).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            name, module, parameters = words[0], words[1], words[2:]
            routed = pnr / name / "results" / "asap7" / name / "base" / "6_final.v"
            checks.append((f"routed/{name}", module, parameters, routed, pnr / name / "synth" / "stages", True))
    # The top's own logic with every unit as a box, which with the units makes the top unit by unit, and
    # the whole synthesized top last, as it takes the longest
    glue = Path(args.work) / "glue.synth"
    checks.append(("glue", args.top, [], glue / "netlist.v", glue / "stages", False))
    checks.append(("top", args.top, [], Path(args.synth_dir) / "netlist.v", Path(args.synth_dir) / "stages", False))
    boxes = sorted({check[1] for check in checks if check[0].startswith("routed/")
                    and not (Path(args.units).parent / f"{check[1]}.sv").is_file()})
    if args.only:
        unknown = set(args.only) - {check[0] for check in checks}
        if unknown:
            print(f"FAIL: no check named {' '.join(sorted(unknown))}\n0 passed, 1 failed")
            return 1
        checks = [check for check in checks if check[0] in args.only]

    passed = failed = 0
    for check in checks:
        if check[0] == "glue":
            error = synthesize_glue(args, glue, boxes)
            ok, line = (False, f"FAIL glue: {error}") if error else run_check(args, *check, boxes=boxes)
        else:
            ok, line = run_check(args, *check)
        print(line, flush=True)
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

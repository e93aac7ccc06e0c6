"""Equivalence of a mutant's module with the unchanged RTL after a reset, by gatesyn and eqcheck.

Runs in the mutant's copy of the repository, whose reference/ folder holds the unchanged rtl/. The proof
file names the module, the build's file list and the modules kept as black boxes. Prints one PASS or FAIL
line and exits 0 only on a pass.
"""
import argparse
import json
import os
import signal
import subprocess
import sys
import time
from pathlib import Path


def read_proof(path):
    """Top, build file list and black boxes of a proof file."""
    proof = {"top": None, "build": None, "blackbox": []}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        key, values = words[0], words[1:]
        if key in ("top", "build") and len(values) == 1 and proof[key] is None:
            proof[key] = values[0]
        elif key == "blackbox" and values:
            proof["blackbox"] += values
        else:
            raise ValueError(f"{path}:{number}: cannot read '{line.strip()}'")
    if proof["top"] is None or proof["build"] is None:
        raise ValueError(f"{path}: needs a top and a build line")
    return proof


def run(command, cwd, log, timeout):
    """Exit status of a command, or None when it ran out of time."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def write_job(path, top, libs, budget, threads):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/netlist.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        "liberty_files: [" + ", ".join(f"'{lib}'" for lib in libs) + "]",
        "mode: reset",
        "reset: {rst_ni: 0}",
        "reset_cycles: 1",
        "golden_x: free",
        "coarse_cells: true",
        "clock: ['clk_i']",
        "hints: ['in/stages']",
        "report_json: report.json",
        "log_file: eqcheck.log",
        f"threads: {threads}",
        f"budget_wall_s: {budget}",
    ]
    path.write_text("\n".join(lines) + "\n")


def check(args):
    """(passed, detail) of one proof."""
    proof = read_proof(args.proof)
    copy = Path(".").absolute()
    reference = copy / "reference"
    work = Path(args.work).absolute()
    if work.resolve() != work:
        return False, f"{work} lies behind a symbolic link, which the checker refuses"
    if not (reference / "rtl").is_dir():
        return False, f"no unchanged RTL in {reference}"
    missing = [lib for lib in args.lib if not Path(lib).is_file()]
    if missing:
        return False, f"missing Liberty file {missing[0]}"
    inputs = work / "in"
    inputs.mkdir(parents=True)
    boxes = []
    for box in proof["blackbox"]:
        boxes += ["--blackbox", box]
    if boxes:
        boxes.append("--boxes-by-parameters")

    # Reference from the unchanged RTL
    command = [args.gatesyn, "ref", "--top", proof["top"], *boxes, "-o", str(inputs / "ref.v"),
               "--findings", str(inputs / "findings.txt"), "-f", proof["build"]]
    status = run(command, reference, work / "ref.log", args.timeout)
    if status != 0 or not (inputs / "ref.v").is_file():
        return False, f"the reference was not written (exit {status}, log {work / 'ref.log'})"
    if not (inputs / "ref.v.boxes").is_file():
        (inputs / "ref.v.boxes").write_text("")

    # The mutant's module, synthesized with its registers kept in their polarity
    command = [args.gatesyn, "--run-record", str(work / "record.json"), "--top", proof["top"]]
    for lib in args.lib:
        command += ["--lib", lib]
    command += [*boxes, "--period", "1667", "--reset", "rst_ni", "--same-polarity", "--effort", "0",
                "--stages", str(inputs / "stages"), "--threads", str(args.threads),
                "-o", str(inputs / "netlist.v"), "-f", proof["build"]]
    status = run(command, copy, work / "synth.log", args.timeout)
    if status is None:
        return False, f"synthesis timed out (log {work / 'synth.log'})"
    record = subprocess.run([sys.executable, str(copy / "tools" / "check_record.py"), str(work / "record.json"),
                             str(status)], capture_output=True, text=True)
    if record.returncode != 0 or not (inputs / "netlist.v").is_file():
        return False, f"synthesis failed: {record.stderr.strip() or record.stdout.strip()}"

    # Both designs from one cycle of reset on, every register free
    write_job(work / "job.yaml", proof["top"], args.lib, args.budget, args.threads)
    status = run([args.eqcheck, "--config", "job.yaml"], work, work / "eqcheck.out", args.budget + 60)
    try:
        report = json.loads((work / "report.json").read_text())
    except (OSError, ValueError):
        report = {}
    verdict = report.get("verdict", "no report")
    if status != 0 or report.get("exit_code") != 0 or verdict != "EQUIVALENT":
        reasons = "; ".join(str(reason.get("detail", reason)) for reason in report.get("reasons", [])[:2])
        return False, f"exit {status}, verdict {verdict}" + (f": {reasons}" if reasons else "") + \
            f" (log {work / 'eqcheck.out'})"
    return True, f"{proof['top']} from reset, verdict {verdict}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--proof", required=True, help="proof file: top, build and blackbox lines")
    parser.add_argument("--work", required=True, help="new folder for the check")
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    parser.add_argument("--lib", nargs="+", required=True, help="Liberty files")
    parser.add_argument("--budget", type=int, default=300, help="checker's wall-clock budget in seconds")
    parser.add_argument("--timeout", type=int, default=600, help="limit of the reference and synthesis runs")
    parser.add_argument("--threads", type=int, default=1)
    args = parser.parse_args()

    begin = time.time()
    try:
        passed, detail = check(args)
    except (OSError, ValueError) as error:
        passed, detail = False, str(error)
    print(f"{'PASS' if passed else 'FAIL'} equivalence: {detail}, {time.time() - begin:.0f} s")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

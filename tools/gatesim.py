"""Gate-level runs of the synthesized top in Poppy: reset from an unknown state, then one top-level test."""
import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from run_tests import FAIL_LINE, PASS_LINE, read_words  # noqa: E402

RESET_TOP = "tb_gate_reset"
TEST_TOP = "tb_dh_mimo_top"
BENCH_LIST = "dv/tb/files.f"
RTL_LIST = "rtl/dh_mimo.f"
# The cover points bind to signals inside the design, which the netlist no longer has
RTL_ONLY_BENCH = ("dv/tb/dh_tb_cover.sv",)


def build_defines(path):
    """The +define+ words of a build file, without its nested lists."""
    words = read_words(path)
    defines = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 2
            continue
        if word.startswith("+define+"):
            defines.extend(f"+define+{item}" for item in word[len("+define+"):].split("+") if item)
        index += 1
    return defines


def gate_file_list(target):
    """Write the top-level bench's file list with the netlist in place of the RTL. The RTL list gives way to
    its include folders and packages, which the bench imports."""
    rtl_words = read_words(ROOT / RTL_LIST)
    folders = [word for word in rtl_words if word.startswith("+incdir+")]
    packages = [word for word in rtl_words if word.endswith("_pkg.sv")]
    if not folders or not packages:
        raise ValueError(f"no include folder or package in {RTL_LIST}")
    words = read_words(ROOT / BENCH_LIST)
    lines = []
    replaced = False
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words) and words[index + 1] == RTL_LIST:
            lines += folders + packages
            replaced = True
            index += 2
            continue
        if word not in RTL_ONLY_BENCH:
            lines.append(word)
        index += 1
    if not replaced:
        raise ValueError(f"{BENCH_LIST} does not include {RTL_LIST}")
    target.write_text("\n".join(lines) + "\n")
    return target


def test_plusargs(tests, name):
    """Plusargs of a default-build test in the top-level test list."""
    for line in tests.read_text().splitlines():
        line = re.sub(r"#.*$", "", line).strip()
        words = shlex.split(line)
        if words and words[0] == name:
            return words[1:]
    return None


def measure(started, usage):
    wall = time.monotonic() - started
    cpu = usage.ru_utime + usage.ru_stime
    return f"{wall:.0f} s wall, {cpu:.0f} s CPU, peak {usage.ru_maxrss / 1024 / 1024:.1f} GB"


def run(command, log, timeout):
    """Run in a process group of its own; returns exit status, time-out flag, and the wall and CPU time and
    peak memory of the process and its children."""
    started = time.monotonic()
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
        handle.flush()
        process = subprocess.Popen([str(c) for c in command], cwd=ROOT, stdin=subprocess.DEVNULL, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        deadline = started + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, False, measure(started, usage)
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                return -1, True, measure(started, usage)
            time.sleep(0.5)


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def simulated(status_file):
    """Simulated time at the end of a run, from the simulator's status file (ticks of 1 ps)."""
    if not status_file.exists():
        return "no simulated time"
    found = re.findall(r"^(?!ran )\w+ (\d+)\s*$", status_file.read_text(), re.MULTILINE)
    return f"{int(found[-1]) / 1e3:.0f} ns simulated" if found else "no simulated time"


def judge(log, status, timed_out, timeout):
    """Problems found in a run; none means it passed."""
    problems = []
    if timed_out:
        problems.append(f"time-out after {timeout} s")
    elif status != 0:
        problems.append(f"exit status {status}")
    text = log.read_text(errors="replace")
    body = text.split("\n", 1)[1] if "\n" in text else ""
    if not PASS_LINE.search(body):
        problems.append("no TEST PASSED line")
    bad = [line for line in body.splitlines() if FAIL_LINE.search(line)]
    if bad:
        problems.append(f"{len(bad)} error lines, the first: {bad[0].strip()[:160]}")
    return problems


def compile_model(sources, defines, work):
    """The C model as a shared library, built with the build's macros."""
    root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True,
                          check=True).stdout.strip()
    flags = ["-O2", "-std=gnu11", "-fPIC", f"-I{Path(root) / 'include' / 'vltstd'}"]
    flags += ["-D" + word[len("+define+"):] for word in defines]
    flags += sorted({f"-I{(ROOT / source).parent}" for source in sources})
    objects = []
    for source in sources:
        target = work / (Path(source).stem + ".o")
        subprocess.run(["cc", *flags, "-c", str(ROOT / source), "-o", str(target)], check=True)
        objects.append(str(target))
    library = work / "libdpi.so"
    subprocess.run(["cc", "-shared", "-o", str(library), *objects], check=True)
    return library


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True, help="folder of the kit's cell models")
    parser.add_argument("--build-file", default="rtl/build_4x4.f")
    parser.add_argument("--work", default="build/gatesim")
    parser.add_argument("--test", default="smoke_qpsk_k4")
    parser.add_argument("--tests", default="dv/tb/tests.txt")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per run, compile included")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--poppy", default="poppy")
    args = parser.parse_args()

    work = (ROOT / args.work).resolve()
    results = []

    def report(name, problems, detail):
        state = "FAIL" if problems else "PASS"
        results.append(state)
        text = "; ".join(part for part in problems + [detail] if part)
        print(f"{state} {name}  ({text})", flush=True)

    # Inputs
    netlist = Path(args.netlist).resolve()
    cells = Path(args.cells)
    cell_models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    missing = []
    if shutil.which(args.poppy) is None:
        missing.append(f"{args.poppy} not found")
    if not netlist.is_file():
        missing.append(f"no netlist {netlist}")
    if len(cell_models) < 2 or not all(path.is_file() for path in cell_models):
        missing.append(f"no cell models in {cells}")
    plusargs = test_plusargs(ROOT / args.tests, args.test)
    if plusargs is None:
        missing.append(f"no test {args.test} in {args.tests}")
    if missing:
        for name in ("gate/reset", f"gate/{args.test}"):
            report(name, missing, "")
        print(f"0 passed, {len(results)} failed")
        return 1

    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    defines = build_defines(ROOT / args.build_file)
    netlist_words = [str(netlist)] + [str(path) for path in cell_models]
    # A faulty netlist can log errors at every clock, gigabytes a minute, so the 20th error ends a run
    common = [args.poppy, "sim", "-nospecify", "--stop-after-errors", "20", "--status-ended", "--timescale",
              "1ns/1ps", "--threads", str(args.threads), "--build-threads", str(args.threads), *defines]
    print(f"netlist {netlist} ({netlist.stat().st_size / 1e6:.0f} MB), cells from {cells}", flush=True)

    # Reset from an unknown state, every input idle
    log = work / "reset.log"
    command = common + ["--top", RESET_TOP, "--status", str(work / "reset.status"), "-f", "dv/gate/reset.f",
                        *netlist_words]
    status, timed_out, figures = run(command, log, args.timeout)
    problems = judge(log, status, timed_out, args.timeout)
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith(("before reset", "in reset", "after reset")):
            print(f"  {line}")
    report("gate/reset", problems, f"{figures}, {simulated(work / 'reset.status')}, log {shown(log)}")

    # One top-level test, every beat checked against the C model
    log = work / f"{args.test}.log"
    try:
        files = gate_file_list(work / "files.f")
        library = compile_model(read_words(ROOT / "dv/tb/csrc.f"), defines, work)
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        report(f"gate/{args.test}", [f"set-up failed: {error}"], "")
    else:
        command = common + ["--top", TEST_TOP, "--seed", "1", "--status", str(work / "test.status"),
                            "-f", str(files), *netlist_words, "-sv_lib", str(library)[:-3], *plusargs]
        status, timed_out, figures = run(command, log, args.timeout)
        problems = judge(log, status, timed_out, args.timeout)
        report(f"gate/{args.test}", problems,
               f"{figures}, {simulated(work / 'test.status')}, log {shown(log)}")

    passed = results.count("PASS")
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())

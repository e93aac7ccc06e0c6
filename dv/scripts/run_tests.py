"""Build and run the unit and top-level testbenches, one line per test and a closing count."""
import argparse
import contextlib
import hashlib
import itertools
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEFAULT_BUILD = "4x4"
# The top level of the 8x8 build takes Verilator far beyond the CI budget to convert (over 15 minutes),
# so its top-level tests run in the team simulator only; the 8x8 units still run in Verilator.
VERILATOR_TOP_SKIP = {
    "8x8": "Verilator conversion of the 8x8 top level exceeds the CI budget",
    "2x2": "the 2x2 units run in Verilator, and this top-level build took 17 minutes; the team simulator runs it",
    "4x4_k4": "each extra top-level build costs Verilator minutes of conversion; the team simulator runs it",
    "4x4_k16": "each extra top-level build costs Verilator minutes of conversion; the team simulator runs it",
    "4x4_c9": "each extra top-level build costs Verilator minutes of conversion; the team simulator runs it",
}
# Unit builds whose tests run in the team simulator, in two states from a random start as Verilator runs
# them, because each Verilator build of the tree layer takes 20 to 30 minutes of CPU, while the top level's
# Verilator build reaches every line and branch of dh_tree_layer.sv: the antenna count, K_MAX and the
# cluster cap change loop bounds and widths but select no branch of their own there. The sorter's hold path
# that K_MAX 16 adds is counted by the kbest_sorter_k16 bench, and the cluster cap of 9 by child_gen's
# 4x4_c9 tests.
TREE_LAYER_MOVED = "the top level's Verilator build reaches its lines; the team simulator runs it"
# The sorter benches other than K_MAX 16 go the same way: the top level reaches every line and branch of the
# sorter, its subgroups and merge nodes, and their Verilator builds took 300 to 560 CPU seconds each.
SORTER_MOVED = "the top level's and the K_MAX 16 sorter's Verilator builds reach its lines; the team simulator runs it"
TEAM_SIM_UNITS = {
    "kbest_sorter@4x4": SORTER_MOVED,
    "kbest_sorter_k4@4x4": SORTER_MOVED,
    "kbest_sorter_k7@4x4": SORTER_MOVED,
    "sorter_sva@4x4": SORTER_MOVED,
    "tree_layer@4x4": TREE_LAYER_MOVED,
    "tree_layer@4x4_k16": TREE_LAYER_MOVED,
    "tree_layer@4x4_k4": TREE_LAYER_MOVED,
    "tree_layer@4x4_c9": TREE_LAYER_MOVED,
    "tree_layer@2x2": TREE_LAYER_MOVED,
    "tree_layer@2x2_k4": TREE_LAYER_MOVED,
}
# Top-level tests of the default build that also run in the team simulator. Verilator runs every test and
# counts coverage; the team simulator runs these in four states, from an unknown start, which Verilator
# cannot, and every test of the builds that Verilator leaves out.
TEAM_SIM_TOP_DEFAULT = ("smoke_qpsk_k4", "default_k12_mixed", "reset_mid_traffic", "corner_channels",
                        "bank_swap_in_flight")
TEAM_SIM_TOP_SKIP = "Verilator runs it in this build; the team simulator runs the four-state subset"
# C++ optimization of the Verilator builds. Compiling takes most of a build (minutes at -O2) while most
# tests run for seconds, so builds are compiled without optimization. A bench (or bench@build) named
# here runs long enough to repay -O1: without optimization the K_MAX 16 sorter tests passed the
# 300-second limit on a loaded machine, the 2x2 tree-layer chain took two minutes, and the estimator's
# full-size 8x8 test at the detector's pace took 267 s. The end-to-end bench of the estimator and the detector
# costs about 1,000 CPU seconds more to compile at -O1, but without it its long test took 223 s of the 300.
CXX_OPT_DEFAULT = "-O0"
CXX_OPT = {
    "kbest_sorter": "-O1",
    "kbest_sorter_k7": "-O1",
    "kbest_sorter_k16": "-O1",
    "tree_layer": "-O1",
    "est_top@8x8": "-O1",
    "est_e2e": "-O1",
}
# Unit benches whose Verilator builds take as long as the top level's, started with it; a compile of at
# least HEAVY_FILES groups of generated files waits for half the cores rather than start on one
HEAVY_BENCHES = ("tree_layer",)
HEAVY_FILES = 8
# Statements per generated C++ file and function, so that the large builds compile in parallel
OUTPUT_SPLIT = 5000
# The generated C++ files compile in groups of about this many bytes. A file compiled alone reads the
# model's headers again and compiles its own copies of their inline functions, which took more CPU time
# than its own code: 40 files of the top level took 60 CPU seconds one by one and 30 together.
GROUP_BYTES = 8_000_000
# Rules beside Verilator's makefile. The runner gives the model's fast and slow halves the same flags, so
# the slow half takes the fast half's precompiled header rather than compile it again. The target runtime
# builds Verilator's runtime objects alone.
EXTRA_MAKEFILE = """\
$(VK_PCH_H).slow.gch: $(VK_PCH_H).fast.gch
\tln -f $< $@

runtime: $(VK_GLOBAL_OBJS)
"""
INCLUDE_DIR = "rtl"
FAIL_LINE = re.compile(r"%Error|Error:|\bERROR\b|assert\w*\W.*\bfail|\bfail\w*\W.*\bassert", re.IGNORECASE)
PASS_LINE = re.compile(r"^TEST PASSED", re.MULTILINE)


def read_words(path):
    """Words of a list file, without comments and blank lines."""
    words = []
    for line in path.read_text().splitlines():
        line = re.sub(r"(#|//).*$", "", line).strip()
        if line:
            words.extend(shlex.split(line))
    return words


def parse_defines(words, source):
    defines = {}
    for word in words:
        if word.startswith("+define+"):
            for item in word[len("+define+"):].split("+"):
                if item:
                    name, _, value = item.partition("=")
                    defines[name] = value
        elif word == "-f" or word.endswith(".f"):
            continue
        else:
            raise ValueError(f"{source}: only +define+ lines expected, found {word}")
    return defines


def load_builds():
    """Shipped builds from rtl/build_*.f, extra ones from dv/scripts/builds.txt."""
    builds = {}
    for path in sorted(ROOT.glob("rtl/build_*.f")):
        name = path.stem[len("build_"):]
        words = [w for w in read_words(path)]
        kept = []
        skip = False
        for word in words:
            if skip:
                skip = False
                continue
            if word == "-f":
                skip = True
                continue
            kept.append(word)
        builds[name] = parse_defines(kept, path)
    table = ROOT / "dv/scripts/builds.txt"
    for line in table.read_text().splitlines():
        line = re.sub(r"#.*$", "", line).strip()
        if not line:
            continue
        name, base, *overrides = line.split()
        if base not in builds:
            raise ValueError(f"{table}: build {name} names unknown base {base}")
        defines = dict(builds[base])
        defines.update(parse_defines(overrides, table))
        builds[name] = defines
    return builds


def files_of(list_path, seen=None):
    """Every file a file list reaches, for the cache key."""
    seen = set() if seen is None else seen
    found = [list_path]
    words = read_words(list_path)
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 1
            nested = ROOT / words[index]
            if nested not in seen:
                seen.add(nested)
                found += files_of(nested, seen)
        elif word.startswith("+incdir+"):
            for folder in word[len("+incdir+"):].split("+"):
                if folder:
                    found += sorted((ROOT / folder).glob("*.svh"))
        elif not word.startswith(("+", "-")):
            found.append(ROOT / word)
        index += 1
    return found


def group_sources(obj, prefix):
    """Packs the generated C++ files of a Verilator build into groups of about GROUP_BYTES, largest first,
    each written as a file that includes its members. Returns the names of the group files, or a single name
    where everything fits in one group."""
    lists = ("VM_CLASSES_FAST", "VM_CLASSES_SLOW", "VM_SUPPORT_FAST", "VM_SUPPORT_SLOW")
    names = []
    current = None
    for line in (obj / f"{prefix}_classes.mk").read_text().splitlines():
        head = re.match(r"(\w+)\s*\+=\s*\\$", line)
        if head:
            current = head.group(1) if head.group(1) in lists else None
        elif not line.strip():
            current = None
        elif current:
            names += line.replace("\\", " ").split()
    if not names:
        raise RuntimeError(f"no generated C++ files listed in {obj / (prefix + '_classes.mk')}")
    sizes = {name: (obj / f"{name}.cpp").stat().st_size for name in names}
    groups = []
    for name in sorted(names, key=lambda name: -sizes[name]):
        for group in groups:
            if group[0] + sizes[name] <= GROUP_BYTES:
                group[0] += sizes[name]
                group[1].append(name)
                break
        else:
            groups.append([sizes[name], [name]])
    if len(groups) == 1:
        return [prefix]
    result = []
    for number, (_, members) in enumerate(groups):
        group = f"{prefix}__group_{number}"
        members.sort(key=names.index)
        (obj / f"{group}.cpp").write_text("".join(f'#include "{name}.cpp"\n' for name in members))
        result.append(group)
    return result


class Testbench:
    def __init__(self, folder, is_top):
        self.folder = folder
        self.is_top = is_top
        self.name = "top" if is_top else folder.name
        self.top = "tb_dh_mimo_top" if is_top else f"tb_{folder.name}"
        self.files = folder / "files.f"
        self.csrc = read_words(folder / "csrc.f") if (folder / "csrc.f").exists() else []
        self.defines = {}
        if (folder / "defines.f").exists():
            self.defines = parse_defines(read_words(folder / "defines.f"), folder / "defines.f")

    def tests(self):
        result = []
        for number, line in enumerate((self.folder / "tests.txt").read_text().splitlines(), 1):
            line = re.sub(r"#.*$", "", line).strip()
            if not line:
                continue
            words = shlex.split(line)
            build = DEFAULT_BUILD
            if words[0].startswith("@"):
                build = words.pop(0)[1:]
            if not words:
                raise ValueError(f"{self.folder}/tests.txt:{number}: no test name")
            result.append((words[0], build, words[1:]))
        return result


def load_known_failures():
    """Tests that fail for a listed known issue: label, then the reason."""
    known = {}
    path = ROOT / "dv/scripts/known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = re.sub(r"#.*$", "", line).strip()
            if line:
                label, _, reason = line.partition(" ")
                if not reason.strip():
                    raise ValueError(f"{path}: {label} has no reason")
                known[label] = reason.strip()
    return known


class Cores:
    """The machine's cores, shared by conversions, C++ compiles and test runs. Requests are served by rank
    (the build's place in the plan), then in order of arrival, so a large compile that waits for several
    cores is not passed by short runs."""

    def __init__(self, total):
        self.total = total
        self.free = total
        self.queue = []
        self.arrivals = itertools.count()
        self.condition = threading.Condition()

    @contextlib.contextmanager
    def hold(self, most, least=1, rank=0):
        ticket = (rank, next(self.arrivals))
        with self.condition:
            self.queue.append(ticket)
            while min(self.queue) != ticket or self.free < least:
                self.condition.wait()
            count = min(most, self.free)
            self.free -= count
            self.queue.remove(ticket)
            self.condition.notify_all()
        try:
            yield count
        finally:
            with self.condition:
                self.free += count
                self.condition.notify_all()


class Runner:
    def __init__(self, args):
        self.args = args
        self.build_root = ROOT / args.build_dir
        self.lock = threading.Lock()
        self.results = []
        self.compiles = {}
        self.runtime_locks = {}
        self.runtime_built = set()
        self.vltstd = None
        self.team_run = os.environ.get("TEAM_SIM_RUN", "")
        self.team_dpi = os.environ.get("TEAM_SIM_DPI", "")
        self.team_name = os.environ.get("TEAM_SIM_NAME", "")
        self.team_unit_run = os.environ.get("TEAM_SIM_UNIT_RUN", "")
        self.coverage_dir = Path(args.coverage).resolve() if args.coverage else None
        self.known = load_known_failures()
        self.cores = Cores(max(1, args.jobs))

    def report(self, name, passed, detail):
        # A listed known failure still runs and is shown, but does not fail the run
        reason = self.known.get(name.split(" [", 1)[0])
        with self.lock:
            if reason and not passed:
                self.results.append((name, None))
                print(f"KNOWN FAIL {name}{'  ' + detail if detail else ''}  known issue: {reason}", flush=True)
                return
            self.results.append((name, passed))
            state = "PASS" if passed else "FAIL"
            note = "  (listed as a known failure, but passed)" if reason else ""
            print(f"{state} {name}{'  ' + detail if detail else ''}{note}", flush=True)

    def run(self, command, log, timeout, cwd=ROOT):
        """Run a command in its own process group; returns (status, timed_out, CPU seconds of it and its
        children)."""
        with open(log, "w") as handle:
            handle.write("$ " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
            handle.flush()
            process = subprocess.Popen(
                [str(c) for c in command],
                cwd=cwd,
                stdin=subprocess.DEVNULL,
                stdout=handle,
                stderr=subprocess.STDOUT,
                start_new_session=True,
            )
            deadline = time.monotonic() + timeout
            pause = 0.01
            while True:
                pid, status, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    process.returncode = os.waitstatus_to_exitcode(status)
                    return process.returncode, False, usage.ru_utime + usage.ru_stime
                if time.monotonic() > deadline:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    return -1, True, 0.0
                time.sleep(pause)
                pause = min(0.2, pause * 2)

    def define_words(self, defines):
        """Build macros and the project's include folder, for both simulators."""
        words = [f"+define+{name}={value}" if value else f"+define+{name}" for name, value in defines.items()]
        return words + [f"+incdir+{INCLUDE_DIR}"]

    def log_build(self, bench, build, simulator, phases):
        """One line per build on the console and in build_times.tsv beside the builds: wall and CPU seconds
        of the conversion and of the C++ compile, and the cores the compile had."""
        text = "  ".join(f"{name} {wall:.0f} s (CPU {cpu:.0f} s)" for name, wall, cpu in phases["steps"])
        with self.lock:
            print(f"BUILD {bench.name}@{build} [{simulator}] {text}, {phases['cores']} cores", flush=True)
            with open(self.build_root / "build_times.tsv", "a") as handle:
                cells = [f"{wall:.1f}\t{cpu:.1f}" for _, wall, cpu in phases["steps"]]
                handle.write(f"{bench.name}\t{build}\t{simulator}\t" + "\t".join(cells) + f"\t{phases['cores']}\n")

    def key_of(self, bench, defines, simulator, extra):
        digest = hashlib.sha256()
        for path in files_of(bench.files) + [ROOT / c for c in bench.csrc]:
            digest.update(str(path).encode())
            digest.update(path.read_bytes() if path.exists() else b"missing")
        digest.update(repr((sorted(defines.items()), simulator, extra)).encode())
        return digest.hexdigest()

    def build_dpi(self, bench, defines, work):
        """C model objects and a shared library, compiled with the build's macros."""
        if not bench.csrc:
            return [], None
        if self.vltstd is None:
            root = subprocess.run(
                ["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True, check=True
            ).stdout.strip()
            self.vltstd = Path(root) / "include" / "vltstd"
        objects = []
        flags = ["-O2", "-std=gnu11", "-fPIC", f"-I{self.vltstd}"] + [
            f"-D{name}={value}" if value else f"-D{name}" for name, value in defines.items()
        ]
        for source in bench.csrc:
            source_path = ROOT / source
            flags.append(f"-I{source_path.parent}")
        for source in bench.csrc:
            target = work / (Path(source).stem + ".o")
            status, _, _ = self.run(["cc", *flags, "-c", ROOT / source, "-o", target], work / "cc.log", 300)
            if status != 0:
                raise RuntimeError(f"C compile of {source} failed, see {work / 'cc.log'}")
            objects.append(target)
        library = work / "libdpi.so"
        status, _, _ = self.run(["cc", "-shared", "-o", library, *objects], work / "ld.log", 300)
        if status != 0:
            raise RuntimeError(f"DPI library link failed, see {work / 'ld.log'}")
        return objects, library

    def cxx_level(self, bench, build):
        return CXX_OPT.get(f"{bench.name}@{build}", CXX_OPT.get(bench.name, CXX_OPT_DEFAULT))

    def verilator_options(self, bench, build):
        """Options of a Verilator build; one build serves both the tests and the coverage figure."""
        level = self.cxx_level(bench, build)
        options = [
            "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique", "--x-assign", "unique",
            "--output-split", str(OUTPUT_SPLIT), "--output-split-cfuncs", str(OUTPUT_SPLIT),
        ]
        if self.coverage_dir:
            options += ["--coverage-line", "--coverage-user"]
        return options + ["-CFLAGS", level]

    def compile(self, bench, build, simulator, rank=0):
        """Build once per (testbench, build, simulator); returns a dict with what a run needs."""
        defines = dict(self.builds[build])
        defines.update(bench.defines)
        work = self.build_root / bench.name / build / simulator
        options = self.verilator_options(bench, build) if simulator == "verilator" else self.team_command(bench)
        key = self.key_of(bench, defines, simulator, options)
        stamp = work / "stamp"
        info = {"work": work, "defines": defines}
        if simulator == "verilator":
            info["binary"] = work / "obj" / "sim"
            if stamp.exists() and stamp.read_text() == key and info["binary"].exists():
                return info
            if work.exists():
                shutil.rmtree(work)
            work.mkdir(parents=True)
            with self.cores.hold(1, rank=rank):
                objects, _ = self.build_dpi(bench, defines, work)

                # Conversion, on one core
                command = [
                    "verilator", "--cc", "--exe", "--main", "--top-module", bench.top, "-Mdir", work / "obj",
                    "-o", "sim", *self.verilator_options(bench, build), *self.define_words(defines),
                    "-f", bench.files, *objects,
                ]
                started = time.monotonic()
                status, timed_out, cpu = self.run(command, work / "build.log", self.args.compile_timeout)
                steps = [("convert", time.monotonic() - started, cpu)]
                if status != 0:
                    raise RuntimeError(f"build {'timed out' if timed_out else 'failed'}, see {work / 'build.log'}")

            # C++ compile, over as many cores as the groups of generated files can use
            level = self.cxx_level(bench, build)
            (work / "obj" / "runner.mk").write_text(EXTRA_MAKEFILE)
            groups = group_sources(work / "obj", f"V{bench.top}")
            command = [
                os.environ.get("MAKE", "make"), "-C", work / "obj", "-f", f"V{bench.top}.mk", "-f", "runner.mk",
                f"OPT_FAST={level}", f"OPT_SLOW={level}", f"OPT_GLOBAL={level}",
            ]
            sources = len(groups)
            if sources == 1:
                # Verilator's own single-file build, which needs no precompiled header
                command.append("VM_PARALLEL_BUILDS=0")
            else:
                command += [f"VM_CLASSES_FAST={' '.join(groups)}", "VM_CLASSES_SLOW=", "VM_SUPPORT_FAST=",
                            "VM_SUPPORT_SLOW="]
            # Verilator's runtime, and a mutant's unchanged modules, compile the same in every build
            cached = shutil.which("ccache") is not None
            if cached:
                command.append("OBJCACHE=ccache")
            runtime_wall, runtime_cpu = self.build_runtime(command, work, level, rank) if cached else (0.0, 0.0)
            most = max(1, min(self.cores.total, sources))
            least = min(most, max(1, self.cores.total // 2)) if sources >= HEAVY_FILES else 1
            with self.cores.hold(most, least=least, rank=rank) as cores:
                started = time.monotonic()
                status, timed_out, cpu = self.run(
                    command + ["-j", str(cores)], work / "compile.log", self.args.compile_timeout
                )
                steps.append(("compile", time.monotonic() - started + runtime_wall, cpu + runtime_cpu))
            if status != 0 or not info["binary"].exists():
                raise RuntimeError(f"build {'timed out' if timed_out else 'failed'}, see {work / 'compile.log'}")
            self.log_build(bench, build, simulator, {"steps": steps, "cores": cores})
            self.keep_only_binary(work / "obj", info["binary"])
        else:
            if stamp.exists() and stamp.read_text() == key:
                info["library"] = work / "libdpi.so" if bench.csrc else None
                return info
            if work.exists():
                shutil.rmtree(work)
            work.mkdir(parents=True)
            _, info["library"] = self.build_dpi(bench, defines, work)
        stamp.write_text(key)
        if simulator != "verilator":
            info["library"] = work / "libdpi.so" if bench.csrc else None
        return info

    def build_runtime(self, command, work, level, rank):
        """Verilator's runtime objects, the same in every build of one optimization level: the first build of
        a level compiles them alone while the others wait, so that those take them from the compiler cache
        rather than compile them at the same time. Returns wall and CPU seconds; a failure shows in the
        compile that follows."""
        with self.lock:
            lock = self.runtime_locks.setdefault(level, threading.Lock())
        with lock:
            if level in self.runtime_built:
                return 0.0, 0.0
            with self.cores.hold(1, rank=rank):
                started = time.monotonic()
                status, _, cpu = self.run(command + ["runtime"], work / "runtime.log", self.args.compile_timeout)
            if status == 0:
                self.runtime_built.add(level)
            return time.monotonic() - started, cpu

    @staticmethod
    def keep_only_binary(obj, binary):
        """Delete a linked build's generated C++, objects and precompiled headers (about 180 MB a build,
        6 GB over a CI run); the stamp and the binary decide whether a build is reused."""
        for path in obj.iterdir():
            if path != binary:
                shutil.rmtree(path) if path.is_dir() else path.unlink()

    def team_command(self, bench):
        return self.team_run if bench.is_top else self.team_unit_run

    def seed_of(self, label):
        return zlib.crc32(label.encode()) % 1000000 + 1

    def run_test(self, bench, name, build, plusargs, simulator, info, rank=0):
        label = f"{bench.name}/{name}" + (f"@{build}" if build != DEFAULT_BUILD else "")
        label += f" [{simulator}]"
        seed = self.seed_of(f"{bench.name}/{name}/{build}")
        log_dir = info["work"] / "logs"
        log_dir.mkdir(parents=True, exist_ok=True)
        log = log_dir / f"{name}.log"
        if simulator == "verilator":
            command = [info["binary"], "+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs]
            if self.coverage_dir:
                self.coverage_dir.mkdir(parents=True, exist_ok=True)
                data = self.coverage_dir / f"{bench.name}__{build}__{name}.dat"
                data.unlink(missing_ok=True)
                command.append(f"+verilator+coverage+file+{data}")
        else:
            fields = {
                "top": bench.top,
                "seed": str(seed),
                "cache": str(info["work"] / "cache"),
                "defines": " ".join(self.define_words(info["defines"])),
                "files": str(bench.files),
                "dpi": self.team_dpi.format(lib=str(info["library"])[:-3]) if info.get("library") else "",
                "plusargs": " ".join(shlex.quote(p) for p in plusargs),
            }
            command = shlex.split(self.team_command(bench).format(**fields))
        # The team simulator compiles at every run, so its runs get their own limit
        timeout = self.args.timeout if simulator == "verilator" else self.args.team_timeout
        with self.cores.hold(1, rank=rank):
            started = time.monotonic()
            status, timed_out, _ = self.run(command, log, timeout)
        elapsed = time.monotonic() - started
        text = log.read_text(errors="replace")
        body = text.split("\n", 1)[1] if "\n" in text else ""
        problems = []
        if timed_out:
            problems.append(f"time-out after {timeout} s")
        elif status != 0:
            problems.append(f"exit status {status}")
        if not PASS_LINE.search(body):
            problems.append("no TEST PASSED line")
        bad = [line for line in body.splitlines() if FAIL_LINE.search(line)]
        if bad:
            problems.append(f"error line: {bad[0].strip()[:160]}")
        shown = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
        detail = f"({elapsed:.1f} s)" if not problems else f"({'; '.join(problems)}; log {shown})"
        self.report(label, not problems, detail)

    def main(self):
        self.builds = load_builds()
        benches = []
        for folder in sorted((ROOT / self.args.unit_dir).glob("*")):
            if (folder / "tests.txt").exists():
                benches.append(Testbench(folder, False))
        if (ROOT / self.args.top_dir / "tests.txt").exists():
            benches.append(Testbench(ROOT / self.args.top_dir, True))
        if self.args.only:
            benches = [b for b in benches if re.search(self.args.only, b.name)]

        simulators_top = ["verilator"]
        if self.args.team_sim:
            if not self.team_run or not self.team_name:
                print("ERROR: the team simulator's command is not set (TEAM_SIM_RUN)", flush=True)
                return 1
            simulators_top.append(self.team_name)

        plan = {}
        for bench in benches:
            try:
                tests = bench.tests()
            except (OSError, ValueError) as error:
                self.report(f"{bench.name}/tests.txt", False, str(error))
                continue
            for name, build, plusargs in tests:
                if self.args.filter and not re.search(self.args.filter, f"{bench.name}/{name}"):
                    continue
                unit_simulators = ["verilator"]
                moved = TEAM_SIM_UNITS.get(f"{bench.name}@{build}")
                if not bench.is_top and moved and self.team_unit_run and self.team_name:
                    unit_simulators = [self.team_name]
                    print(f"NOT RUN {bench.name}/{name}@{build} [verilator] ({moved})", flush=True)
                for simulator in simulators_top if bench.is_top else unit_simulators:
                    if bench.is_top and simulator == "verilator" and build in VERILATOR_TOP_SKIP:
                        label = f"{bench.name}/{name}@{build}"
                        print(f"NOT RUN {label} [verilator] ({VERILATOR_TOP_SKIP[build]})", flush=True)
                        continue
                    if bench.is_top and simulator != "verilator" and build == DEFAULT_BUILD \
                            and name not in TEAM_SIM_TOP_DEFAULT:
                        print(f"NOT RUN {bench.name}/{name} [{simulator}] ({TEAM_SIM_TOP_SKIP})", flush=True)
                        continue
                    plan.setdefault((bench, build, simulator), []).append((name, plusargs))
        # Longest first: the Verilator top-level builds, the heavy unit benches, the team simulator's runs
        # (which compile at every run), then the other unit benches. Within each group the estimate of a
        # build's work is the size of its sources, scaled by the antennas, survivors and candidates it unrolls.
        def cost(item):
            bench, build, simulator = item[0]
            defines = dict(self.builds.get(build, {}))
            defines.update(bench.defines)
            size = sum(path.stat().st_size for path in files_of(bench.files) if path.exists())
            scale = 1.0
            for name, default in (("DH_N_ANT", 4), ("DH_K_MAX", 12), ("DH_N_CAND", 16)):
                try:
                    scale *= int(defines.get(name, default)) / default
                except ValueError:
                    pass
            if bench.is_top and simulator == "verilator":
                return (0, -size * scale)
            if bench.is_top:
                return (2, -size * len(item[1]))
            return (1 if bench.name in HEAVY_BENCHES else 3, -size * scale)

        plan = dict(sorted(plan.items(), key=cost))

        with ThreadPoolExecutor(max_workers=len(plan) or 1) as compile_pool, \
                ThreadPoolExecutor(max_workers=4 * self.cores.total) as run_pool:
            def compile_and_queue(rank, bench, build, simulator, tests):
                try:
                    if build not in self.builds:
                        raise RuntimeError(f"unknown build {build}")
                    if simulator == "verilator" and shutil.which("verilator") is None:
                        raise RuntimeError("verilator not found")
                    info = self.compile(bench, build, simulator, rank)
                except (OSError, RuntimeError, subprocess.SubprocessError) as error:
                    for name, _ in tests:
                        label = f"{bench.name}/{name}" + (f"@{build}" if build != DEFAULT_BUILD else "")
                        self.report(f"{label} [{simulator}]", False, f"({error})")
                    return []
                return [
                    run_pool.submit(self.run_test, bench, name, build, plusargs, simulator, info, rank)
                    for name, plusargs in tests
                ]

            compile_futures = [
                compile_pool.submit(compile_and_queue, rank, bench, build, simulator, tests)
                for rank, ((bench, build, simulator), tests) in enumerate(plan.items())
            ]
            for future in compile_futures:
                for run_future in future.result():
                    run_future.result()

        passed = sum(1 for _, ok in self.results if ok)
        known = sum(1 for _, ok in self.results if ok is None)
        failed = len(self.results) - passed - known
        if self.args.results:
            path = Path(self.args.results)
            path.parent.mkdir(parents=True, exist_ok=True)
            states = {True: "PASS", False: "FAIL", None: "KNOWN"}
            path.write_text("".join(f"{states[ok]} {name}\n" for name, ok in self.results))
        if not self.args.no_summary:
            if known:
                print(f"{known} known failures (dv/scripts/known_failures.txt)")
            print(f"{passed} passed, {failed} failed")
        if not self.results:
            print("ERROR: no test ran", flush=True)
            return 1
        return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per test")
    parser.add_argument("--team-timeout", type=int, default=900, help="wall-clock seconds per team simulator run")
    parser.add_argument("--compile-timeout", type=int, default=3600)
    parser.add_argument("--build-dir", default="build/sim")
    parser.add_argument("--unit-dir", default="dv/unit", help="folder of the unit testbenches")
    parser.add_argument("--top-dir", default="dv/tb", help="folder of the top-level testbench")
    parser.add_argument("--only", help="regular expression on testbench names")
    parser.add_argument("--filter", help="regular expression on testbench/test")
    parser.add_argument("--team-sim", action="store_true", help="also run the top-level tests in the team simulator")
    parser.add_argument("--results", help="write PASS/FAIL lines here")
    parser.add_argument("--no-summary", action="store_true", help="leave out the closing count")
    parser.add_argument("--coverage", metavar="DIR", help="build with line, branch and user coverage, data to DIR")
    args = parser.parse_args()
    sys.exit(Runner(args).main())


if __name__ == "__main__":
    main()

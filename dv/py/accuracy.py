"""Detection accuracy of the detector against its floating-point model and exhaustive ML.

  ser         SNR where the floating-point model reaches SER 1e-2, then the detector's SER there
  ml          16-QAM SER curves of exhaustive ML and the detector, gap at SER 1e-2
  ablation    16-QAM gap to exhaustive ML of the floating-point model with search changes
  smoke-gen   small high-SNR stimulus and floating-point decisions for the CI check
  smoke-check bit-exact model decisions of that stimulus against the floating-point ones

The detector runs either as RTL in the accuracy harness (backend rtl, every beat checked against the
bit-exact model by the harness) or as the bit-exact C model alone (backend cmodel). Symbol errors are
counted per stream and vector from the LLR signs, against the transmitted symbols. A harness that reports
a mismatch fails the run, but its complete output still counts, so the figure is kept beside the failure.

The ml command works through the channel sets in batches, every grid point for each batch, and saves the
errors per set after every batch (ml_BACKEND_errors.npz in the work folder). With --resume a run that
was stopped goes on from the last saved batch, so a stopped run still leaves a gap over whole sets.
--references takes the ML and floating-point errors from such files of earlier runs (same seed and set
size) for the sets and SNR points they hold, as these do not depend on the detector.

The ablation command runs the floating-point model alone, once per variant, on the ml command's seed.
A variant is "baseline" or search changes joined by "+": the names of dh_float_model.ABLATIONS, kN for a
list of N survivors, and t1=, t2= or tb= for a register value. It saves the errors per variant, set and
point (ablation_errors.npz in the work folder) and computes only what that file lacks.
"""
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import argparse  # noqa: E402
import math  # noqa: E402
import multiprocessing  # noqa: E402
import subprocess  # noqa: E402
import sys  # noqa: E402
import time  # noqa: E402
from pathlib import Path  # noqa: E402

import numpy as np  # noqa: E402

import dh_channel  # noqa: E402
import dh_float_model  # noqa: E402
import dh_ml  # noqa: E402
import dh_stimulus  # noqa: E402
from dh_channel import N_ANT, MOD_NAMES, QPSK, QAM16, QAM64, QAM256  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]

# Targets of the requirements
TARGET_SER = 1e-2
TARGET_RELATIVE = 0.10
TARGET_ML_GAP_DB = 0.5

# Vectors for a +/-5% relative 95% interval on SER 1e-2: (1.96 / 0.05)^2 symbol errors
CONFIDENCE_Z = 1.96
RELATIVE_HALF_WIDTH = 0.05
REQUIRED_ERRORS = math.ceil((CONFIDENCE_Z / RELATIVE_HALF_WIDTH) ** 2)
VECTORS_PER_SET = 2048
SER_SETS = math.ceil(REQUIRED_ERRORS / (TARGET_SER * N_ANT * VECTORS_PER_SET))

# Register reset values (interface specification, registers)
CONFIG = {"k": 12, "t1": 3277, "t2": 4915, "tb": 1872, "clip": 31}

# Search starts and the ML grid
SEARCH_START_DB = {QPSK: 12.0, QAM16: 20.0, QAM64: 27.0, QAM256: 34.0}
ML_GRID_DB = [18.0, 18.5, 19.0, 19.5, 20.0, 20.5, 21.0, 21.5, 22.0]
ML_SETS = 16
ML_BATCH = 6

# Ablation of the 16-QAM gap: the sets and grid of the C model's 0.55 dB figure
ABLATION_SETS = 114
ABLATION_GRID_DB = [20.0, 20.5, 21.0, 21.5, 22.0]
ABLATION_BATCH = 12
ABLATION_VARIANTS = ",".join([
    "baseline", "shrink_levels", "no_sizing", "shrink_levels+keep_edges", "shrink_levels+k16",
    "shrink_levels+unbiased", "shrink_levels+unbiased+k16", "shrink_levels+unbiased+keep_edges",
    "shrink_levels+unbiased+keep_edges+k16", "grow_all", "no_shrink", "shrink_levels+root_no_sizing",
    "shrink_levels+root_no_shrink", "shrink_levels+root_grow_all", "shrink_levels+unbiased+root_no_shrink",
    "shrink_levels+centre_unbiased", "shrink_levels+unbiased+centre_unbiased", "shrink_one_axis",
    "shrink_levels+root_shrink_one_point", "centre_unbiased", "unbiased+centre_unbiased"])

# CI smoke check: mixed modulations, one set at high SNR and one where the 256-QAM stream often errs
SMOKE_MODULATION = [QAM16, QAM64, QPSK, QAM256]
SMOKE_SNR_DB = [34.0, 24.0]
SMOKE_VECTORS = 192
SMOKE_MIN_AGREEMENT = 0.99

BOOTSTRAP_SEED = 20261224
BOOTSTRAP_SAMPLES = 2000


def symbol_errors(result, channel_set):
    return int(np.sum((result["level_i"] != channel_set.level_i) | (result["level_q"] != channel_set.level_q)))


def float_errors(job):
    seed, set_index, snr_db, modulation = job
    channel_set = dh_channel.make_set(seed, set_index, snr_db, modulation, VECTORS_PER_SET)
    return symbol_errors(dh_float_model.detect_set(channel_set, CONFIG), channel_set)


def parse_variant(variant):
    """Configuration, list limit and search changes of a floating-point model variant."""
    config = dict(CONFIG)
    k_max = CONFIG["k"]
    ablation = []
    for change in variant.split("+"):
        if change == "baseline":
            continue
        if change.startswith("k") and change[1:].isdigit():
            config["k"] = k_max = int(change[1:])
        elif change.split("=")[0] in ("t1", "t2", "tb") and change.split("=")[-1].isdigit():
            config[change.split("=")[0]] = int(change.split("=")[1])
        elif change in dh_float_model.ABLATIONS:
            ablation.append(change)
        else:
            raise ValueError(f"unknown search change {change} in variant {variant}")
    return config, k_max, tuple(ablation)


def variant_errors(job):
    """Symbol errors of one set at one SNR for exhaustive ML ("ml") or a floating-point model variant."""
    seed, set_index, snr_db, modulation, variant = job
    channel_set = dh_channel.make_set(seed, set_index, snr_db, modulation, VECTORS_PER_SET)
    if variant == "ml":
        return symbol_errors(dh_ml.detect_set(channel_set), channel_set)
    config, k_max, ablation = parse_variant(variant)
    result = dh_float_model.detect_set(channel_set, config, k_max=k_max, ablation=ablation)
    return symbol_errors(result, channel_set)


def ml_errors(job):
    seed, set_index, snr_db, modulation = job
    channel_set = dh_channel.make_set(seed, set_index, snr_db, modulation, VECTORS_PER_SET)
    return symbol_errors(dh_ml.detect_set(channel_set), channel_set)


class Backend:
    """The detector under measurement: RTL in the harness or the C model alone."""

    def __init__(self, kind, binary, work, jobs):
        self.kind = kind
        self.binary = Path(binary)
        self.work = Path(work)
        self.jobs = jobs
        self.cycles = 0
        self.vectors = 0
        self.beats_checked = 0
        self.mismatches = 0
        self.failures = []
        if not self.binary.exists():
            raise RuntimeError(f"{self.kind} binary {self.binary} is missing")

    def errors(self, seed, indices, snr_db, modulation, label):
        """Symbol errors of each channel set (seed, index) of indices at one SNR."""
        self.work.mkdir(parents=True, exist_ok=True)
        indices = np.asarray(indices)
        groups = [list(group) for group in np.array_split(indices, min(self.jobs, len(indices))) if len(group)]
        processes = []
        for number, group in enumerate(groups):
            channel_sets = [dh_channel.make_set(seed, int(index), snr_db, modulation, VECTORS_PER_SET) for index in group]
            stem = self.work / f"{label}_job{number}"
            tags = dh_stimulus.write_stimulus(f"{stem}.stim", channel_sets, CONFIG)
            if self.kind == "rtl":
                command = [str(self.binary), f"+stim={stem}.stim", f"+out={stem}.out"]
            else:
                command = [str(self.binary), f"{stem}.stim", f"{stem}.out"]
            log = open(f"{stem}.log", "w")
            processes.append((subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT), log, stem, channel_sets,
                              tags, group))
        per_set = []
        problems = []
        for process, log, stem, channel_sets, tags, group in processes:
            status = process.wait()
            log.close()
            text = Path(f"{stem}.log").read_text(errors="replace")
            failure = []
            if status != 0:
                failure.append(f"exit status {status}")
            if self.kind == "rtl":
                if "TEST PASSED" not in text:
                    failure.append("the harness did not pass")
                for line in text.splitlines():
                    if line.startswith("MEASURE accuracy_harness"):
                        fields = dict(word.split("=") for word in line.split()[2:])
                        self.cycles += int(fields["cycles"])
                        self.beats_checked += int(fields["beats_checked"])
                        self.mismatches += int(fields["mismatches"])
            if failure:
                sets_named = ", ".join(str(index) for index in group)
                errors_logged = [line for line in text.splitlines() if line.startswith("ERROR")][:4]
                self.failures.append(f"{stem} (seed {seed}, sets {sets_named}, {snr_db:g} dB): "
                                     f"{', '.join(failure)}; {' | '.join(errors_logged)}")
                print(f"ERROR: {self.failures[-1]}", flush=True)
            if not Path(f"{stem}.out").exists():
                problems.append(f"{stem}: no output file")
                continue
            results = dh_stimulus.read_results(f"{stem}.out")
            problems += [f"{stem}: {problem}" for problem in dh_stimulus.check_results(results, channel_sets, tags)]
            if problems:
                continue
            level_i, level_q = dh_stimulus.hard_decisions(results["llr"], modulation)
            start = 0
            for channel_set in channel_sets:
                part = slice(start, start + channel_set.vectors)
                per_set.append(int(np.sum((level_i[part] != channel_set.level_i) | (level_q[part] != channel_set.level_q))))
                start += channel_set.vectors
            self.vectors += start
        if problems:
            raise RuntimeError("; ".join(problems))
        return np.array(per_set)


def ser_of(errors, sets):
    return float(np.sum(errors)) / (sets * VECTORS_PER_SET * N_ANT)


def wilson(errors, trials, z=CONFIDENCE_Z):
    p = errors / trials
    centre = (p + z * z / (2 * trials)) / (1 + z * z / trials)
    half = z * math.sqrt(p * (1 - p) / trials + z * z / (4 * trials * trials)) / (1 + z * z / trials)
    return centre - half, centre + half


def t_quantile(df):
    """Two-sided 95% Student t quantile (Cornish-Fisher expansion, within 0.2% for df >= 3)."""
    z = CONFIDENCE_Z
    return z + (z**3 + z) / (4 * df) + (5 * z**5 + 16 * z**3 + 3 * z) / (96 * df * df)


def batch_interval(per_set_errors):
    """95% interval of the SER from the spread between channel sets (errors cluster within a set)."""
    rates = np.asarray(per_set_errors, dtype=float) / (VECTORS_PER_SET * N_ANT)
    half = t_quantile(len(rates) - 1) * rates.std(ddof=1) / math.sqrt(len(rates))
    return rates.mean() - half, rates.mean() + half


def bootstrap(statistic, sets):
    """95% percentile interval of statistic(set indices) over resampled channel sets, and the number of
    resamples where it is undefined (left out)."""
    rng = np.random.default_rng(BOOTSTRAP_SEED)
    values = np.array([statistic(rng.integers(0, sets, sets)) for _ in range(BOOTSTRAP_SAMPLES)])
    finite = values[np.isfinite(values)]
    return float(np.percentile(finite, 2.5)), float(np.percentile(finite, 97.5)), len(values) - len(finite)


def find_float_snr(pool, modulation, seed, sets):
    """SNR (dB) where the floating-point model's SER crosses TARGET_SER, by bracketing and regula falsi on
    log10(SER), with the same channel sets and noise at every SNR."""
    cache = {}

    def evaluate(snr_db):
        snr_db = round(snr_db, 4)
        if snr_db not in cache:
            errors = np.array(pool.map(float_errors, [(seed, index, snr_db, [modulation] * N_ANT)
                                                      for index in range(sets)]))
            cache[snr_db] = errors
            print(f"  float model {MOD_NAMES[modulation]} {snr_db:7.3f} dB: SER {ser_of(errors, sets):.5f}", flush=True)
        return ser_of(cache[snr_db], sets)

    def log_ser(value):
        return math.log10(max(value, 0.5 / (sets * VECTORS_PER_SET * N_ANT)))

    low = SEARCH_START_DB[modulation]
    low_ser = evaluate(low)
    step = 2.0
    if low_ser > TARGET_SER:
        high = low + step
        while evaluate(high) > TARGET_SER:
            low, high = high, high + step
    else:
        high = low
        low = high - step
        while evaluate(low) <= TARGET_SER:
            high, low = low, low - step
    # Stop once the SER at the point is within 1% of the target; the curve is a step function of the
    # error count, so a tighter search only chases single errors.
    target = math.log10(TARGET_SER)
    for _ in range(8):
        a, b = log_ser(evaluate(low)), log_ser(evaluate(high))
        guess = round(low + (a - target) / (a - b) * (high - low), 2)
        ser = evaluate(guess)
        if abs(ser / TARGET_SER - 1) <= 0.01 or high - low < 0.02:
            return guess, cache[round(guess, 4)]
        if ser > TARGET_SER:
            low = guess
        else:
            high = guess
    return guess, cache[round(guess, 4)]


def command_ser(args):
    backend = Backend(args.backend, args.binary, args.work, args.jobs)
    modulations = [{"16qam": QAM16, "64qam": QAM64, "256qam": QAM256, "qpsk": QPSK}[name]
                   for name in args.modulations.split(",")]
    sets = args.sets or SER_SETS
    symbols = sets * VECTORS_PER_SET * N_ANT
    label = backend.kind
    print(f"SER at the floating-point model's 1e-2 point, backend {label}: {sets} channel sets of "
          f"{VECTORS_PER_SET} vectors ({symbols} symbols, expected {TARGET_SER * symbols:.0f} errors >= "
          f"{REQUIRED_ERRORS} for a +/-{RELATIVE_HALF_WIDTH:.0%} 95% binomial interval), seed "
          f"SEED_ACCURACY={dh_channel.SEED_ACCURACY}")
    failures = []
    with multiprocessing.Pool(args.jobs) as pool:
        for modulation in modulations:
            name = MOD_NAMES[modulation]
            started = time.time()
            snr_db, float_per_set = find_float_snr(pool, modulation, dh_channel.SEED_ACCURACY, sets)
            float_ser = ser_of(float_per_set, sets)
            print(f"MEASURE float_snr_at_ser_1e-2 {name} = {snr_db:.2f} dB (float SER there {float_ser:.5f})")
            dut_per_set = backend.errors(dh_channel.SEED_ACCURACY, range(sets), snr_db, [modulation] * N_ANT,
                                         f"ser_{name}")
            dut_ser = ser_of(dut_per_set, sets)
            relative = (dut_ser - float_ser) / float_ser
            low, high = wilson(int(np.sum(dut_per_set)), symbols)
            batch_low, batch_high = batch_interval(dut_per_set)
            float_low, float_high = batch_interval(float_per_set)

            def relative_of(index):
                total = np.sum(float_per_set[index])
                return (np.sum(dut_per_set[index]) - total) / total if total else np.nan

            rel_low, rel_high, _ = bootstrap(relative_of, sets)
            passed = abs(relative) <= TARGET_RELATIVE
            print(f"MEASURE {label}_ser {name} = {dut_ser:.5f} ({int(np.sum(dut_per_set))} errors in {symbols} symbols)"
                  f" at {snr_db:.2f} dB")
            print(f"MEASURE {label}_ser_interval_95 {name} binomial = [{low:.5f}, {high:.5f}] "
                  f"(+/-{(high - low) / 2 / dut_ser:.1%}), between sets = [{batch_low:.5f}, {batch_high:.5f}]")
            print(f"MEASURE float_ser {name} = {float_ser:.5f} ({int(np.sum(float_per_set))} errors), between sets "
                  f"[{float_low:.5f}, {float_high:.5f}]")
            print(f"MEASURE {label}_vs_float_relative {name} = {relative:+.2%} (paired 95% interval over sets "
                  f"[{rel_low:+.2%}, {rel_high:+.2%}]), target |difference| <= {TARGET_RELATIVE:.0%}: "
                  f"{'met' if passed else 'MISSED'} ({time.time() - started:.0f} s)")
            if not passed:
                failures.append(f"{name} {relative:+.2%}")
    report_harness(backend)
    if backend.failures:
        failures.append(f"{len(backend.failures)} harness runs failed")
    verdict = "PASSED" if not failures else "FAILED"
    print(f"TEST {verdict} (backend {label}, SER within {TARGET_RELATIVE:.0%} of the floating-point model"
          f"{': missed ' + ', '.join(failures) if failures else ''})")
    return 0 if not failures else 1


def report_harness(backend):
    if backend.kind == "rtl":
        print(f"MEASURE rtl_harness vectors={backend.vectors} beats_checked_against_c_model={backend.beats_checked} "
              f"mismatches={backend.mismatches} cycles={backend.cycles}")
    for failure in backend.failures:
        print(f"ERROR: {failure}")


def crossing(snrs, sers):
    """SNR where the curve first falls to TARGET_SER, linear in log10(SER) between grid points."""
    target = math.log10(TARGET_SER)
    for index in range(len(snrs) - 1):
        if sers[index] > TARGET_SER >= sers[index + 1]:
            a = math.log10(sers[index])
            b = math.log10(max(sers[index + 1], 1e-9))
            return snrs[index] + (a - target) / (a - b) * (snrs[index + 1] - snrs[index])
    return float("nan")


def command_ml(args):
    backend = Backend(args.backend, args.binary, args.work, args.jobs)
    label = backend.kind
    modulation = [QAM16] * N_ANT
    sets = args.sets or ML_SETS
    grid = [float(value) for value in args.grid.split(",")] if args.grid else ML_GRID_DB
    batch = args.batch or ML_BATCH
    saved = Path(args.work) / f"ml_{label}_errors.npz"
    names = ("ml", label, "float")
    errors = {name: np.zeros((len(grid), 0), dtype=np.int64) for name in names}
    if args.resume and saved.exists():
        stored = np.load(saved)
        if (int(stored["seed"]) != dh_channel.SEED_ML or list(stored["grid"]) != grid
                or int(stored["vectors_per_set"]) != VECTORS_PER_SET):
            raise RuntimeError(f"{saved} holds another seed, grid or set size")
        errors = {name: stored[name][:, :sets] for name in names}
    done = errors["ml"].shape[1]
    known = {}
    for reference in args.references.split(",") if args.references else []:
        stored = np.load(reference)
        if int(stored["seed"]) != dh_channel.SEED_ML or int(stored["vectors_per_set"]) != VECTORS_PER_SET:
            raise RuntimeError(f"{reference} holds another seed or set size")
        for row, snr_db in enumerate(stored["grid"]):
            for index in range(stored["ml"].shape[1]):
                known[(float(snr_db), index)] = (int(stored["ml"][row, index]), int(stored["float"][row, index]))
    print(f"16-QAM SER curves, backend {label}: {sets} channel sets of {VECTORS_PER_SET} vectors per point "
          f"({sets * VECTORS_PER_SET * N_ANT} symbols), grid {grid} dB, seed SEED_ML={dh_channel.SEED_ML}, the same "
          f"channels and noise at every SNR, batches of {batch} sets{f', {done} sets resumed' if done else ''}")

    def point(name, index=None):
        chosen = errors[name] if index is None else errors[name][:, index]
        return crossing(grid, [np.sum(row) / (chosen.shape[1] * VECTORS_PER_SET * N_ANT) for row in chosen])

    def gap_interval():
        return bootstrap(lambda index: point(label, index) - point("ml", index), errors["ml"].shape[1])

    run_started = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        for first in range(done, sets, batch):
            started = time.time()
            indices = list(range(first, min(first + batch, sets)))
            columns = {name: [] for name in names}
            for snr_db in grid:
                jobs = [(dh_channel.SEED_ML, index, snr_db, modulation) for index in indices
                        if (snr_db, index) not in known]
                computed = dict(zip([job[1] for job in jobs], zip(pool.map(ml_errors, jobs), pool.map(float_errors, jobs))))
                references = [known.get((snr_db, index)) or computed[index] for index in indices]
                columns["ml"].append([pair[0] for pair in references])
                columns["float"].append([pair[1] for pair in references])
                columns[label].append(backend.errors(dh_channel.SEED_ML, indices, snr_db, modulation,
                                                     f"ml_{snr_db:g}_sets{first}"))
            for name in names:
                errors[name] = np.concatenate([errors[name], np.array(columns[name], dtype=np.int64)], axis=1)
            np.savez(saved, seed=dh_channel.SEED_ML, grid=np.array(grid), vectors_per_set=VECTORS_PER_SET,
                     **errors)
            count = errors["ml"].shape[1]
            low, high, _ = gap_interval() if count > 1 else (np.nan, np.nan, 0)
            print(f"  sets {first} to {indices[-1]} done ({time.time() - started:.0f} s, {count} of {sets}): gap "
                  f"{point(label) - point('ml'):.3f} dB, 95% interval [{low:.3f}, {high:.3f}] dB", flush=True)

    sets = errors["ml"].shape[1]
    for number, snr_db in enumerate(grid):
        print(f"MEASURE ser_curve 16qam {snr_db:5.2f} dB: ml {ser_of(errors['ml'][number], sets):.5f}  "
              f"{label} {ser_of(errors[label][number], sets):.5f}  float {ser_of(errors['float'][number], sets):.5f}")
    ml_snr = point("ml")
    dut_snr = point(label)
    float_snr = point("float")
    gap = dut_snr - ml_snr
    gap_low, gap_high, dropped = gap_interval()
    print(f"MEASURE ml_snr_at_ser_1e-2 16qam = {ml_snr:.3f} dB")
    print(f"MEASURE {label}_snr_at_ser_1e-2 16qam = {dut_snr:.3f} dB")
    print(f"MEASURE float_snr_at_ser_1e-2 16qam = {float_snr:.3f} dB (this grid and seed)")
    passed = np.isfinite(gap) and gap <= TARGET_ML_GAP_DB
    shown = gap_high <= TARGET_ML_GAP_DB
    print(f"MEASURE {label}_gap_to_ml 16qam = {gap:.3f} dB (paired 95% interval over {sets} sets [{gap_low:.3f}, "
          f"{gap_high:.3f}] dB, {BOOTSTRAP_SAMPLES} resamples, {dropped} without a crossing on the grid), target <= "
          f"{TARGET_ML_GAP_DB} dB: {'met' if passed else 'MISSED'}, upper bound "
          f"{'within' if shown else 'above'} the target ({time.time() - run_started:.0f} s)")
    report_harness(backend)
    passed = passed and not backend.failures
    verdict = "PASSED" if passed else "FAILED"
    print(f"TEST {verdict} (backend {label}, gap to exhaustive ML {gap:.3f} dB at SER 1e-2, target "
          f"{TARGET_ML_GAP_DB} dB)")
    return 0 if passed else 1


def command_ablation(args):
    modulation = [QAM16] * N_ANT
    sets = args.sets or ABLATION_SETS
    grid = [float(value) for value in args.grid.split(",")] if args.grid else ABLATION_GRID_DB
    variants = args.variants.split(",")
    if "baseline" not in variants:
        variants.insert(0, "baseline")
    for variant in variants:
        parse_variant(variant)
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    saved = work / "ablation_errors.npz"

    # errors[name] is [point, set] with -1 where not yet computed
    errors = {}
    if saved.exists():
        stored = np.load(saved)
        if int(stored["seed"]) != dh_channel.SEED_ML or int(stored["vectors_per_set"]) != VECTORS_PER_SET:
            raise RuntimeError(f"{saved} holds another seed or set size")
        stored_grid = [float(value) for value in stored["grid"]]
        for name in stored.files:
            if name.startswith("errors "):
                errors[name[7:]] = {(stored_grid[row], index): int(stored[name][row, index])
                                    for row in range(len(stored_grid)) for index in range(stored[name].shape[1])
                                    if stored[name][row, index] >= 0}
    for reference in args.references.split(",") if args.references else []:
        stored = np.load(reference)
        if int(stored["seed"]) != dh_channel.SEED_ML or int(stored["vectors_per_set"]) != VECTORS_PER_SET:
            raise RuntimeError(f"{reference} holds another seed or set size")
        for name, key in (("ml", "ml"), ("baseline", "float")):
            table = errors.setdefault(name, {})
            for row, snr_db in enumerate(stored["grid"]):
                for index in range(stored[key].shape[1]):
                    table.setdefault((float(snr_db), index), int(stored[key][row, index]))

    def save():
        every = sorted({index for table in errors.values() for _, index in table} | {sets - 1})
        width = every[-1] + 1
        points = sorted({snr for table in errors.values() for snr, _ in table} | set(grid))
        arrays = {}
        for name, table in errors.items():
            array = np.full((len(points), width), -1, dtype=np.int64)
            for (snr_db, index), value in table.items():
                array[points.index(snr_db), index] = value
            arrays[f"errors {name}"] = array
        np.savez(saved, seed=dh_channel.SEED_ML, grid=np.array(points), vectors_per_set=VECTORS_PER_SET, **arrays)

    names = ["ml"] + variants
    print(f"16-QAM gap to exhaustive ML of floating-point model variants: {sets} channel sets of {VECTORS_PER_SET} "
          f"vectors per point ({sets * VECTORS_PER_SET * N_ANT} symbols), grid {grid} dB, seed "
          f"SEED_ML={dh_channel.SEED_ML}, the same channels and noise at every SNR and variant")
    run_started = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        for first in range(0, sets, args.batch or ABLATION_BATCH):
            indices = range(first, min(first + (args.batch or ABLATION_BATCH), sets))
            jobs = [(dh_channel.SEED_ML, index, snr_db, modulation, name) for name in names for snr_db in grid
                    for index in indices if (snr_db, index) not in errors.get(name, {})]
            if not jobs:
                continue
            started = time.time()
            for job, value in zip(jobs, pool.map(variant_errors, jobs, chunksize=1)):
                errors.setdefault(job[4], {})[(job[2], job[1])] = value
            save()
            print(f"  sets {first} to {indices[-1]}: {len(jobs)} runs ({time.time() - started:.0f} s)", flush=True)

    table = {name: np.array([[errors[name][(snr_db, index)] for index in range(sets)] for snr_db in grid])
             for name in names}

    def point(name, index=None):
        chosen = table[name] if index is None else table[name][:, index]
        return crossing(grid, [np.sum(row) / (chosen.shape[1] * VECTORS_PER_SET * N_ANT) for row in chosen])

    ml_snr = point("ml")
    print(f"MEASURE ablation ml_snr_at_ser_1e-2 16qam = {ml_snr:.3f} dB")
    for number, snr_db in enumerate(grid):
        print(f"MEASURE ablation ser_curve 16qam {snr_db:5.2f} dB: "
              + "  ".join(f"{name} {ser_of(table[name][number], sets):.5f}" for name in names))
    closed = []
    for name in variants:
        gap = point(name) - ml_snr
        low, high, dropped = bootstrap(lambda index: point(name, index) - point("ml", index), sets)
        change_low, change_high, _ = bootstrap(lambda index: point(name, index) - point("baseline", index), sets)
        print(f"MEASURE ablation gap_to_ml 16qam {name} = {gap:.3f} dB (paired 95% interval [{low:.3f}, {high:.3f}] "
              f"dB, {dropped} of {BOOTSTRAP_SAMPLES} resamples without a crossing), against baseline "
              f"{point(name) - point('baseline'):+.3f} dB [{change_low:+.3f}, {change_high:+.3f}]")
        if gap <= TARGET_ML_GAP_DB:
            closed.append(name)
    print(f"ablation: {sets} sets, variants within {TARGET_ML_GAP_DB} dB: {', '.join(closed) or 'none'} "
          f"({time.time() - run_started:.0f} s)")
    return 0


def smoke_sets():
    return [dh_channel.make_set(dh_channel.SEED_SMOKE, index, snr_db, SMOKE_MODULATION, SMOKE_VECTORS)
            for index, snr_db in enumerate(SMOKE_SNR_DB)]


def command_smoke_gen(args):
    folder = Path(args.dir)
    folder.mkdir(parents=True, exist_ok=True)
    channel_sets = smoke_sets()
    dh_stimulus.write_stimulus(folder / "smoke.stim", channel_sets, CONFIG)
    results = [dh_float_model.detect_set(channel_set, CONFIG) for channel_set in channel_sets]
    np.savez(folder / "smoke_float.npz", **{key: np.concatenate([result[key] for result in results])
                                            for key in ("level_i", "level_q", "llr_port")})
    print(f"smoke stimulus: {len(channel_sets)} sets of {SMOKE_VECTORS} vectors at {SMOKE_SNR_DB} dB, modulation "
          f"by stream {[MOD_NAMES[code] for code in SMOKE_MODULATION]}, written to {folder}")
    return 0


def command_smoke_check(args):
    folder = Path(args.dir)
    channel_sets = smoke_sets()
    tags = list(range(SMOKE_VECTORS * len(channel_sets)))
    results = dh_stimulus.read_results(folder / "smoke.out")
    problems = dh_stimulus.check_results(results, channel_sets, tags)
    if problems:
        for problem in problems:
            print(f"ERROR: {problem}")
        return 1
    expected = np.load(folder / "smoke_float.npz")
    level_i, level_q = dh_stimulus.hard_decisions(results["llr"], SMOKE_MODULATION)
    used = results["keep"] == 1
    worst = 1.0
    for index, channel_set in enumerate(channel_sets):
        part = slice(index * SMOKE_VECTORS, (index + 1) * SMOKE_VECTORS)
        same = (level_i[part] == expected["level_i"][part]) & (level_q[part] == expected["level_q"][part])
        agreement = float(np.mean(same))
        worst = min(worst, agreement)
        llr_equal = float(np.mean(results["llr"][part][used[part]] == expected["llr_port"][part][used[part]]))
        sent = {"level_i": channel_set.level_i, "level_q": channel_set.level_q}
        bit_exact_ser = symbol_errors({"level_i": level_i[part], "level_q": level_q[part]}, channel_set) / same.size
        float_ser = symbol_errors({"level_i": expected["level_i"][part], "level_q": expected["level_q"][part]},
                                  channel_set) / same.size
        snr_db = SMOKE_SNR_DB[index]
        print(f"MEASURE smoke_float_vs_bit_exact {snr_db:g} dB symbol_agreement = {agreement:.4f} "
              f"({int(np.sum(~same))} of {same.size} symbols differ), bound >= {SMOKE_MIN_AGREEMENT}")
        print(f"MEASURE smoke {snr_db:g} dB: SER bit-exact {bit_exact_ser:.4f}, float {float_ser:.4f}, "
              f"LLR lanes equal {llr_equal:.4f}")
        for vector, stream in list(zip(*np.nonzero(~same)))[:3]:
            print(f"  differs: vector {vector} stream {stream} float ({expected['level_i'][part][vector, stream]}, "
                  f"{expected['level_q'][part][vector, stream]}) bit-exact ({level_i[part][vector, stream]}, "
                  f"{level_q[part][vector, stream]}) sent ({sent['level_i'][vector, stream]}, "
                  f"{sent['level_q'][vector, stream]})")
    if worst < SMOKE_MIN_AGREEMENT:
        print("ERROR: the floating-point and bit-exact models disagree beyond the bound")
        return 1
    print(f"smoke check: {level_i.size} symbol decisions compared")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    for name in ("ser", "ml"):
        command = commands.add_parser(name)
        command.add_argument("--backend", choices=("rtl", "cmodel"), default="rtl")
        command.add_argument("--binary", required=True, help="harness simulation or C-model driver")
        command.add_argument("--work", default=str(ROOT / "build/accuracy/run"))
        command.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
        command.add_argument("--sets", type=int, help="channel sets (default from the confidence rule)")
        if name == "ser":
            command.add_argument("--modulations", default="qpsk,16qam,64qam,256qam")
        else:
            command.add_argument("--grid", help="comma-separated SNR points in dB (default ML_GRID_DB)")
            command.add_argument("--batch", type=int, help=f"channel sets per saved batch (default {ML_BATCH})")
            command.add_argument("--resume", action="store_true", help="go on from the saved errors of the work folder")
            command.add_argument("--references", help="saved errors of earlier runs (comma-separated) to take ML and float errors from")
    command = commands.add_parser("ablation")
    command.add_argument("--work", default=str(ROOT / "build/accuracy/ablation"))
    command.add_argument("--jobs", type=int, default=3)
    command.add_argument("--sets", type=int, help=f"channel sets (default {ABLATION_SETS})")
    command.add_argument("--grid", help="comma-separated SNR points in dB (default ABLATION_GRID_DB)")
    command.add_argument("--batch", type=int, help=f"channel sets per saved batch (default {ABLATION_BATCH})")
    command.add_argument("--variants", default=ABLATION_VARIANTS, help="comma-separated variants")
    command.add_argument("--references", help="saved errors of ml runs (comma-separated) to take ML and baseline "
                         "errors from")
    for name in ("smoke-gen", "smoke-check"):
        commands.add_parser(name).add_argument("--dir", required=True)
    args = parser.parse_args()
    handlers = {"ser": command_ser, "ml": command_ml, "ablation": command_ablation, "smoke-gen": command_smoke_gen,
                "smoke-check": command_smoke_check}
    try:
        return handlers[args.command](args)
    except (OSError, RuntimeError, ValueError) as error:
        print(f"ERROR: {error}")
        print("TEST FAILED (the measurement could not run)")
        return 1


if __name__ == "__main__":
    sys.exit(main())

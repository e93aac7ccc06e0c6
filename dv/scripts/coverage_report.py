"""Merge the Verilator coverage of every test, and report RTL lines, branches and the plan's cover points."""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COVER_FILE = "dv/tb/dh_tb_cover.sv"
RTL_LIST = "rtl/dh_mimo.f"
TOP_BENCH = "tb_dh_mimo_top"
ESTIMATOR_BENCH = "est_"
ESTIMATOR_RTL = "rtl/dh_est_"

# Files of each unit; a file not named here is a unit of its own
UNITS = {
    "top": ["dh_mimo_top", "dh_reset_sync", "dh_pkg", "dh_reg_pkg"],
    "regs": ["dh_regs"],
    "chan_ingress": ["dh_chan_ingress"],
    "chan_preproc": ["dh_chan_preproc", "dh_chan_gram", "dh_chan_column_step", "dh_chan_scale",
                     "dh_chan_update", "dh_divider", "dh_isqrt"],
    "chan_store": ["dh_chan_store"],
    "ram": ["dh_ram_sp", "dh_ram_1r1w"],
    "vec_ingress": ["dh_vec_ingress"],
    "rotate_preest": ["dh_rotate_preest"],
    "child_gen": ["dh_child_gen", "dh_survivor_estimate", "dh_cluster_select", "dh_ped"],
    "kbest_sorter": ["dh_kbest_sorter", "dh_sort_subgroup", "dh_merge_node"],
    "tree_layer": ["dh_tree_layer"],
    "soft_out": ["dh_soft_out"],
    "out_fifo": ["dh_out_fifo"],
}
UNIT_OF = {stem: unit for unit, stems in UNITS.items() for stem in stems}


def fail(message):
    print(f"ERROR: {message}")
    print("FAIL coverage")
    sys.exit(1)


def fields_of(key):
    """Fields of one coverage point key of the data file."""
    return dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)


def read_exclusions(path):
    """Rows of file, line pattern (/re/ or /start/../end/) and reason."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = re.split(r"\t+| {2,}", line.strip(), maxsplit=2)
        if len(parts) != 3 or not parts[2].strip():
            fail(f"{path}:{number}: expected file, pattern and reason")
        file_name, pattern, reason = parts
        found = re.fullmatch(r"/(.+?)/(?:\.\./(.+)/)?", pattern)
        if not found:
            fail(f"{path}:{number}: pattern must be /regex/ or /start/../end/")
        rows.append((number, file_name, re.compile(found.group(1)),
                     re.compile(found.group(2)) if found.group(2) else None, reason))
    return rows


def excluded_lines(rows, path):
    """Line numbers excluded per file, and per row; every row must match at least one line."""
    excluded = defaultdict(set)
    by_row = {}
    for number, file_name, start, end, _ in rows:
        by_row[number] = (file_name, set())
        source = ROOT / file_name
        if not source.exists():
            fail(f"{path}:{number}: no file {file_name}")
        lines = source.read_text().splitlines()
        matched = 0
        index = 0
        while index < len(lines):
            if start.search(lines[index]):
                first = index
                if end:
                    while index < len(lines) and not end.search(lines[index]):
                        index += 1
                    if index == len(lines):
                        fail(f"{path}:{number}: range in {file_name} from line {first + 1} has no end")
                excluded[file_name].update(range(first + 1, index + 2))
                by_row[number][1].update(range(first + 1, index + 2))
                matched += 1
            index += 1
        if not matched:
            fail(f"{path}:{number}: pattern matches nothing in {file_name}")
    return excluded, by_row


def merge(data, merged, info):
    """One data file and its lcov form from several test runs."""
    for command in (["verilator_coverage", "--write", merged, *data],
                    ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run([str(c) for c in command], capture_output=True, text=True)
        if result.returncode != 0:
            fail(f"{command[0]} {command[1]} failed: {result.stderr.strip()[:300]}")


def span_lines(fields):
    """Source lines of one coverage point, from its span field (for example 213,215-218) or its line."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        if first:
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def rtl_counts(merged, excluded):
    """Lines, branches and cover properties of rtl/ from the merged data, less the excluded lines.

    A line counts as hit when any line or branch point whose span holds it was hit. A branch is one arm
    (if, else, case item, either side of ?:) that Verilator records as a branch point, identified by file,
    line, column and kind, so that the same arm merges over every instance and build. The lcov form that
    verilator_coverage writes is not used for branches, because it lists a line's several points as
    branches and repeats them per instance, so its branch count grows with the number of testbenches."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    properties = defaultdict(int)
    for record in merged.read_text(errors="replace").splitlines():
        found = re.match(r"C '(.*)' (\d+)$", record)
        if not found:
            continue
        fields = fields_of(found.group(1))
        path = Path(fields.get("f", ""))
        if path.is_absolute():
            path = path.resolve().relative_to(ROOT) if path.resolve().is_relative_to(ROOT) else path
        file_name = str(path)
        if not file_name.startswith("rtl/") or file_name.startswith(ESTIMATOR_RTL):
            continue
        count = int(found.group(2))
        kind = fields.get("t")
        if kind == "user":
            properties[(file_name, int(fields["l"]), fields.get("o", ""))] += count
            continue
        if kind not in ("line", "branch"):
            continue
        for number in span_lines(fields) - excluded[file_name]:
            lines[file_name][number] = max(lines[file_name].get(number, 0), count)
        if kind == "branch" and int(fields["l"]) not in excluded[file_name]:
            key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[file_name][key] = max(branches[file_name].get(key, 0), count)
    return lines, branches, properties


def unit_totals(lines, branches):
    """Lines hit, lines, branches hit and branches of every unit."""
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for file_name in set(lines) | set(branches):
        row = totals[UNIT_OF.get(Path(file_name).stem, Path(file_name).stem)]
        row[0] += sum(1 for c in lines[file_name].values() if c)
        row[1] += len(lines[file_name])
        row[2] += sum(1 for c in branches[file_name].values() if c)
        row[3] += len(branches[file_name])
    return totals


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def bench_of(path):
    """Testbench and build of a test's data file, named bench__build__test by the test runner."""
    parts = path.stem.split("__")
    return f"{parts[0]}@{parts[1]}" if len(parts) == 3 else path.stem


def is_top_level(path):
    """A run of the top-level testbench: some point of it lies in the top-level bench's hierarchy."""
    marker = f"\x01h\x02{TOP_BENCH}"
    with open(path, errors="replace") as handle:
        return any(marker in record for record in handle)


def cover_bins(path):
    """Bins of the cover file's covergroups in one data file, by group.point.bin."""
    bins = {}
    for record in path.read_text(errors="replace").splitlines():
        found = re.match(r"C '(.*)' (\d+)$", record)
        if not found:
            continue
        fields = fields_of(found.group(1))
        if fields.get("t") == "covergroup" and fields.get("f", "").endswith(COVER_FILE):
            bins[fields["h"]] = bins.get(fields["h"], 0) + int(found.group(2))
    return bins


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of the tests' .dat files")
    parser.add_argument("--out", required=True, help="folder for the merged data and the reports")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    args = parser.parse_args()

    # The channel estimator is still being built, and its coverage is not part of the detector's figure, so
    # its benches (est_*) are left out, as are its RTL files (rtl/dh_est_*)
    data = sorted(path for path in Path(args.data).glob("*.dat") if not path.stem.startswith(ESTIMATOR_BENCH))
    if not data:
        fail(f"no coverage data in {args.data}")
    top_data = [path for path in data if is_top_level(path)]
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    merge(data, out / "merged.dat", out / "merged.info")
    if top_data:
        merge(top_data, out / "top_level.dat", out / "top_level.info")

    exclusion_path = ROOT / args.exclusions
    if not exclusion_path.exists():
        fail(f"no exclusion file {args.exclusions}")
    exclusion_rows = read_exclusions(exclusion_path)
    excluded, excluded_by_row = excluded_lines(exclusion_rows, args.exclusions)

    lines, branches, properties = rtl_counts(out / "merged.dat", excluded)
    if not lines:
        fail("no RTL line coverage in the data")
    totals = unit_totals(lines, branches)
    top_totals = defaultdict(lambda: [0, 0, 0, 0])
    if top_data:
        top_totals = unit_totals(*rtl_counts(out / "top_level.dat", excluded)[:2])
    design = [sum(row[i] for row in totals.values()) for i in range(4)]
    top_design = [sum(row[i] for row in top_totals.values()) for i in range(4)]

    # Every design file that holds a module must be in the figure
    problems = []
    listed = [word for word in (ROOT / RTL_LIST).read_text().split() if word.endswith(".sv")]
    for file_name in listed:
        if re.search(r"^\s*module\s", (ROOT / file_name).read_text(), re.MULTILINE) and file_name not in lines:
            problems.append(f"{file_name} has no coverage data")

    # Per unit, then the whole design; the last two columns count the top-level tests alone
    print(f"Line and branch coverage of rtl/ from {len(data)} test runs, {len(top_data)} of them top-level")
    print(f"{'unit':<14} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}   {'top-level %':>16}")
    print(f"{'':<14} {'':>13} {'':>6} {'':>13} {'':>6}   {'lines':>7} {'branches':>8}")
    for unit in sorted(totals):
        row = totals[unit]
        top = top_totals[unit]
        print(f"{unit:<14} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):>6.1f} "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):>6.1f}   "
              f"{percent(top[0], top[1]):>7.1f} {percent(top[2], top[3]):>8.1f}"
              + ("   below the target" if min(percent(row[0], row[1]), percent(row[2], row[3])) < args.target
                 else ""))
    print(f"{'design':<14} {design[0]:>6}/{design[1]:<6} {percent(design[0], design[1]):>6.1f} "
          f"{design[2]:>6}/{design[3]:<6} {percent(design[2], design[3]):>6.1f}   "
          f"{percent(top_design[0], top_design[1]):>7.1f} {percent(top_design[2], top_design[3]):>8.1f}")

    # Missed lines and branches, for review
    with open(out / "missed.txt", "w") as handle:
        for file_name in sorted(set(lines) | set(branches)):
            source = (ROOT / file_name).read_text().splitlines()
            missed = sorted({n for n, c in lines[file_name].items() if not c}
                            | {k[0] for k, c in branches[file_name].items() if not c})
            for number in missed:
                text = source[number - 1].strip() if number <= len(source) else ""
                handle.write(f"{file_name}:{number}: {text}\n")
    print(f"missed lines and branches: {out / 'missed.txt'}")

    # Excluded lines that some test reached, for review of each exclusion's reason. A checker function
    # runs on every assertion evaluation, so its passing lines are reached and only its failing side is not.
    raw_lines = rtl_counts(out / "merged.dat", defaultdict(set))[0]
    with open(out / "exclusions.txt", "w") as handle:
        for number, file_name, _, _, reason in exclusion_rows:
            row_lines = excluded_by_row[number][1]
            measured = sorted(n for n in row_lines if n in raw_lines[file_name])
            reached = [n for n in measured if raw_lines[file_name][n]]
            handle.write(f"{args.exclusions}:{number} {file_name}: {len(row_lines)} lines, {len(measured)} "
                         f"measured, {len(reached)} reached {reached if reached else ''}  ({reason})\n")
            # A constant function runs only at elaboration, so a line of it reached at run time means the
            # exclusion is wrong
            if reached and reason.startswith("constant function"):
                problems.append(f"{args.exclusions}:{number} excludes lines {reached} of {file_name}, "
                                "which a test reached")
    print(f"excluded lines, measured and reached: {out / 'exclusions.txt'}")

    # The RTL's own cover properties, listed for review; they are neither lines nor branches
    with open(out / "rtl_cover_properties.txt", "w") as handle:
        for (file_name, number, name), count in sorted(properties.items()):
            handle.write(f"{count:>10} {file_name}:{number} {name}\n")
    unhit = sorted(f"{name} ({file_name}:{number})" for (file_name, number, name), count in properties.items()
                   if not count)
    print(f"RTL cover properties: {len(properties) - len(unhit)} of {len(properties)} hit"
          + (f", not hit: {', '.join(unhit)}" if unhit else ""))

    # The plan's cover points: every bin of every covergroup declared in the cover file, with the
    # top-level and unit-bench counts apart and the benches that hit it
    declared = re.findall(r"^\s*covergroup\s+(\w+)", (ROOT / COVER_FILE).read_text(), re.MULTILINE)
    total = defaultdict(int)
    top_count = defaultdict(int)
    sources = defaultdict(set)
    for path in data:
        top = path in top_data
        for name, count in cover_bins(path).items():
            total[name] += count
            if top:
                top_count[name] += count
            if count:
                sources[name].add(bench_of(path))
    seen = {name.split(".")[0] for name in total}
    missed_points = [name for name in sorted(total) if not total[name]]
    missed_points += [f"{name} (built into no Verilator run)" for name in declared if name not in seen]

    width = max([len(name) for name in total] + [20])
    report = [f"{'cover point bin':<{width}} {'total':>9} {'top':>9} {'units':>9}  hit in"]
    for group in declared:
        for name in sorted(n for n in total if n.split(".")[0] == group):
            hit_in = sorted(sources[name])
            shown = ", ".join(hit_in[:3]) + (f" and {len(hit_in) - 3} more" if len(hit_in) > 3 else "")
            report.append(f"{name:<{width}} {total[name]:>9} {top_count[name]:>9} "
                          f"{total[name] - top_count[name]:>9}  {shown if total[name] else 'NOT HIT'}")
    (out / "cover_points.txt").write_text("\n".join(report) + "\n")
    print()
    print("\n".join(report))
    print(f"cover points: {sum(1 for n in total if total[n])} of {len(total)} bins hit, "
          f"{sum(1 for n in total if top_count[n])} of them at the top level")
    for name in missed_points:
        print(f"  not hit: {name}")

    if not top_data:
        problems.append("no top-level test run in the data")
    if percent(design[0], design[1]) < args.target:
        problems.append(f"lines {percent(design[0], design[1]):.1f}% below {args.target:.0f}%")
    if percent(design[2], design[3]) < args.target:
        problems.append(f"branches {percent(design[2], design[3]):.1f}% below {args.target:.0f}%")
    if missed_points:
        problems.append(f"{len(missed_points)} cover bins not hit")
    if problems:
        print(f"FAIL coverage ({'; '.join(problems)})")
        sys.exit(1)
    print("PASS coverage")


if __name__ == "__main__":
    main()

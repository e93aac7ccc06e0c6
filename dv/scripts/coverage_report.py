"""Merge the Verilator coverage of every test, and report RTL lines, branches and the plan's cover points."""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COVER_FILE = "dv/tb/dh_tb_cover.sv"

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
    """Line numbers excluded per file; every row must match at least one line."""
    excluded = defaultdict(set)
    for number, file_name, start, end, _ in rows:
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
                matched += 1
            index += 1
        if not matched:
            fail(f"{path}:{number}: pattern matches nothing in {file_name}")
    return excluded


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of the tests' .dat files")
    parser.add_argument("--out", required=True, help="folder for the merged data and the reports")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    args = parser.parse_args()

    data = sorted(Path(args.data).glob("*.dat"))
    if not data:
        fail(f"no coverage data in {args.data}")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    info = out / "merged.info"
    for command in (["verilator_coverage", "--write", merged, *data], ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run([str(c) for c in command], capture_output=True, text=True)
        if result.returncode != 0:
            fail(f"{command[0]} {command[1]} failed: {result.stderr.strip()[:300]}")

    exclusion_path = ROOT / args.exclusions
    if not exclusion_path.exists():
        fail(f"no exclusion file {args.exclusions}")
    excluded = excluded_lines(read_exclusions(exclusion_path), args.exclusions)

    # Lines and branches of rtl/ from the line-coverage records
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for record in info.read_text().splitlines():
        if record.startswith("SF:"):
            name = record[3:]
            path = Path(name)
            if path.is_absolute():
                path = path.resolve().relative_to(ROOT) if path.resolve().is_relative_to(ROOT) else path
            current = str(path) if str(path).startswith("rtl/") else None
        elif current is None:
            continue
        elif record.startswith("DA:"):
            number, count = record[3:].split(",")[:2]
            if int(number) not in excluded[current]:
                lines[current][int(number)] = max(lines[current].get(int(number), 0), int(count))
        elif record.startswith("BRDA:"):
            number, block, branch, count = record[5:].split(",")
            if int(number) not in excluded[current]:
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                branches[current][key] = max(branches[current].get(key, 0), hits)
    if not lines:
        fail("no RTL line coverage in the data")

    # Per unit, then the whole design
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for file_name in set(lines) | set(branches):
        unit = UNIT_OF.get(Path(file_name).stem, Path(file_name).stem)
        row = totals[unit]
        row[0] += sum(1 for c in lines[file_name].values() if c)
        row[1] += len(lines[file_name])
        row[2] += sum(1 for c in branches[file_name].values() if c)
        row[3] += len(branches[file_name])
    design = [sum(row[i] for row in totals.values()) for i in range(4)]

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<16} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for unit in sorted(totals):
        row = totals[unit]
        print(f"{unit:<16} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):>6.1f} "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):>6.1f}")
    print(f"{'design':<16} {design[0]:>6}/{design[1]:<6} {percent(design[0], design[1]):>6.1f} "
          f"{design[2]:>6}/{design[3]:<6} {percent(design[2], design[3]):>6.1f}")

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

    # The plan's cover points: every bin of every covergroup declared in the cover file
    declared = set(re.findall(r"^\s*covergroup\s+(\w+)", (ROOT / COVER_FILE).read_text(), re.MULTILINE))
    bins = defaultdict(int)
    for record in merged.read_text(errors="replace").splitlines():
        found = re.match(r"C '(.*)' (\d+)$", record)
        if not found:
            continue
        fields = fields_of(found.group(1))
        if fields.get("t") == "covergroup" and fields.get("f", "").endswith(COVER_FILE):
            bins[fields["h"]] += int(found.group(2))
    seen = {name.split(".")[0] for name in bins}
    missed_points = [name for name, count in sorted(bins.items()) if not count]
    for name in sorted(declared - seen):
        missed_points.append(f"{name} (never built into a Verilator run)")
    print(f"cover points: {len(bins) - len([n for n in bins if not bins[n]])} of {len(bins)} bins hit")
    with open(out / "cover_points.txt", "w") as handle:
        for name, count in sorted(bins.items()):
            handle.write(f"{count:>10} {name}\n")
    for name in missed_points:
        print(f"  not hit: {name}")

    problems = []
    if percent(design[0], design[1]) < args.target:
        problems.append(f"lines {percent(design[0], design[1]):.1f}% below {args.target:.0f}%")
    if percent(design[2], design[3]) < args.target:
        problems.append(f"branches {percent(design[2], design[3]):.1f}% below {args.target:.0f}%")
    if missed_points:
        problems.append(f"{len(missed_points)} cover points not hit")
    if problems:
        print(f"FAIL coverage ({'; '.join(problems)})")
        sys.exit(1)
    print("PASS coverage")


if __name__ == "__main__":
    main()

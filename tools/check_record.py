"""Judge a synthesis-tool run by its JSON run record and exit status."""
import json
import sys

path, status = sys.argv[1], int(sys.argv[2])
try:
    with open(path) as handle:
        record = json.load(handle)
except (OSError, ValueError) as error:
    sys.exit(f"ERROR: no readable run record {path}: {error} (exit status {status})")
end = record.get("end")
if record.get("exit_code") != status:
    sys.exit(f"ERROR: run record {path} says exit {record.get('exit_code')}, the run gave {status}")
if status != 0 or end != "pass":
    for reason in record.get("reasons", []):
        print(f"  {reason}")
    sys.exit(f"ERROR: {record.get('step')} ended '{end}' with exit status {status}: {record.get('native')}")
print(f"{record.get('step')}: pass ({record.get('claim')})")

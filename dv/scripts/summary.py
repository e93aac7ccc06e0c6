"""Combine PASS/FAIL result files into the closing count."""
import sys
from pathlib import Path

passed = failed = known = 0
for name in sys.argv[1:]:
    path = Path(name)
    if not path.exists():
        print(f"FAIL {path.stem}  (no result file {path})")
        failed += 1
        continue
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    if not lines:
        print(f"FAIL {path.stem}  (empty result file {path})")
        failed += 1
    for line in lines:
        state = line.split(" ", 1)[0]
        if state == "PASS":
            passed += 1
        elif state == "KNOWN":
            known += 1
        else:
            failed += 1
if known:
    print(f"{known} known failures, listed in the README's known issues")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed or passed == 0 else 0)

#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/../.."
ROOT=$PWD
OUT=$ROOT/build/coverage
JOBS=${COVERAGE_JOBS:-$(nproc)}

export TMPDIR=/tmp
export GR_COVERAGE=1
export GR_BUILD_DIR=$OUT

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: $tool not found"; exit 1; }
done
python3 -c "import xdist" 2>/dev/null || { echo "coverage: pytest-xdist not installed"; exit 1; }

# BLOCKS

# Name, RTL folder, test plan and simulation suites of each block. A block whose RTL folder is
# absent is not part of this tree. A block that is present must have its plan and suites.
blocks=(
  "decoder rtl doc/verification.rst dv/units dv/top"
  "demodulator rtl/demod doc/demod/verification.rst dv/demod/units dv/demod/top"
  "ldpc rtl/ldpc doc/ldpc/verification.rst dv/ldpc/units dv/ldpc/top"
)

present=()
suites=()
for entry in "${blocks[@]}"; do
  read -r name folder plan block_suites <<<"$entry"
  if [ ! -d "$folder" ]; then
    echo "coverage: $name not in this tree ($folder is absent)"
    continue
  fi
  for path in "$plan" $block_suites; do
    [ -e "$path" ] || { echo "coverage: $name: $path is missing"; exit 1; }
  done
  present+=("$name:$folder:$plan")
  suites+=($block_suites)
done

# Arguments replace the simulation suites, so that `run.sh dv` runs every test of make test,
# model tests included, in the one instrumented pass.
if (($#)); then
  suites=("$@")
fi

# Data files of an earlier run would count towards this one.
mkdir -p "$OUT"
find "$OUT" -name 'coverage_*.dat' -delete
rm -rf "$OUT/merged.dat" "$OUT/merged.info" "$OUT/annotated"

# TESTS

start=$(date +%s)
python3 -m pytest -q -p no:cacheprovider -n "$JOBS" --dist worksteal --durations=25 "${suites[@]}" 2>&1 |
  tee "$OUT/pytest.log"
tests_rc=${PIPESTATUS[0]}
test_seconds=$(($(date +%s) - start))

# MERGE

mapfile -t data < <(find "$OUT" -name 'coverage_*.dat' | sort)
if ((${#data[@]} == 0)); then
  echo "coverage: no coverage data was written"
  exit 1
fi
verilator_coverage --write "$OUT/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$OUT/merged.info" "$OUT/merged.dat" || exit 1
verilator_coverage --annotate "$OUT/annotated" --annotate-min 1 "$OUT/merged.dat" >/dev/null ||
  exit 1

# The instrumented builds take gigabytes and are not read once the data is merged.
rm -rf "$OUT/sim" "$OUT/top"

# REPORT

python3 - "$ROOT" "$OUT" "${present[@]}" <<'EOF'
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

THRESHOLD = 90.0
ARMS = {"taken": ("if", "elsif", "cond_then"), "not taken": ("else", "cond_else")}

root = Path(sys.argv[1])
out = Path(sys.argv[2])
errors = []


def collapse(text):
    return " ".join(text.split())


# Sources by name relative to rtl/: the decoder and the generic wrappers at the top, every other
# block in its own folder. Lint wrappers are not part of any block.
BLOCK_FOLDERS = {}
PLANS = {}
for entry in sys.argv[3:]:
    name, folder, plan = entry.split(":")
    BLOCK_FOLDERS[name] = root / folder
    PLANS[name] = plan


def rtl_name(path):
    path = Path(path).resolve()
    for folder in BLOCK_FOLDERS.values():
        if path.parent == folder:
            return str(path.relative_to(root / "rtl"))
    return None


def block_of(name):
    parent = (root / "rtl" / name).parent
    return next(block for block, folder in BLOCK_FOLDERS.items() if folder == parent)


# Branch arms (every if, else, case item and ?: arm, all but plain blocks) by file, line, column
# and kind, summed over builds and instances
branches = defaultdict(int)
for entry in (out / "merged.dat").read_text(encoding="latin-1").splitlines():
    match = re.fullmatch(r"C '(.*)' (\d+)", entry)
    if not match:
        continue
    fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
    name = rtl_name(fields["f"])
    if name and fields["o"] != "block":
        branches[name, int(fields["l"]), fields["n"], fields["o"]] += int(match[2])

# Lines as verilator_coverage exports them, a line hit when any point on it was
lines = defaultdict(lambda: defaultdict(int))
current = None
for entry in (out / "merged.info").read_text().splitlines():
    if entry.startswith("SF:"):
        current = rtl_name(entry[3:])
    elif entry.startswith("DA:") and current:
        number, count = entry[3:].split(",")[:2]
        lines[current][int(number)] = max(lines[current][int(number)], int(count))

sources = {str(path.relative_to(root / "rtl")): path.read_text().splitlines()
           for folder in BLOCK_FOLDERS.values() for path in sorted(folder.glob("*.sv"))}

# EXCLUSIONS


def region_lines(text, directive):
    found, depth, inside = set(), 0, False
    for number, line in enumerate(text, 1):
        stripped = line.strip()
        if not inside and stripped.startswith(directive):
            inside, depth = True, 0
        if inside:
            found.add(number)
            depth += stripped.startswith(("`ifdef", "`ifndef"))
            depth -= stripped.startswith("`endif")
            inside = depth > 0
    return found


def function_lines(text, function):
    found, inside = set(), False
    for number, line in enumerate(text, 1):
        if re.search(rf"\bfunction\b.*\b{re.escape(function)}\s*\(", line):
            inside = True
        if inside:
            found.add(number)
            inside = not line.strip().startswith("endfunction")
    return found


excluded = defaultdict(set)
rules = 0
for number, entry in enumerate((root / "dv/coverage/exclusions.txt").read_text().splitlines(), 1):
    if not entry.strip() or entry.startswith("#"):
        continue
    parts = [part.strip() for part in entry.split("|")]
    if len(parts) != 4 or not all(parts) or parts[1] not in ("region", "function", "line"):
        errors.append(f"exclusions.txt:{number}: expected 'files | kind | anchor | reason'")
        continue
    pattern, kind, anchor, _ = parts
    rules += 1
    matched = 0
    for name, text in sources.items():
        if not fnmatch.fnmatch(f"rtl/{name}", pattern):
            continue
        if kind == "region":
            found = region_lines(text, anchor)
        elif kind == "function":
            found = function_lines(text, anchor)
        else:
            found = {n for n, line in enumerate(text, 1) if collapse(line) == collapse(anchor)}
        excluded[name] |= found
        matched += len(found)
    if not matched:
        errors.append(f"exclusions.txt:{number}: '{anchor}' matches nothing in {pattern}")

# PER FILE

print(f"\n{'file':30} {'lines':>15} {'branches':>15}  excluded lines")
totals = {block: [0, 0, 0, 0] for block in BLOCK_FOLDERS}
worst = []
for name, text in sources.items():
    keep = [count for number, count in lines[name].items() if number not in excluded[name]]
    arms = [count for key, count in branches.items()
            if key[0] == name and key[1] not in excluded[name]]
    figures = [sum(count > 0 for count in keep), len(keep), sum(count > 0 for count in arms),
               len(arms)]
    block = block_of(name)
    totals[block] = [total + figure for total, figure in zip(totals[block], figures)]
    procedural = any(re.search(r"\b(always\w*|function)\b", line.split("//")[0])
                     for n, line in enumerate(text, 1) if n not in excluded[name])
    if not lines[name] and procedural:
        errors.append(f"rtl/{name} has logic but no coverage data, so no test simulated it")

    def cell(hit, total):
        return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-"

    print(f"{name:30} {cell(*figures[:2]):>15} {cell(*figures[2:]):>15}  "
          f"{len(excluded[name] & set(lines[name]))}")
    if figures[1] + figures[3]:
        worst.append(((figures[0] + figures[2]) / (figures[1] + figures[3]), name))

rates = {}
for block, figures in totals.items():
    line_rate = 100.0 * figures[0] / max(figures[1], 1)
    branch_rate = 100.0 * figures[2] / max(figures[3], 1)
    rates[block] = (line_rate, branch_rate)
    print(f"{'total, ' + block:30} {figures[0]}/{figures[1]} {line_rate:5.1f}% "
          f"{figures[2]}/{figures[3]} {branch_rate:5.1f}%")
print(f"{rules} exclusion rules")
print("lowest files: " + ", ".join(f"{name} {100 * rate:.1f}%" for rate, name in sorted(worst)[:5]))

# COVER POINTS

# The test plan lists every cover point as a row of id, event, file, source line and when it
# counts. The source line is a literal that must occur on exactly one line of the file.
# Each block's test plan has its own table, whose file names are relative to the block's folder.
rows = []
for block, plan_file in PLANS.items():
    prefix = str(BLOCK_FOLDERS[block].relative_to(root / "rtl")).strip(".")
    prefix = f"{prefix}/" if prefix else ""
    plan = (root / plan_file).read_text() if (root / plan_file).exists() else ""
    section = re.search(r"\nCover points\n[-~^]{3,}\n(.*?)(?=\n\S[^\n]*\n[-=~^]{3,}\n|\Z)", plan, re.S)
    found = 0
    if section:
        for row in re.split(r"\n\s*\* - ", section[1])[1:]:
            cells = [collapse(cell) for cell in re.split(r"\n\s+- ", row)]
            if cells[0] != "id":
                if len(cells) > 2:
                    cells[2] = prefix + cells[2]
                rows.append(cells)
                found += 1
    if not found:
        errors.append(f"{plan_file}: no cover point table found")

print(f"\n{'cover point':12} {'count':>10}  event")
missed = 0
for cells in rows:
    if len(cells) != 5 or not re.fullmatch(r"``.+``", cells[3]):
        errors.append(f"cover point row not understood: {cells}")
        continue
    point, event, name, anchor, arm = cells[0], cells[1], cells[2], cells[3][2:-2], cells[4]
    text = sources.get(name, [])
    numbers = [n for n, line in enumerate(text, 1) if anchor in collapse(line)]
    if len(numbers) != 1 or arm not in ("executed", *ARMS):
        errors.append(f"{point}: '{anchor}' is on {len(numbers)} lines of {name}, or '{arm}' "
                      "is not executed, taken or not taken")
        continue
    if arm == "executed":
        count = lines[name].get(numbers[0], 0)
    else:
        count = sum(hits for key, hits in branches.items()
                    if key[:2] == (name, numbers[0]) and key[3] in ARMS[arm])
    missed += count == 0
    print(f"{point:12} {count:>10}  {event}")

# VERDICT

for error in errors:
    print(f"coverage: {error}")
below = False
for block, (line_rate, branch_rate) in rates.items():
    if line_rate < THRESHOLD or branch_rate < THRESHOLD:
        below = True
        print(f"coverage: {block} below {THRESHOLD:.0f}% (lines {line_rate:.1f}%, "
              f"branches {branch_rate:.1f}%)")
if missed:
    print(f"coverage: {missed} cover point(s) never hit")
sys.exit(1 if errors or below or missed else 0)
EOF
report_rc=$?

echo "coverage: tests took ${test_seconds} s on $JOBS workers, wall $(($(date +%s) - start)) s"
echo "coverage: annotated sources in build/coverage/annotated"
if ((tests_rc)); then
  echo "coverage: the test run failed (exit $tests_rc), see build/coverage/pytest.log"
  exit 1
fi
exit $report_rc

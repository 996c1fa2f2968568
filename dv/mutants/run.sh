#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
out=${MUTANT_OUT:-$root/build/mutants}
case $out in /*) ;; *) out=$root/$out ;; esac

# BLOCKS

# Name, RTL folder, mutant table and file list of each block. A block whose RTL folder is absent
# is not part of this tree. A block that is present must have its table and file list, and its
# waivers stay beside its table.
blocks=(
  "decoder rtl dv/mutants/table.csv rtl/payload.f"
  "demodulator rtl/demod dv/demod/mutants/table.csv rtl/demod/demod.f"
  "ldpc rtl/ldpc dv/ldpc/mutants/table.csv rtl/ldpc/ldpc.f"
)

# A hung mutant is stopped by the testbench watchdog, so the wall-clock limit only
# catches a stuck tool, and a row that reaches it counts as not run.
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-1200}

# Every row builds from the same relative source paths under its own copy and shares one cache,
# so only the objects that the mutated line changes are compiled again.
export root out limit
export TMPDIR=/tmp
export CCACHE_DIR=${MUTANT_CCACHE_DIR:-$out/ccache}
export GR_SOURCE_PATHS=relative
# A row stops at its first failing cocotb test, because one failure already kills the mutant.
export COCOTB_MAX_FAILURES=1

mkdir -p "$out"
rows=$out/rows.txt
: > "$rows"
present=()
for entry in "${blocks[@]}"; do
  read -r name folder table flist <<< "$entry"
  if [ ! -d "$root/$folder" ]; then
    echo "mutants: $name not in this tree ($folder is absent)"
    continue
  fi
  for file in "$table" "$flist"; do
    test -f "$root/$file" || { echo "mutants: $name: $file is missing"; exit 1; }
  done
  present+=("$entry")
  python3 - "$root/$table" "$flist" >> "$rows" <<'PY'
import csv
import sys

table, flist = sys.argv[1:]
for row in csv.DictReader(open(table, newline="")):
    print(row["id"], table, flist, row["test"])
PY
done
duplicates=$(awk '{ print $1 }' "$rows" | sort | uniq -d)
[ -z "$duplicates" ] || { echo "mutants: row ids in more than one table: $duplicates"; exit 1; }

# ONE ROW

run_row() {
  local id=$1 table=$2
  local dir=$out/$id
  local start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$root" --exclude=__pycache__ -cf - rtl dv | tar -C "$dir" -xf -

  # The old text must stand on its line exactly once, or the row is not applied.
  local test
  if ! test=$(python3 - "$table" "$id" "$dir" <<'PY'
import csv
import sys
from pathlib import Path

table, wanted, folder = sys.argv[1:]
row = next(row for row in csv.DictReader(open(table, newline="")) if row["id"] == wanted)
path = Path(folder) / row["file"]
lines = path.read_text().split("\n")
index = int(row["line"]) - 1
if index >= len(lines) or lines[index].count(row["old"]) != 1:
    sys.exit(f"{wanted}: old text not found on {row['file']}:{row['line']}")
lines[index] = lines[index].replace(row["old"], row["new"])
path.write_text("\n".join(lines))
print(row["test"])
PY
  ); then
    echo "not applied" > "$dir/result"
    echo "$id: not applied"
    return 0
  fi

  local status=0
  (cd "$dir" && GR_BUILD_DIR=$dir/build CCACHE_BASEDIR=$dir timeout --kill-after=30 "$limit" \
    python3 -m pytest -x -q -p no:cacheprovider "$test") > "$dir/pytest.log" 2>&1 || status=$?

  # Every simulation folder that was started holds its executable once the build passed. A row
  # is killed only by a failing cocotb test or a simulator error, never by a crash of the runner.
  local result
  local built=0
  local missing=0
  local folder
  for folder in "$dir"/build/sim/*/ "$dir"/build/top/*/; do
    [ -d "$folder" ] || continue
    if find "$folder" -maxdepth 1 -type f -executable ! -name '*.*' | grep -q .; then
      built=$((built + 1))
    else
      missing=$((missing + 1))
    fi
  done
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    result="timeout"
  elif [ "$missing" -gt 0 ]; then
    result="build error"
  elif [ "$status" -eq 0 ]; then
    result="survived"
  elif [ "$built" -gt 0 ] && grep -q -E "^FAILED " "$dir/pytest.log" &&
    grep -q -E "cocotb tests failed|cocotb\.regression .* failed|Assertion failed|%(Error|Fatal)" \
      "$dir/pytest.log"; then
    result="killed"
  else
    result="error"
  fi
  echo "$result" > "$dir/result"
  echo "$((SECONDS - start))" > "$dir/seconds"

  # The row's simulation builds are not read again, and all of them together fill gigabytes.
  rm -rf "$dir/build"
  echo "$id: $result ($((SECONDS - start)) s)"
}
export -f run_row

# EQUIVALENCE PROOF OF A SURVIVOR

# eqy compares the unit of the row, original against mutated copy, with the RAMs in flops.
prove_row() {
  local id=$1 table=$2 flist=$3
  local dir=$out/$id
  local unit
  unit=$(python3 -c 'import csv, sys; print(next(r["file"] for r in csv.DictReader(open(sys.argv[1], newline="")) if r["id"] == sys.argv[2]))' "$table" "$id")
  unit=$(basename "$unit" .sv)
  local sources
  sources=$(grep -v -E '^[[:space:]]*(#|//|$)' "$root/$flist" | tr '\n' ' ')
  mkdir -p "$dir/eqy"
  {
    echo "[gold]"
    echo "read_slang -D SYNTHESIS $(printf "$root/%s " $sources)--top $unit"
    echo "prep -top $unit"
    echo
    echo "[gate]"
    echo "read_slang -D SYNTHESIS $(printf "$dir/%s " $sources)--top $unit"
    echo "prep -top $unit"
    echo
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 5"
  } > "$dir/eqy/$id.eqy"
  (cd "$dir/eqy" && timeout "$limit" eqy -f -j "$jobs" "$id.eqy") > "$dir/eqy/eqy.log" 2>&1
}

# ALL ROWS, OR THE IDS GIVEN

if [ $# -gt 0 ]; then
  for id in "$@"; do
    grep -q "^$id " "$rows" || { echo "mutants: $id: no such row"; exit 1; }
  done
  ids=("$@")
else
  mapfile -t ids < <(awk '{ print $1 }' "$rows")
fi

# Rows start longest first by the time of the last run, and rows of top-level tests ahead of unit
# rows when there is none, so the pool drains evenly.
mapfile -t order < <(for id in "${ids[@]}"; do
  read -r _ _ _ test < <(grep "^$id " "$rows")
  seconds=$(cat "$out/$id/seconds" 2>/dev/null || true)
  case $test in */top/*) guess=2 ;; *) guess=1 ;; esac
  echo "${seconds:-0} $guess $id"
done | sort -k1,1nr -k2,2nr -s | awk '{ print $3 }')
for id in "${order[@]}"; do grep "^$id " "$rows" | awk '{ print $1, $2 }'; done |
  xargs -P "$jobs" -L 1 bash -c 'run_row "$1" "$2"' _

# Survivors listed as equivalent must pass their proof on every run.
status=0
for entry in "${present[@]}"; do
  read -r name folder table flist <<< "$entry"
  waivers=$root/$(dirname "$table")/waivers.csv
  mapfile -t block_ids < <(awk -v table="$root/$table" '$2 == table { print $1 }' "$rows")
  selected=()
  for id in "${block_ids[@]}"; do
    [[ " ${ids[*]} " == *" $id "* ]] && selected+=("$id")
  done
  ((${#selected[@]})) || continue

  if [ -f "$waivers" ]; then
    mapfile -t proofs < <(python3 -c 'import csv, sys; [print(r["id"]) for r in csv.DictReader(open(sys.argv[1], newline="")) if r["kind"] == "equivalent"]' "$waivers")
    for id in "${proofs[@]}"; do
      [[ " ${selected[*]} " == *" $id "* ]] || continue
      [ "$(cat "$out/$id/result" 2>/dev/null)" = "survived" ] || continue
      if prove_row "$id" "$root/$table" "$flist"; then
        echo "equivalent" > "$out/$id/proof"
        echo "$id: equivalent (eqy)"
      else
        echo "not proved" > "$out/$id/proof"
        echo "$id: no equivalence proof, see $out/$id/eqy/eqy.log"
      fi
    done
  fi

  # SUMMARY

  python3 - "$name" "$root/$table" "$waivers" "$out" "${selected[@]}" <<'PY' || status=1
import csv
import sys
from pathlib import Path

name, table, waivers, out, *ids = sys.argv[1:]
rows = {row["id"]: row for row in csv.DictReader(open(table, newline=""))}
accepted = {}
if Path(waivers).exists():
    for row in csv.DictReader(open(waivers, newline="")):
        if row["kind"] not in ("waived", "equivalent") or not row["reason"].strip():
            sys.exit(f"mutants: waiver of {row['id']} needs a kind (waived or equivalent) and a reason")
        accepted[row["id"]] = row["kind"]
waived = [key for key, kind in accepted.items() if kind == "waived"]
failures = []
if len(waived) > 2:
    failures.append(f"{len(waived)} rows waived, at most 2 allowed")

results = []
for key in ids:
    result_file = Path(out) / key / "result"
    result = result_file.read_text().strip() if result_file.exists() else "not run"
    seconds_file = Path(out) / key / "seconds"
    seconds = seconds_file.read_text().strip() if seconds_file.exists() else ""
    note = ""
    proof_file = Path(out) / key / "proof"
    proof = proof_file.read_text().strip() if proof_file.exists() else "not run"
    if result == "survived" and accepted.get(key) == "waived":
        note = "waived"
    elif result == "survived" and accepted.get(key) == "equivalent":
        note = "equivalent" if proof == "equivalent" else f"equivalence {proof}"
        if proof != "equivalent":
            failures.append(f"{key}: survived, equivalence {proof}")
    elif result != "killed":
        failures.append(f"{key}: {result}")
    results.append({"id": key, "result": result, "accepted": note, "seconds": seconds,
                    "test": rows[key]["test"]})

with open(Path(out) / f"results_{name}.csv", "w", newline="") as stream:
    writer = csv.DictWriter(stream, fieldnames=["id", "result", "accepted", "seconds", "test"],
                            lineterminator="\n")
    writer.writeheader()
    writer.writerows(results)

killed = sum(row["result"] == "killed" for row in results)
print(f"mutants: {name}, {killed} of {len(results)} killed, results in "
      f"{Path(out) / f'results_{name}.csv'}")
for failure in failures:
    print(f"mutants: {failure}")
sys.exit(1 if failures else 0)
PY
done
exit $status

#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
# The demodulator's table (MUTANT_TABLE=dv/demod/mutants/table.csv) keeps its waivers beside it
# and its results in a folder of its own.
table=${MUTANT_TABLE:-$root/dv/mutants/table.csv}
case $table in /*) ;; *) table=$root/$table ;; esac
waivers=$(dirname "$table")/waivers.csv
out=${MUTANT_OUT:-$root/build/mutants}
case $out in /*) ;; *) out=$root/$out ;; esac
flist=${MUTANT_FLIST:-rtl/payload.f}

# A hung mutant is stopped by the testbench watchdog, so the wall-clock limit only
# catches a stuck tool, and a row that reaches it counts as not run.
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-1200}

export root table out limit flist
export TMPDIR=/tmp
export CCACHE_DIR=$out/ccache

test -f "$table" || { echo "mutants: $table is missing"; exit 1; }
mkdir -p "$out"

# ONE ROW

run_row() {
  local id=$1
  local dir=$out/$id
  local start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$root" --exclude=__pycache__ -cf - rtl dv | tar -C "$dir" -xf -

  # The old text must stand on its line exactly once, or the row is not applied.
  local test
  if ! test=$(python3 - "$table" "$id" "$dir" <<'EOF'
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
EOF
  ); then
    echo "not applied" > "$dir/result"
    echo "$id: not applied"
    return 0
  fi

  local status=0
  (cd "$dir" && GR_BUILD_DIR=$dir/build timeout --kill-after=30 "$limit" \
    python3 -m pytest -x -q -p no:cacheprovider "$test") > "$dir/pytest.log" 2>&1 || status=$?

  # Every simulation folder that was started holds its executable once the build passed.
  local result
  local built=0
  local missing=0
  local folder
  for folder in "$dir"/build/sim/*/; do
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
  elif [ "$built" -gt 0 ] && grep -q -E "^FAILED " "$dir/pytest.log"; then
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
  local id=$1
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
  ids=("$@")
else
  mapfile -t ids < <(python3 -c 'import csv, sys; [print(r["id"]) for r in csv.DictReader(open(sys.argv[1], newline=""))]' "$table")
fi
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I {} bash -c 'run_row "$1"' _ {}

# Survivors listed as equivalent must pass their proof on every run.
if [ -f "$waivers" ]; then
  mapfile -t proofs < <(python3 -c 'import csv, sys; [print(r["id"]) for r in csv.DictReader(open(sys.argv[1], newline="")) if r["kind"] == "equivalent"]' "$waivers")
  for id in "${proofs[@]}"; do
    [[ " ${ids[*]} " == *" $id "* ]] || continue
    [ "$(cat "$out/$id/result" 2>/dev/null)" = "survived" ] || continue
    if prove_row "$id"; then
      echo "equivalent" > "$out/$id/proof"
      echo "$id: equivalent (eqy)"
    else
      echo "not proved" > "$out/$id/proof"
      echo "$id: no equivalence proof, see $out/$id/eqy/eqy.log"
    fi
  done
fi

# SUMMARY

python3 - "$table" "$waivers" "$out" "${ids[@]}" <<'EOF'
import csv
import sys
from pathlib import Path

table, waivers, out, *ids = sys.argv[1:]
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
    if key not in rows:
        failures.append(f"{key}: no such row")
        continue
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

with open(Path(out) / "results.csv", "w", newline="") as stream:
    writer = csv.DictWriter(stream, fieldnames=["id", "result", "accepted", "seconds", "test"],
                            lineterminator="\n")
    writer.writeheader()
    writer.writerows(results)

killed = sum(row["result"] == "killed" for row in results)
print(f"mutants: {killed} of {len(results)} killed, results in {Path(out) / 'results.csv'}")
for failure in failures:
    print(f"mutants: {failure}")
sys.exit(1 if failures else 0)
EOF

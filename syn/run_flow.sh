#!/usr/bin/env bash
set -euo pipefail

usage="usage: run_flow.sh TARGET TOP FILE_LIST [SOURCE...]"
target=${1:?$usage}
top=${2:?$usage}
flist=${3:?$usage}
shift 3

root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
: "${PDK_ROOT:?PDK_ROOT must name the PDK folder}"

files=()
while read -r line || [[ -n $line ]]; do
  line=${line%%#*}
  line=${line//[[:space:]]/}
  [[ -n $line ]] && files+=("$root/$line")
done < "$root/$flist"
for source in "$@"; do
  files+=("$root/$source")
done

# The flow writes its results, logs and reports below the folder it runs in.
work="$root/build/flow/$top"
mkdir -p "$work"
cd "$work"

# The commit of the first step of a run goes beside the flow's logs, marked if rtl/ or syn/
# differ from it.
logs="$work/logs/ihp-sg13g2/$top/${FLOW_VARIANT:-base}"
if [[ ! -f $logs/commit.txt ]]; then
  mkdir -p "$logs"
  commit=$(git -C "$root" rev-parse --short=7 HEAD)
  if [[ -n $(git -C "$root" status --porcelain -- rtl syn) ]]; then
    commit="$commit+"
  fi
  echo "$commit" > "$logs/commit.txt"
fi

export DESIGN_NAME=$top
export VERILOG_FILES="${files[*]}"
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/flow/config.mk" NUM_CORES="${NUM_CORES:-$(nproc)}" "$target"

#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${ACS_BUILD_DIR:-$root/build/acs}

export ACS_LIB=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
# ACS_MAPPING=area follows the flow with ABC_AREA=1 and no Kogge-Stone map.
export ACS_MAPPING=${ACS_MAPPING:-speed}
case $ACS_MAPPING in
  speed) export ACS_ABC_SCRIPT=${FLOW_HOME:?FLOW_HOME is not set}/scripts/abc_speed.script ;;
  area) export ACS_ABC_SCRIPT=${FLOW_HOME:?FLOW_HOME is not set}/scripts/abc_area.script ;;
  *) echo "ERROR: ACS_MAPPING must be speed or area"; exit 2 ;;
esac
export ACS_PERIOD=15.6
export ACS_BUDGET=14.6
export ACS_ABC_DELAY=14600
export ACS_WIRE_LOAD=${ACS_WIRE_LOAD:-}
export TMPDIR=/tmp

for tool in yosys sta; do
  command -v "$tool" >/dev/null || { echo "ERROR: $tool not found"; exit 2; }
done
for file in "$ACS_LIB" "$ACS_ABC_SCRIPT"; do
  [ -f "$file" ] || { echo "ERROR: $file not found"; exit 2; }
done

export ACS_SOURCES="$root/rtl/gr_ctc_pkg.sv $root/rtl/gr_acs_r2x2.sv $root/rtl/gr_acs_array.sv
  $root/rtl/gr_tb_unit.sv $root/rtl/gr_tb_pair.sv $root/syn/acs/gr_acs_loop_top.sv
  $root/syn/acs/gr_tb_loop_top.sv"

mkdir -p "$build"

# name, top, parameters, loop register
jobs=(
  "acs_backward gr_acs_loop_top - metric_q"
  "acs_forward gr_acs_loop_top -G,Backward=0 metric_q"
  "traceback gr_tb_loop_top - state_q"
  "acs_array gr_acs_array - -"
)

synthesize() {
  local name=$1 top=$2 params=$3
  [ "$params" = "-" ] && params=""
  ACS_TOP=$top ACS_PARAMS=${params//,/ } ACS_OUT=$build/$name \
    yosys -q -l "$build/$name.yosys.log" -c "$root/syn/acs/synth.tcl" >/dev/null
}

pids=()
for job in "${jobs[@]}"; do
  read -r name top params _ <<<"$job"
  synthesize "$name" "$top" "$params" &
  pids+=($!)
done
status=0
for index in "${!pids[@]}"; do
  if ! wait "${pids[$index]}"; then
    echo "ERROR: synthesis of ${jobs[$index]%% *} failed, see $build/${jobs[$index]%% *}.yosys.log"
    status=2
  fi
done
[ $status -eq 0 ] || exit $status

for job in "${jobs[@]}"; do
  read -r name top _ loop_reg <<<"$job"
  [ "$loop_reg" = "-" ] && continue
  if ! ACS_NAME=$name ACS_TOP=$top ACS_OUT=$build/$name ACS_LOOP_REG=$loop_reg \
    sta -no_init -exit "$root/syn/acs/timing.tcl" >"$build/$name.sta.log" 2>&1; then
    status=1
  fi
  if ! grep -q '^RESULT' "$build/$name.sta.log"; then
    echo "ERROR: no timing result for $name, see $build/$name.sta.log"
    exit 2
  fi
  grep '^RESULT' "$build/$name.sta.log" | sed 's/^RESULT //'
done

cells=$(awk '/ cells$/ { print $1; exit }' "$build/acs_array.stat")
area=$(awk '/Chip area/ { print $NF; exit }' "$build/acs_array.stat")
[ -n "$cells" ] && [ -n "$area" ] || { echo "ERROR: no area figure for acs_array"; exit 2; }
echo "acs_array $cells cells, $area um2 ($ACS_MAPPING mapping)"

if [ $status -ne 0 ]; then
  echo "FAIL: a loop misses ${ACS_BUDGET} ns or a path misses ${ACS_PERIOD} ns"
else
  echo "PASS: every loop closes within ${ACS_BUDGET} ns"
fi
exit $status

#!/usr/bin/env bash
set -uo pipefail
name=$1
top=$2
units=$3
sources=$4
plusargs=${5:-}
dir=${GLS_DIR:-build/gls}/$name
syn_dir=${SYN_DIR:-build/syn}
cells_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
rm -rf "$dir"
mkdir -p "$dir"

fail() {
  echo "gls $name: FAIL, $1 (log: $dir)"
  echo "0 passed, 1 failed"
  exit 1
}

# SYNTHESIS
# A unit whose estimate misses the clock still gives a netlist to simulate
netlists=()
cells=0
syn_wall=0
syn_cpu=0
for unit in $units; do
  rm -f "$syn_dir/$unit/$unit.v"
  /usr/bin/time -f '%e %U %S' -o "$dir/synth_$unit.time" \
    ${MAKE:-make} --no-print-directory synth-"$unit" >"$dir/synth_$unit.log" 2>&1
  [ -s "$syn_dir/$unit/$unit.v" ] || fail "no netlist of $unit"
  read -r wall user system < <(tail -1 "$dir/synth_$unit.time")
  syn_wall=$(awk -v a="$syn_wall" -v b="$wall" 'BEGIN { print a + b }')
  syn_cpu=$(awk -v a="$syn_cpu" -v b="$user" -v c="$system" 'BEGIN { print a + b + c }')
  cells=$((cells + $(awk '{ print $3 }' "$syn_dir/$unit/summary.txt" 2>/dev/null || echo 0)))

  # A unit with interface ports runs behind its adapter of the same name
  if [ -e "dv/gls/$unit.sv" ]; then
    sed "s/^module $unit(/module ${unit}_gates(/" "$syn_dir/$unit/$unit.v" >"$dir/${unit}_gates.v"
  else
    cp "$syn_dir/$unit/$unit.v" "$dir/${unit}_gates.v"
  fi
  netlists+=("$dir/${unit}_gates.v")
done

# SIMULATION
# Four states from unknown register values, cell models without timing
seed=${GLS_SEED:-1}
# shellcheck disable=SC2086
/usr/bin/time -f '%e %U %S' -o "$dir/sim.time" \
  ${POPPY:-poppy} sim -D HPS_GATE_LEVEL -f "dv/gls/$name.f" $sources "${netlists[@]}" \
  "$cells_dir"/asap7sc7p5t_*_RVT_TT_*.v --top "$top" --seed "$seed" -nospecify \
  --stop-after-errors 20 +seed="$seed" $plusargs >"$dir/sim.log" 2>&1
code=$?
read -r sim_wall sim_user sim_system < <(tail -1 "$dir/sim.time")
sim_cpu=$(awk -v b="$sim_user" -v c="$sim_system" 'BEGIN { print b + c }')
times=$(printf '%d cells, synthesis %.0f s (%.0f s cpu), simulation %.0f s (%.0f s cpu)' \
  "$cells" "$syn_wall" "$syn_cpu" "$sim_wall" "$sim_cpu")

# VERDICT
# Exit 0, a pass line and no error line
[ "$code" -eq 0 ] || fail "simulator exit $code, $times"
grep -Eq '^(ERROR|FAIL)|Assertion failed|%Error|^\s*[0-9]+ passed, [1-9][0-9]* failed' "$dir/sim.log" &&
  fail "$(grep -Em1 '^(ERROR|FAIL)|Assertion failed|%Error' "$dir/sim.log"), $times"
grep -Eq 'PASS|^\s*[1-9][0-9]* passed, 0 failed' "$dir/sim.log" || fail "no pass line, $times"
echo "gls $name: ok, $times"
echo "1 passed, 0 failed"

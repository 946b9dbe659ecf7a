#!/usr/bin/env bash
# Runs the tests of a list file and prints one summary line.
# List lines, each optionally ending in "# known: reason":
#   py NAME SCRIPT [ARGS...]
#   make NAME TARGET
#   unit|top NAME SEED TOP DUT FILELIST [C SOURCES...] [+PLUSARGS...]
set -uo pipefail
list=${1:-dv/tests/ci.txt}
only=${2:-}
build=${BUILD:-build}/ci
python=${PY:-python3}
jobs=${JOBS:-$(nproc)}
# SIMS=verilator or SIMS=event runs unit and top tests in one simulator only
sims=${SIMS:-both}
mkdir -p "$build/logs"

passed=0
failed=0
known=0
declare -a failures=()

# VERDICT
# A log passes when the run exited 0, printed a pass line and printed no
# failure. A make line reports the failures of its own runs (a killed mutant
# prints its test's FAIL), so only its summary line counts.
verdict() {
  local code=$1 log=$2 kind=${3:-}
  [ "$code" -eq 0 ] || return 1
  grep -Eq '^\s*[0-9]+ passed, [1-9][0-9]* failed' "$log" && return 1
  if [ "$kind" = make ]; then
    grep -Eq '^\s*[1-9][0-9]* passed, 0 failed' "$log"
    return
  fi
  grep -Eq '%Error|Assertion failed|\bFAIL(ED)?\b' "$log" && return 1
  grep -Eq 'PASS|^\s*[1-9][0-9]* passed, 0 failed' "$log"
}

record() {
  local label=$1 ok=$2 reason=$3
  if [ -n "$reason" ]; then
    if [ "$ok" = yes ]; then
      echo "XPASS $label (listed as known: $reason)"
      passed=$((passed + 1))
    else
      echo "KNOWN $label: $reason"
      known=$((known + 1))
    fi
  elif [ "$ok" = yes ]; then
    echo "ok    $label"
    passed=$((passed + 1))
  else
    echo "FAIL  $label (log: $build/logs/$label.log)"
    failed=$((failed + 1))
    failures+=("$label")
  fi
}

# VERILATOR BUILDS
# Every unit and top binary is built first, several at a time
# C sources are compiled as C here, because the simulator would compile them as C++
build_one() {
  local name=$1 top=$2 filelist=$3
  shift 3
  [ "$sims" = event ] && return 0
  local dir="$build/vl_$name"
  local log="$build/logs/build_$name.log"
  local objects=() source
  mkdir -p "$dir/c"
  for source in "$@"; do
    local object="$dir/c/$(basename "${source%.c}").o"
    cc -std=gnu11 -O2 -fPIC -c "$source" -o "$object" >>"$log" 2>&1 || return 1
    objects+=("$PWD/$object")
  done
  verilator --binary --assert --timing -Wno-fatal -j 2 -O1 --x-assign unique --x-initial unique \
    -CFLAGS -O1 -Mdir "$dir" -o "tb_$name" --top-module "$top" -f "$filelist" "${objects[@]}" -LDFLAGS -lm \
    >"$log" 2>&1
}
export -f build_one
export build sims

grep -Ev '^\s*(#|$)' "$list" | sed 's/#.*//' | while read -r kind name seed top dut filelist sources; do
  [ -n "$only" ] && [ "$name" != "$only" ] && continue
  case $kind in
    unit) echo "$name $top $filelist ${sources%%+*}" ;;
    top) echo "top $top $filelist ${sources%%+*}" ;;
  esac
done | sed "s/ *$//" | sort -u -k1,1 | xargs -P "$((jobs / 2 > 0 ? jobs / 2 : 1))" -L 1 bash -c 'build_one "$@"' _

# RUNS
while read -r line; do
  case $line in '' | '#'*) continue ;; esac
  reason=""
  if [[ $line == *"# known:"* ]]; then
    reason=${line#*# known: }
  fi
  read -r kind name seed top dut filelist sources <<<"${line%%#*}"
  [ -n "$only" ] && [ "$name" != "$only" ] && continue
  case $kind in
    py)
      label="py_$name"
      log="$build/logs/$label.log"
      # For a Python check the third field is the script and the rest its arguments
      $python $seed $top $dut $filelist $sources >"$log" 2>&1
      code=$?
      ;;
    make)
      label="make_$name"
      log="$build/logs/$label.log"
      # For a make line the third field is the target
      make -s "$seed" >"$log" 2>&1
      code=$?
      ;;
    unit | top)
      label="${kind}_${name}_s${seed}"
      log="$build/logs/$label.log"
      extra=""
      [[ $sources == *+* ]] && extra="+${sources#*+}"
      sources=${sources%%+*}
      plusargs="+seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 $extra"
      [ "$kind" = top ] && plusargs="$plusargs +test=$name"
      binary=$name
      [ "$kind" = top ] && binary=top
      if [ "$sims" != event ]; then
        if [ -x "$build/vl_$binary/tb_$binary" ]; then
          timeout "${TIMEOUT:-900}" "$build/vl_$binary/tb_$binary" $plusargs >"$log" 2>&1
          code=$?
        else
          cp "$build/logs/build_$binary.log" "$log" 2>/dev/null
          code=1
        fi
        if ! verdict "$code" "$log"; then ok=no; else ok=yes; fi
        record "$label" "$ok" "$reason"
      fi
      [ "$sims" = verilator ] && continue
      # Same test in the team's simulator from a random start state
      label="${kind}_${name}_s${seed}_sim2"
      log="$build/logs/$label.log"
      plusargs="+seed=$seed $extra"
      [ "$kind" = top ] && plusargs="$plusargs +test=$name"
      FILES="-f $filelist $sources" TOP=$top SEED=$seed DUT=$dut PLUSARGS=$plusargs \
        timeout "${TIMEOUT:-900}" bash -c "eval \"\$SIM2_RUN\"" >"$log" 2>&1
      code=$?
      ;;
    *)
      echo "unknown kind $kind in $list"
      failed=$((failed + 1))
      continue
      ;;
  esac
  if ! verdict "$code" "$log" "$kind"; then ok=no; else ok=yes; fi
  record "$label" "$ok" "$reason"
done <"$list"

for name in "${failures[@]}"; do
  echo "---- $name"
  tail -n 20 "$build/logs/$name.log"
done
echo "known failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

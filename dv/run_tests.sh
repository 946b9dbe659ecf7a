#!/usr/bin/env bash
# Runs the tests of a list file and prints one summary line.
# List lines, each optionally ending in "# known: reason" or "# after: NAME":
#   py NAME SCRIPT [ARGS...]
#   make NAME TARGET
#   unit|top NAME SEED TOP DUT FILELIST [C SOURCES...] [+PLUSARGS...]
# Python, unit and top lines run JOBS at a time, a line marked "after: NAME"
# once every earlier line called NAME has ended. Make lines start their own
# jobs, so they run one at a time after all the others. Results print in list
# order. A path under build/ci/ in a line is taken to $BUILD/ci/.
set -uo pipefail
list=${1:-dv/tests/ci.txt}
only=${2:-}
build=${BUILD:-build}/ci
python=${PY:-python3}
jobs=${JOBS:-$(nproc)}
# SIMS=verilator or SIMS=event runs unit and top tests in one simulator only
sims=${SIMS:-both}
# COVERAGE=0 builds the Verilator binaries without counters, in folders of
# their own, for long runs outside the CI set
counters=${COVERAGE:-1}
plain=""
[ "$counters" = 0 ] && plain=_plain
results=$build/results/$(basename "$list" .txt)
# One coverage file per Verilator run, kept per list for make coverage
coverage=$build/coverage/$(basename "$list" .txt)
mkdir -p "$build/logs" "$coverage"
rm -rf "$results"
mkdir -p "$results"
[ -z "$only" ] && rm -f "$coverage"/*.dat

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
    else
      echo "KNOWN $label: $reason"
    fi
  elif [ "$ok" = yes ]; then
    echo "ok    $label"
  else
    echo "FAIL  $label (log: $build/logs/$label.log)"
  fi
}

# VERILATOR BUILDS
# Every unit and top binary is built in the background, several at a time, the
# top first and the units in list order, and a run waits for the file "built"
# that holds the status of its build. The binaries count lines, branches and
# cover properties. Sources under dv/ get no line counters, which would only
# slow the runs, but keep their cover properties.
# C sources are compiled as C here, because the simulator would compile them as C++
build_one() {
  local name=$1 top=$2 filelist=$3
  shift 3
  local dir="$build/vl_$name$plain"
  local log="$build/logs/build_$name$plain.log"
  local objects=() source options=()
  [ "$counters" = 0 ] || options=(--coverage-line --coverage-user --coverage-per-instance "$build/testbench.vlt")
  mkdir -p "$dir/c"
  : >"$log"
  for source in "$@"; do
    local object="$dir/c/$(basename "${source%.c}").o"
    cc -std=gnu11 -O2 -fPIC -c "$source" -o "$object" >>"$log" 2>&1 || { echo 1 >"$dir/built"; return; }
    case $object in
      /*) objects+=("$object") ;;
      *) objects+=("$PWD/$object") ;;
    esac
  done
  verilator --binary --assert --timing -Wno-fatal -j 2 -O1 --x-assign unique --x-initial unique \
    "${options[@]}" \
    -CFLAGS -O1 -Mdir "$dir" -o "tb_$name" --top-module "$top" -f "$filelist" "${objects[@]}" -LDFLAGS -lm \
    >>"$log" 2>&1
  echo $? >"$dir/built"
}
export -f build_one
export build counters plain

builds=$(grep -Ev '^\s*(#|$)' "$list" | sed 's/#.*//' | while read -r kind name seed top dut filelist sources; do
  [ -n "$only" ] && [ "$name" != "$only" ] && continue
  case $kind in
    unit) echo "$name $top $filelist ${sources%%+*}" ;;
    top) echo "top $top $filelist ${sources%%+*}" ;;
  esac
done | sed "s/ *$//" | awk '!seen[$1]++ { if ($1 == "top") print; else rest = rest $0 "\n" } END { printf "%s", rest }')
builder=""
if [ "$sims" != event ] && [ -n "$builds" ]; then
  printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' >"$build/testbench.vlt"
  for name in $(cut -d ' ' -f 1 <<<"$builds"); do
    rm -f "$build/vl_$name$plain/built"
  done
  xargs -P "$((jobs / 2 > 0 ? jobs / 2 : 1))" -L 1 bash -c 'build_one "$@"' _ <<<"$builds" &
  builder=$!
fi

# ONE LINE
# Writes the line's result lines to its file in the results folder, which
# appears only once the line has ended
run_line() {
  local index=$1 line=${2//build\/ci\//$build/}
  local kind name seed top dut filelist sources reason="" label log code ok extra plusargs binary
  [[ $line == *"# known:"* ]] && reason=${line#*# known: }
  read -r kind name seed top dut filelist sources <<<"${line%%#*}"
  {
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
        [ "$counters" = 0 ] || plusargs="$plusargs +verilator+coverage+file+$coverage/$label.dat"
        [ "$kind" = top ] && plusargs="$plusargs +test=$name"
        binary=$name
        [ "$kind" = top ] && binary=top
        if [ "$sims" != event ]; then
          rm -f "$coverage/$label.dat"
          while [ ! -e "$build/vl_$binary$plain/built" ] && kill -0 "$builder" 2>/dev/null; do
            sleep 2
          done
          if [ "$(cat "$build/vl_$binary$plain/built" 2>/dev/null)" = 0 ]; then
            timeout "${TIMEOUT:-900}" "$build/vl_$binary$plain/tb_$binary" $plusargs >"$log" 2>&1
            code=$?
          else
            cp "$build/logs/build_$binary$plain.log" "$log" 2>/dev/null
            code=1
          fi
          if verdict "$code" "$log"; then ok=yes; else ok=no; fi
          record "$label" "$ok" "$reason"
        fi
        if [ "$sims" != verilator ]; then
          # Same test in the team's simulator from a random start state
          label="${kind}_${name}_s${seed}_sim2"
          log="$build/logs/$label.log"
          plusargs="+seed=$seed $extra"
          [ "$kind" = top ] && plusargs="$plusargs +test=$name"
          FILES="-f $filelist $sources" TOP=$top SEED=$seed DUT=$dut PLUSARGS=$plusargs \
            timeout "${TIMEOUT:-900}" bash -c "eval \"\$SIM2_RUN\"" >"$log" 2>&1
          code=$?
          if verdict "$code" "$log"; then ok=yes; else ok=no; fi
          record "$label" "$ok" "$reason"
        fi
        kind=done
        ;;
      *)
        echo "FAIL  unknown kind $kind in $list"
        kind=done
        ;;
    esac
    if [ "$kind" != done ]; then
      if verdict "$code" "$log" "$kind"; then ok=yes; else ok=no; fi
      record "$label" "$ok" "$reason"
    fi
  } >"$results/$index.part"
  mv "$results/$index.part" "$results/$index"
}

# Prints the results of the lines that have ended, in list order
printed=0
flush() {
  while [ "$printed" -lt "${#lines[@]}" ]; do
    if [ -n "${names[$printed]}" ]; then
      [ -e "$results/$printed" ] || return 0
      cat "$results/$printed"
    fi
    printed=$((printed + 1))
  done
}

# RUNS
declare -a lines=() names=() kinds=()
while read -r line; do
  case $line in '' | '#'*) continue ;; esac
  read -r kind name _ <<<"${line%%#*}"
  [ -n "$only" ] && [ "$name" != "$only" ] && name=""
  lines+=("$line")
  kinds+=("$kind")
  names+=("$name")
done <"$list"

for index in "${!lines[@]}"; do
  [ -z "${names[$index]}" ] || [ "${kinds[$index]}" = make ] && continue
  if [[ ${lines[$index]} =~ \#\ *after:\ *([A-Za-z0-9_]+) ]]; then
    for ((earlier = 0; earlier < index; earlier++)); do
      [ "${names[$earlier]}" = "${BASH_REMATCH[1]}" ] || continue
      while [ ! -e "$results/$earlier" ]; do
        wait -n || [ -n "$(jobs -pr)" ] || break
      done
    done
  fi
  while [ "$(jobs -pr | grep -cvx "${builder:-none}")" -ge "$jobs" ]; do
    wait -n
    flush
  done
  run_line "$index" "${lines[$index]}" &
  flush
done
while [ -n "$(jobs -pr)" ]; do
  wait -n
  flush
done

for index in "${!lines[@]}"; do
  [ -n "${names[$index]}" ] && [ "${kinds[$index]}" = make ] && run_line "$index" "${lines[$index]}"
  flush
done

# SUMMARY
# A line that left no result file counts as failed
summary=$(for index in "${!lines[@]}"; do
  [ -z "${names[$index]}" ] && continue
  cat "$results/$index" 2>/dev/null || echo "FAIL  ${names[$index]} (no result)"
done)
passed=$(grep -Ec '^(ok|XPASS) ' <<<"$summary")
failed=$(grep -Ec '^FAIL ' <<<"$summary")
known=$(grep -Ec '^KNOWN ' <<<"$summary")
for label in $(awk '$1 == "FAIL" && $2 != "unknown" { print $2 }' <<<"$summary"); do
  echo "---- $label"
  tail -n 20 "$build/logs/$label.log"
done
echo "known failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

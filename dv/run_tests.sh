#!/usr/bin/env bash
# Runs the tests of a list file and prints one summary line.
# List lines, each optionally ending in "# known: reason" (a failure of the
# Verilator run that is listed) or "# after: NAME":
#   py NAME SCRIPT [ARGS...]
#   make NAME TARGET
#   unit|top NAME SEED TOP DUT FILELIST [C SOURCES...] [+PLUSARGS...]
# Every build and run holds slots of one pool of JOBS slots while it runs. The
# make lines start early and take further slots of the same pool through the
# make jobserver, so formal tasks, mutant rows and proofs share the cores with
# the simulations. The two simulators of a line run as separate jobs. A line
# marked "after: NAME" starts once every earlier line called NAME has ended.
# Results print in list order with the seconds each run took. A path under
# build/ci/ in a line is taken to $BUILD/ci/.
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
mkdir -p "$results/sim2"
[ -z "$only" ] && rm -f "$coverage"/*.dat

# SLOT POOL
# A slot is one byte in a fifo. A job reads its slots before it starts and
# writes them back when it ends; make and the proof tools read the same fifo
# as jobserver clients.
pool=$build/slots.$$
rm -f "$pool"
mkfifo "$pool"
exec 9<>"$pool"
trap 'rm -f "$pool"' EXIT
take() {
  local count=${1:-1} slot
  for ((; count > 0; count--)); do
    read -r -n 1 -u 9 slot
  done
}
give() {
  printf "%${1:-1}s" "" | tr ' ' + >&9
}
give "$jobs"

# A full run of the CI list in both simulators hands its event simulator
# results to the mutant run, which then need not run the unchanged copies again
if [ "$list" = dv/tests/ci.txt ] && [ -z "$only" ] && [ "$sims" != verilator ]; then
  export CI_RESULTS=$(cd "$results/sim2" && pwd) CI_RUNNER=$$
fi

# The make lines keep the caller's flags and variables but not its -j
makeflags=$(sed -E 's/(^| )(-j[0-9]*|--jobserver-(auth|fds)=[^ ]*)//g' <<<"${MAKEFLAGS:-}")
jobserver="-j$jobs --jobserver-auth=fifo:$PWD/$pool"
[[ $pool == /* ]] && jobserver="-j$jobs --jobserver-auth=fifo:$pool"
if [[ $makeflags == *' -- '* ]]; then
  makeflags="${makeflags%% -- *} $jobserver -- ${makeflags#* -- }"
else
  makeflags="$makeflags $jobserver"
fi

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
  local label=$1 ok=$2 reason=$3 seconds=$4
  if [ -n "$reason" ]; then
    if [ "$ok" = yes ]; then
      echo "XPASS $label ($seconds s, listed as known: $reason)"
    else
      echo "KNOWN $label ($seconds s): $reason"
    fi
  elif [ "$ok" = yes ]; then
    echo "ok    $label ($seconds s)"
  else
    echo "FAIL  $label ($seconds s, log: $build/logs/$label.log)"
  fi
}

# VERILATOR BUILDS
# Lines with the same top, file list and C sources share one binary, named
# after the first of them (the top-level tests' is "top"). The binaries count
# lines, branches and cover properties. Sources under dv/ get no line
# counters, which would only slow the runs, but keep their cover properties.
# The file "built" holds the status of the build.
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
    cc -std=gnu11 -O2 -fPIC -c "$source" -o "$object" >>"$log" 2>&1 || { echo 1 >"$dir/built.part"; mv "$dir/built.part" "$dir/built"; return; }
    case $object in
      /*) objects+=("$object") ;;
      *) objects+=("$PWD/$object") ;;
    esac
  done
  verilator --binary --assert --timing -Wno-fatal -j "$build_slots" -O1 --x-assign unique --x-initial unique \
    "${options[@]}" \
    -CFLAGS -O1 -Mdir "$dir" -o "tb_$name" --top-module "$top" -f "$filelist" "${objects[@]}" -LDFLAGS -lm \
    >>"$log" 2>&1
  echo $? >"$dir/built.part"
  mv "$dir/built.part" "$dir/built"
}
build_slots=$((jobs > 1 ? 2 : 1))

# ONE RUN
# Runs one simulator of a line (half v or e), both one after the other (s),
# or a Python or make line (x), and writes a result file per simulator, which
# appears only once that run has ended. The two simulators of a line may end
# in the same moment, so each writes its result under a name of its own first.
run_half() {
  local index=$1 half=$2 line=${lines[$1]//build\/ci\//$build/}
  local kind name seed top dut filelist sources reason="" label log code ok extra plusargs binary start
  [[ $line == *"# known:"* ]] && reason=${line#*# known: }
  read -r kind name seed top dut filelist sources <<<"${line%%#*}"
  extra=""
  [[ $sources == *+* ]] && extra="+${sources#*+}"
  sources=${sources%%+*}
  start=$SECONDS

  if [ "$half" = x ]; then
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
        MAKEFLAGS=$makeflags make -s "$seed" >"$log" 2>&1
        code=$?
        ;;
      *)
        echo "FAIL  unknown kind $kind in $list" >"$results/$index.x"
        return
        ;;
    esac
    if verdict "$code" "$log" "$kind"; then ok=yes; else ok=no; fi
    record "$label" "$ok" "$reason" $((SECONDS - start)) >"$results/$index.x.part"
    mv "$results/$index.x.part" "$results/$index.x"
    return
  fi

  if [ "$half" != e ]; then
    label="${kind}_${name}_s${seed}"
    log="$build/logs/$label.log"
    plusargs="+seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 $extra"
    [ "$counters" = 0 ] || plusargs="$plusargs +verilator+coverage+file+$coverage/$label.dat"
    [ "$kind" = top ] && plusargs="$plusargs +test=$name"
    binary=${binaries[$index]}
    rm -f "$coverage/$label.dat"
    if [ "$(cat "$build/vl_$binary$plain/built" 2>/dev/null)" = 0 ]; then
      timeout "${TIMEOUT:-900}" "$build/vl_$binary$plain/tb_$binary" $plusargs >"$log" 2>&1
      code=$?
    else
      cp "$build/logs/build_$binary$plain.log" "$log" 2>/dev/null
      code=1
    fi
    if verdict "$code" "$log"; then ok=yes; else ok=no; fi
    record "$label" "$ok" "$reason" $((SECONDS - start)) >"$results/$index.v.part"
    mv "$results/$index.v.part" "$results/$index.v"
    start=$SECONDS
  fi

  if [ "$half" != v ]; then
    # Same test in the team's simulator from a random start state
    reason=""
    label="${kind}_${name}_s${seed}_sim2"
    log="$build/logs/$label.log"
    plusargs="+seed=$seed $extra"
    [ "$kind" = top ] && plusargs="$plusargs +test=$name"
    FILES="-f $filelist $sources" TOP=$top SEED=$seed DUT=$dut PLUSARGS=$plusargs \
      timeout "${TIMEOUT:-900}" bash -c "eval \"\$SIM2_RUN\"" >"$log" 2>&1
    code=$?
    if verdict "$code" "$log"; then ok=yes; else ok=no; fi
    record "$label" "$ok" "$reason" $((SECONDS - start)) >"$results/$index.e.part"
    cp "$results/$index.e.part" "$results/sim2/$label.part"
    mv "$results/sim2/$label.part" "$results/sim2/$label"
    mv "$results/$index.e.part" "$results/$index.e"
  fi
}

# LINES
# For each selected line: the result files it leaves (outputs), the jobs it
# runs (halves), the Verilator binary it needs and the line it waits for
declare -a lines=() names=() kinds=() outputs=() halves=() binaries=() after=()
declare -A build_of=()
declare -a builds=()
while read -r line; do
  case $line in '' | '#'*) continue ;; esac
  read -r kind name seed top dut filelist sources <<<"${line%%#*}"
  [ -n "$only" ] && [ "$name" != "$only" ] && name=""
  index=${#lines[@]}
  lines+=("$line")
  kinds+=("$kind")
  names+=("$name")
  outputs+=("")
  halves+=("")
  binaries+=("")
  after+=("")
  [ -z "$name" ] && continue
  [[ $line =~ \#\ *after:\ *([A-Za-z0-9_]+) ]] && after[index]=${BASH_REMATCH[1]}
  case $kind in
    unit | top)
      [ "$sims" != event ] && outputs[index]="v"
      [ "$sims" != verilator ] && outputs[index]="${outputs[index]} e"
      outputs[index]=${outputs[index]# }
      halves[index]=${outputs[index]}
      # Both simulators of a line that writes a file under build/ci/ write the
      # same file, so they run one after the other
      [[ $line == *build/ci/* ]] && [ "$sims" = both ] && halves[index]=s
      if [ "$sims" != event ]; then
        read -ra words <<<"$top $filelist ${sources%%+*}"
        key="${words[*]}"
        if [ -z "${build_of[$key]:-}" ]; then
          binary=$name
          [ "$kind" = top ] && binary=top
          build_of[$key]=$binary
          builds[index]="$binary $top $filelist ${sources%%+*}"
        fi
        binaries[index]=${build_of[$key]}
      fi
      ;;
    *)
      outputs[index]=x
      halves[index]=x
      ;;
  esac
done <"$list"

# A line has ended once every result file it leaves is there
ended() {
  local index=$1 output
  for output in ${outputs[$1]}; do
    [ -e "$results/$index.$output" ] || return 1
  done
}

# Prints the results of the lines that have ended, in list order
printed=0
flush() {
  local output
  while [ "$printed" -lt "${#lines[@]}" ]; do
    if [ -n "${names[$printed]}" ]; then
      ended "$printed" || return 0
      for output in ${outputs[$printed]}; do
        cat "$results/$printed.$output"
      done
    fi
    printed=$((printed + 1))
  done
}

# A job may start once its binary is built and the line it waits for has ended
ready() {
  local index=${1%% *} half=${1#* } earlier
  [ "$half" = b ] && return 0
  if [ "$half" = v ] || [ "$half" = s ]; then
    [ -e "$build/vl_${binaries[$index]}$plain/built" ] || return 1
  fi
  [ -z "${after[$index]}" ] && return 0
  for ((earlier = 0; earlier < index; earlier++)); do
    [ "${names[$earlier]}" = "${after[$index]}" ] || continue
    ended "$earlier" || return 1
  done
}

# JOBS
# The build of the top-level testbench comes first, then the make lines, which
# hold the longest runs, then the other builds and then the other lines, both
# in list order. A build (b) holds two slots.
queue=()
for index in "${!builds[@]}"; do
  [ "${kinds[$index]}" = top ] && queue+=("$index b")
done
for index in "${!lines[@]}"; do
  [ "${kinds[$index]}" = make ] && [ -n "${halves[$index]}" ] && queue+=("$index x")
done
for index in "${!builds[@]}"; do
  [ "${kinds[$index]}" != top ] && queue+=("$index b")
done
for index in "${!lines[@]}"; do
  [ "${kinds[$index]}" = make ] && continue
  for half in ${halves[$index]}; do
    queue+=("$index $half")
  done
done

if [ "${#builds[@]}" -gt 0 ]; then
  printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' >"$build/testbench.vlt"
  for entry in "${builds[@]}"; do
    rm -f "$build/vl_${entry%% *}$plain/built"
  done
fi

# A job that is not ready hands its slot back for two seconds
while [ "${#queue[@]}" -gt 0 ]; do
  take
  chosen=-1
  for position in "${!queue[@]}"; do
    if ready "${queue[$position]}"; then
      chosen=$position
      break
    fi
  done
  if [ "$chosen" -lt 0 ]; then
    give
    flush
    sleep 2
    continue
  fi
  job=${queue[$chosen]}
  unset "queue[$chosen]"
  queue=("${queue[@]}")
  if [ "${job#* }" = b ]; then
    take $((build_slots - 1))
    {
      build_one ${builds[${job%% *}]}
      give "$build_slots"
    } &
  else
    {
      run_half $job
      give
    } &
  fi
  flush
done
while [ -n "$(jobs -pr)" ]; do
  wait -n
  flush
done
flush

# SUMMARY
# A run that left no result file counts as failed
summary=$(for index in "${!lines[@]}"; do
  [ -z "${names[$index]}" ] && continue
  for output in ${outputs[$index]}; do
    cat "$results/$index.$output" 2>/dev/null || echo "FAIL  ${names[$index]} (no result)"
  done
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

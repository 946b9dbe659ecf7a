#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."

# With --proofs the equivalence proofs of the rows listed as equivalent run
# as well, once those rows have run
proofs=0
[ "${1:-}" = --proofs ] && proofs=1 && shift
only=${1:-}
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
tests=dv/tests/ci.txt
work=${BUILD:-build}/mutants
jobs=${JOBS:-8}
limit=${TIMEOUT:-1800}

if [ -z "${SIM2_RUN:-}" ] || [ -z "${SIM2_BUILD:-}" ]; then
  echo "run.sh: SIM2_RUN and SIM2_BUILD are not set, run it through make mutants" >&2
  exit 1
fi
mkdir -p "$work"
export work limit tests

# SLOTS
# Each run holds one slot of the make jobserver of the caller, or of a pool of
# JOBS slots of its own. The slot of this script goes back to the pool while
# it waits and is taken again at the end, unless the run was interrupted.
# That read gives up after ten minutes, so that the run cannot hang on a pool
# nobody fills.
take() {
  local slot
  read -r -n 1 -u 9 slot
}
give() {
  printf + >&9
}
pool=$(grep -oE -- '--jobserver-auth=fifo:[^ ]+' <<<"${MAKEFLAGS:-}" | tail -n 1)
pool=${pool#*fifo:}
if [ -n "$pool" ] && [ -p "$pool" ]; then
  exec 9<>"$pool"
  give
  trap 'read -r -t 600 -n 1 -u 9 slot' EXIT
  trap 'trap - EXIT; exit 1' INT TERM
else
  pool=$(cd "$work" && pwd)/slots.$$
  rm -f "$pool"
  mkfifo "$pool"
  exec 9<>"$pool"
  trap 'rm -f "$pool"' EXIT
  printf "%${jobs}s" "" | tr ' ' + >&9
  export MAKEFLAGS="${MAKEFLAGS:-} -j$jobs --jobserver-auth=fifo:$pool"
fi

# VERDICT
# The same rule as the test runner: exit 0, a pass line and no failure line.
# A failed check, an assertion or the testbench's watchdog kills a mutant. A
# build error, a wall-clock time-out, a line that no longer holds the old text
# or a test that fails on the unchanged copy means the row could not run.
verdict() {
  local code=$1 log=$2
  [ "$code" -eq 0 ] || return 1
  grep -Eq '^\s*[0-9]+ passed, [1-9][0-9]* failed' "$log" && return 1
  grep -Eq '%Error|Assertion failed|\bFAIL(ED)?\b' "$log" && return 1
  grep -Eq 'PASS|^\s*[1-9][0-9]* passed, 0 failed' "$log"
}

# ONE COPY, ONE TEST
# Arguments: directory, test name, then for a mutant its file, line, old and new text
run_copy() {
  local dir=$1 test=$2 file=${3:-} line=${4:-} old=${5:-} new=${6:-}
  rm -rf "$dir"
  mkdir -p "$dir/build/ci"
  cp -r rtl dv "$dir/"

  if [ -n "$file" ]; then
    if ! OLD=$old NEW=$new awk -v target="$line" '
      NR == target {
        old = ENVIRON["OLD"]
        count = 0
        rest = $0
        while ((at = index(rest, old)) > 0) {
          count++
          rest = substr(rest, at + length(old))
        }
        if (count != 1) exit 3
        at = index($0, old)
        $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(old))
      }
      { print }' "$file" >"$dir/$file"; then
      local moved
      moved=$(grep -n -F -- "$old" "$file" | cut -d : -f 1 | paste -s -d ' ')
      echo "could not run: old text not found exactly once at $file:$line (found at lines: ${moved:-none})" \
        >"$dir/result"
      return
    fi
  fi

  # A test named top_NAME is the top-level line NAME, which takes +test=NAME
  local kind name seed top dut filelist sources extra="" pattern="^unit\s+$test\s"
  [[ $test == top_* ]] && pattern="^top\s+${test#top_}\s"
  read -r kind name seed top dut filelist sources < <(grep -E -m 1 "$pattern" "$tests" | sed 's/#.*//')
  if [ -z "${name:-}" ]; then
    echo "could not run: no test $test in $tests" >"$dir/result"
    return
  fi
  [[ $sources == *+* ]] && extra="+${sources#*+}"
  [ "$kind" = top ] && extra="$extra +test=$name"
  sources=${sources%%+*}

  if ! (cd "$dir" && FILES="-f $filelist $sources" TOP=$top \
    bash -c 'eval "exec $SIM2_BUILD"' >build.log 2>&1); then
    echo "could not run: build error ($(grep -m 1 -i error "$dir/build.log"))" >"$dir/result"
    return
  fi

  local code start=${EPOCHREALTIME/./}
  (cd "$dir" && FILES="-f $filelist $sources" TOP=$top SEED=$seed DUT=$dut \
    PLUSARGS="+seed=$seed $extra" \
    timeout -k 10 "$limit" bash -c 'eval "exec $SIM2_RUN"' >test.log 2>&1)
  code=$?
  echo $(((${EPOCHREALTIME/./} - start) / 1000)) >"$dir/milliseconds"
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    echo "could not run: wall-clock time-out after $limit s" >"$dir/result"
  elif verdict "$code" "$dir/test.log"; then
    echo "passed" >"$dir/result"
  else
    echo "failed ($(grep -m 1 -E '%Error|Assertion failed|\bFAIL(ED)?\b|ERROR|[1-9][0-9]* failed' \
      "$dir/test.log" | cut -c 1-120))" >"$dir/result"
  fi
}

# UNCHANGED COPY FROM THE CI RUN
# Under a full CI run (CI_RESULTS) the result of the test's line in the event
# simulator stands for the run of an unchanged copy, which would be the same
# run: same sources, seed, plusargs and start state. Gives up when the CI
# runner ends without that result.
reuse_base() {
  local dir=$1 test=$2 kind name seed rest label file pattern="^unit\s+$2\s"
  [[ $test == top_* ]] && pattern="^top\s+${test#top_}\s"
  read -r kind name seed rest < <(grep -E -m 1 "$pattern" "$tests")
  [ -n "${name:-}" ] || return 1
  label="${kind}_${name}_s${seed}_sim2"
  file=$CI_RESULTS/$label
  while [ ! -e "$file" ]; do
    kill -0 "$CI_RUNNER" 2>/dev/null || return 1
    sleep 5
  done
  rm -rf "$dir"
  mkdir -p "$dir"
  grep -oE '\([0-9]+ s' "$file" | tr -dc 0-9 | sed 's/$/000/' >"$dir/milliseconds"
  : >"$dir/reused"
  if grep -Eq '^(ok|XPASS) ' "$file"; then
    echo "passed" >"$dir/result"
  else
    echo "failed ($label in the CI run: $(head -n 1 "$file"))" >"$dir/result"
  fi
}

# ROWS AND BASELINES
rows=$(grep -Ev '^(#|id\s)' "$table" | awk -F '\t' -v only="$only" 'only == "" || $1 == only')
if [ -z "$rows" ]; then
  echo "run.sh: no row $only in $table" >&2
  exit 1
fi

# Every test first runs once on an unchanged copy, because a row of a test
# that already fails proves nothing. Rows listed as equivalent start first, so
# that their proofs can start early. The other runs follow the order of their
# tests in the CI list, which puts the longest first, and each test's
# unchanged copy comes ahead of its rows.
position() {
  local pattern="^unit\s+$1\s"
  [[ $1 == top_* ]] && pattern="^top\s+${1#top_}\s"
  grep -n -m 1 -E "$pattern" "$tests" | cut -d : -f 1 | grep . || echo 0
}
declare -A positions=()
for test in $(cut -f 8 <<<"$rows" | sort -u); do
  positions[$test]=$(printf '%05d' "$(position "$test")")
done
runs=$({
  for test in "${!positions[@]}"; do
    printf '1 %s 0\t%s\t%s\n' "${positions[$test]}" "$work/base_$test" "$test"
  done
  while IFS=$'\t' read -r id unit class file line old new test listed; do
    group=1
    [[ ${listed:-} == equivalent* ]] && group=0
    printf '%s %s 1\t%s\t%s\t%s\t%s\t%s\t%s\n' "$group" "${positions[$test]}" "$work/$id" "$test" "$file" \
      "$line" "$old" "$new"
  done <<<"$rows"
} | sort -s -t $'\t' -k 1,1)
cut -f 2 <<<"$runs" | xargs rm -rf
rm -f "$work/rows_ended" "$work/proofs.log" "$work/proofs.status"

# PROOFS
# prove.sh writes its copies to the folders of the rows listed as equivalent,
# so it starts only once those rows have ended
prover=""
if [ "$proofs" = 1 ] && { [ -z "$only" ] || [[ $(cut -f 9 <<<"$rows") == equivalent* ]]; }; then
  {
    for id in $(awk -F '\t' '$9 ~ /^equivalent/ { print $1 }' <<<"$rows"); do
      while [ ! -e "$work/$id/result" ] && [ ! -e "$work/rows_ended" ]; do
        sleep 5
      done
    done
    dv/mutants/prove.sh $only >"$work/proofs.log" 2>&1
    echo $? >"$work/proofs.status"
  } </dev/null &
  prover=$!
fi

# RUNS
runners=()
while IFS=$'\t' read -r key dir test file line old new; do
  if [ -z "$file" ] && [ -n "${CI_RESULTS:-}" ] && [ -d "$CI_RESULTS" ]; then
    {
      reuse_base "$dir" "$test" || {
        take
        run_copy "$dir" "$test"
        give
      }
    } </dev/null &
    runners+=($!)
    continue
  fi
  take
  {
    run_copy "$dir" "$test" "$file" "$line" "$old" "$new"
    give
  } </dev/null &
  runners+=($!)
done <<<"$runs"
wait "${runners[@]}"
touch "$work/rows_ended"

# REPORT
# Passed counts killed rows, failed counts survivors and rows that could not
# run. A survivor whose result column says equivalent is accepted and counted
# apart; its proof is run by dv/mutants/prove.sh (make mutant-proofs). A
# survivor whose column says waived, with a reason, is counted apart as well:
# it is neither a kill nor a pass, and the table may hold at most two such
# rows. A row listed as equivalent or waived that is killed fails, because
# its entry is wrong, and every other survivor fails the run.
max_waived=2
passed=0
failed=0
accepted=0
waived=0
waived_ids=""
time_rows=0
while IFS=$'\t' read -r id unit class file line old new test listed; do
  result=$(cat "$work/$id/result" 2>/dev/null || echo "could not run: no result")
  base=$(cat "$work/base_$test/result" 2>/dev/null || echo "no result")
  verdict=failed
  if [ "$base" != passed ]; then
    result="could not run: $test does not pass on the unchanged copy ($base)"
  elif [ "$result" = passed ]; then
    result=survived
    if [[ ${listed:-} == equivalent* ]]; then
      result="survived, listed as equivalent"
      verdict=accepted
    elif [[ ${listed:-} =~ ^waived:\ *[^\ ] ]]; then
      result="survived, waived"
      verdict=waived
    elif [[ ${listed:-} == waived* ]]; then
      result="survived, listed as waived without a reason"
    fi
  elif [[ $result == failed* ]]; then
    result="killed${result#failed}"
    verdict=passed
    if [[ ${listed:-} == equivalent* ]] || [[ ${listed:-} == waived* ]]; then
      result="$result, but listed as ${listed%%:*}"
      verdict=failed
    fi
  fi
  milliseconds=$(cat "$work/$id/milliseconds" 2>/dev/null || echo 0)
  time_rows=$((time_rows + milliseconds))
  printf '%-4s %-10s %-8s %-12s %5.1f s  %s\n' "$id" "$unit" "$class" "$test" "$((milliseconds / 100))e-1" "$result"
  case $verdict in
    passed) passed=$((passed + 1)) ;;
    accepted) accepted=$((accepted + 1)) ;;
    waived)
      waived=$((waived + 1))
      waived_ids="$waived_ids $id"
      ;;
    *) failed=$((failed + 1)) ;;
  esac
done <<<"$rows"

# The waiver limit holds for the whole table, whichever rows ran
table_waived=$(grep -Ev '^(#|id\s)' "$table" | awk -F '\t' '$9 ~ /^waived/' | wc -l)
if [ "$table_waived" -gt "$max_waived" ]; then
  echo "the table waives $table_waived rows, more than $max_waived"
  failed=$((failed + 1))
fi

# Simulator time of the runs, without the builds
time_base=0
bases=0
reused=0
for test in $(cut -f 8 <<<"$rows" | sort -u); do
  milliseconds=$(cat "$work/base_$test/milliseconds" 2>/dev/null || echo 0)
  time_base=$((time_base + milliseconds))
  bases=$((bases + 1))
  [ -e "$work/base_$test/reused" ] && reused=$((reused + 1))
done
echo "simulator time: $((time_rows / 1000)) s in the rows, $((time_base / 1000)) s in the unchanged copies"
echo "unchanged copies: $reused of $bases taken from the runs of the test list"
echo "survivors listed as equivalent: $accepted (proofs: make mutant-proofs)"
echo "survivors waived: $waived${waived_ids:+ (${waived_ids# })}"
echo "$passed passed, $failed failed"
status=0
[ "$failed" -eq 0 ] || status=1
if [ -n "$prover" ]; then
  wait "$prover"
  cat "$work/proofs.log"
  [ "$(cat "$work/proofs.status" 2>/dev/null)" = 0 ] || status=1
fi
exit "$status"

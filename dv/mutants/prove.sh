#!/usr/bin/env bash
# Runs the equivalence proofs of the mutant table: every row whose result
# column says equivalent, or the row named by the argument. A row's proof is
# dv/mutants/ID.sby (SymbiYosys), dv/mutants/ID.eqy (eqy) or dv/mutants/ID.ys
# (a Yosys equivalence script), run from the repository root. The script
# applies the row's change itself: the mutant's file goes to build/mutants/ID/FILE, and a copy with its module renamed to
# NAME_gate to build/mutants/ID/gate.sv, so that a miter holds both copies.
# Prints one line per proof and a summary, and fails if any proof fails or
# if an equivalent row has no proof file.
set -uo pipefail
cd "$(dirname "$0")/../.."

only=${1:-}
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
work=${BUILD:-build}/mutants
proof_jobs=${PROOF_JOBS:-2}
proof_parallel=${PROOF_PARALLEL:-4}

rows=$(grep -Ev '^(#|id\s)' "$table" | awk -F '\t' -v only="$only" '
  only == "" && $9 ~ /^equivalent/ { print; next }
  only != "" && $1 == only { print }')
if [ -z "$rows" ]; then
  if [ -n "$only" ]; then
    echo "prove.sh: no row $only in $table" >&2
    exit 1
  fi
  echo "prove.sh: no equivalent row in $table" >&2
  exit 1
fi

# MUTANT COPY
# The same substitution as run.sh: the old text must occur exactly once on
# the row's line.
make_copy() {
  local id=$1 file=$2 line=$3 old=$4 new=$5
  local dir=build/mutants/$id module
  mkdir -p "$dir/$(dirname "$file")"
  OLD=$old NEW=$new awk -v target="$line" '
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
    { print }' "$file" >"$dir/$file" || return 1
  module=$(basename "$file" .sv)
  sed -E "s/^module $module\b/module ${module}_gate/" "$dir/$file" >"$dir/gate.sv"
  grep -q "^module ${module}_gate\b" "$dir/gate.sv"
}

mkdir -p "$work"
work_abs=$(cd "$work" && pwd)

# ONE PROOF
# Prints one line that starts with the row, then proved, FAILED or not listed
prove_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 listed=$6
  local log=$work/proof_$id.log start=$SECONDS status result
  if [ -n "$only" ] && [[ $listed != equivalent* ]]; then
    echo "$id: not listed as equivalent, no proof to run"
    return
  fi
  if ! make_copy "$id" "$file" "$line" "$old" "$new"; then
    echo "$id: FAILED, old text not found exactly once at $file:$line"
    return
  fi
  if [ -f "dv/mutants/$id.sby" ]; then
    rm -rf "$work/sby_$id"
    mkdir -p "$work/sby_$id"
    # A time limit, because the prover keeps the slot of a process it stops
    (cd dv/mutants && TMPDIR=/tmp timeout -k 60 "${TIMEOUT:-1800}" sby -f -j "$proof_jobs" --prefix "$work_abs/sby_$id/$id" \
      "$id.sby") >"$log" 2>&1
    status=$?
    result="$(grep -c '\] DONE (PASS' "$log") of $(grep -c '\] DONE (' "$log") tasks passed"
  elif [ -f "dv/mutants/$id.eqy" ]; then
    TMPDIR=/tmp eqy -j "$proof_jobs" -f "dv/mutants/$id.eqy" -d "$work/eqy_$id" >"$log" 2>&1
    status=$?
    result="eqy status $status"
  elif [ -f "dv/mutants/$id.ys" ]; then
    yosys -q -l "$work/yosys_$id.log" "dv/mutants/$id.ys" >"$log" 2>&1
    status=$?
    result="yosys status $status"
  else
    echo "$id: FAILED, no dv/mutants/$id.sby, $id.eqy or $id.ys"
    return
  fi
  if [ "$status" -eq 0 ]; then
    echo "$id: proved in $((SECONDS - start)) s ($result)"
  else
    echo "$id: FAILED after $((SECONDS - start)) s, status $status ($result; log: $log)"
  fi
}

# The proofs are independent, so PROOF_PARALLEL of them run at once, each
# with PROOF_JOBS solver jobs, and their lines are printed in table order.
# Under a make jobserver each proof holds one of its slots, and the solvers
# take their further jobs from it instead of PROOF_JOBS.
pool=$(grep -oE -- '--jobserver-auth=fifo:[^ ]+' <<<"${MAKEFLAGS:-}" | tail -n 1)
pool=${pool#*fifo:}
if [ -n "$pool" ] && [ -p "$pool" ]; then
  exec 9<>"$pool"
else
  pool=""
fi
ids=()
while IFS=$'\t' read -r id unit class file line old new test listed; do
  ids+=("$id")
  rm -f "$work/proof_$id.line"
  while [ "$(jobs -rp | wc -l)" -ge "$proof_parallel" ]; do
    wait -n
  done
  if [ -n "$pool" ]; then
    read -r -n 1 -u 9 slot
    {
      prove_one "$id" "$file" "$line" "$old" "$new" "${listed:-}" >"$work/proof_$id.line" 2>&1
      printf %s "$slot" >&9
    } &
  else
    prove_one "$id" "$file" "$line" "$old" "$new" "${listed:-}" >"$work/proof_$id.line" 2>&1 &
  fi
done <<<"$rows"
wait

proved=0
failed=0
for id in "${ids[@]}"; do
  if [ ! -s "$work/proof_$id.line" ]; then
    echo "$id: FAILED, the proof printed no result"
    failed=$((failed + 1))
    continue
  fi
  cat "$work/proof_$id.line"
  case $(head -n 1 "$work/proof_$id.line") in
    "$id: proved"*) proved=$((proved + 1)) ;;
    "$id: not listed"*) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "proofs: $proved proved, $failed failed"
[ "$failed" -eq 0 ]

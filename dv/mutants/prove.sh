#!/usr/bin/env bash
# Runs the SymbiYosys miter of a mutant row, dv/mutants/ID.sby, from the
# repository root after make mutants ID=ID has made the copy. The mutant's
# file is copied to build/mutants/ID/gate.sv with its module renamed to
# NAME_gate, so that the miter holds both copies.
set -euo pipefail
cd "$(dirname "$0")/../.."

id=${1:?usage: dv/mutants/prove.sh ID}
file=$(awk -F '\t' -v id="$id" '$1 == id { print $4 }' dv/mutants/table.tsv)
[ -n "$file" ] || { echo "prove.sh: no row $id" >&2; exit 1; }
[ -f "build/mutants/$id/$file" ] || { echo "prove.sh: run make mutants ID=$id first" >&2; exit 1; }
[ -f "dv/mutants/$id.sby" ] || { echo "prove.sh: no dv/mutants/$id.sby" >&2; exit 1; }

module=$(basename "$file" .sv)
sed -E "s/^module $module\b/module ${module}_gate/" "build/mutants/$id/$file" >"build/mutants/$id/gate.sv"
grep -q "^module ${module}_gate\b" "build/mutants/$id/gate.sv"
rm -rf "build/mutants/sby_$id"
mkdir -p "build/mutants/sby_$id"
cd dv/mutants
sby -f -j 2 --prefix "../../build/mutants/sby_$id/$id" "$id.sby" "${@:2}"

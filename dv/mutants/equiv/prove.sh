#!/usr/bin/env bash
# =============================================================================
# prove.sh : equivalence proof of one mutant against the original
# =============================================================================
# usage: prove.sh ID TOP FILE...   (FILE... is the original source list; the
# mutated file is made from the mutant table row ID)
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
id=$1
top=$2
shift 2

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
IFS=$'\t' read -r _ _ file _ <<< "$row"

work=$root/build/mutants/equiv/$id${PROOF_SUFFIX:-}
mkdir -p "$work"
"$root/dv/mutants/apply.sh" "$id" "$work/mutated.sv"

gold=()
gate=()
for source in "$@"; do
  gold+=("$root/$source")
  if [ "$source" = "$file" ]; then gate+=("$work/mutated.sv"); else gate+=("$root/$source"); fi
done

cat > "$work/prove.ys" <<EOS
read_slang ${gold[*]} --top $top
hierarchy -top $top
proc; memory; flatten; opt -full; opt_clean -purge
rename $top gold
design -stash gold
read_slang ${gate[*]} --top $top
hierarchy -top $top
proc; memory; flatten; opt -full; opt_clean -purge
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
EOS
yosys -q -l "$work/prove.log" "$work/prove.ys"
echo "equivalent $id"

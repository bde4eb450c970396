#!/usr/bin/env bash
# =============================================================================
# run.sh : runs mutants of the table against their tests
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
proved=$root/dv/mutants/equivalent.tsv
jobs=${MUTANT_JOBS:-4}
build_jobs=${MUTANT_BUILD_JOBS:-$(( ($(nproc) + jobs - 1) / jobs ))}

# -----------------------------------------------------------------------------
# Rows to run
# -----------------------------------------------------------------------------
ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' "$table")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "run.sh: the mutant table has no rows" >&2
  exit 1
fi

# Rows of top-level tests start first, because their builds take longest
mapfile -t ids < <(for id in "${ids[@]}"; do
  awk -F'\t' -v id="$id" '$1 == id { print ($8 ~ /^top-/ ? 0 : 1) "\t" id; found = 1 }
    END { if (!found) print 1 "\t" id }' "$table"
done | sort -s -k1,1n | cut -f2)

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
# A mutant is killed only when its test runs and fails. A build error or a
# wall-clock time-out leaves it not run, because neither shows that the test
# saw the fault.
run_mutant() {
  local id=$1 row unit file line class old new test copy results reason
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "not-run $id (no such row)"
    return
  fi
  IFS=$'\t' read -r _ unit file line class old new test <<< "$row"

  copy=$root/build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  if ! "$root/dv/mutants/apply.sh" "$id" "$copy/$file" 2> /dev/null; then
    echo "not-run $id (line $line of $file no longer holds the old text)"
    return
  fi

  # The verdict needs no coverage data, and a top-level build serves one run
  make -C "$copy" --no-print-directory COVER=0 TOP_OPT=-O1 TOP_JOBS="$build_jobs" "$test" \
    > "$copy/mutant.log" 2>&1 || true
  results=$copy/build/test/results.txt
  if [ ! -s "$results" ] || grep -q -E '^(error|timeout) ' "$results"; then
    echo "not-run $id (build error or time-out, see build/mutants/$id/mutant.log)"
  elif grep -q '^fail ' "$results"; then
    echo "killed $id"
  elif proof=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$proved") && [ -n "$proof" ]; then
    echo "equivalent $id ($proof)"
  elif reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers") && [ -n "$reason" ]; then
    echo "waived $id ($reason)"
  else
    echo "survived $id ($class, $file:$line)"
  fi
}

# -----------------------------------------------------------------------------
# All rows
# -----------------------------------------------------------------------------
report=$root/build/mutants/report.txt
mkdir -p "$(dirname "$report")"
: > "$report"
export -f run_mutant
export root table waivers proved build_jobs
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_mutant {}' | tee -a "$report"

killed=$(grep -c '^killed ' "$report" || true)
waived=$(grep -c '^waived ' "$report" || true)
equivalent=$(grep -c '^equivalent ' "$report" || true)
survived=$(grep -c '^survived ' "$report" || true)
not_run=$(grep -c '^not-run ' "$report" || true)
echo "mutants: $killed killed, $equivalent equivalent, $waived waived, $survived survived, $not_run not run"
[ "$survived" -eq 0 ] && [ "$not_run" -eq 0 ]

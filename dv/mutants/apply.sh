#!/usr/bin/env bash
# =============================================================================
# apply.sh : writes a copy of a source with one mutant applied
# =============================================================================
# usage: apply.sh ID OUT   (ID is a row of the mutant table, OUT the copy)
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
out=$2

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
if [ -z "$row" ]; then
  echo "apply.sh: no row $id" >&2
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"

# Edits above the line move it, so a line that no longer holds the old text
# is looked up by its text, which must then occur exactly once in the file.
if ! OLD=$old awk -v target="$line" \
     'NR == target { found = index($0, ENVIRON["OLD"]) } END { exit !found }' "$root/$file"; then
  moved=$(OLD=$old awk 'index($0, ENVIRON["OLD"]) { print NR }' "$root/$file")
  if [ "$(printf '%s\n' "$moved" | grep -c .)" -eq 1 ]; then
    line=$moved
  fi
fi

# A copy without the mutant would prove or test nothing, so it is refused
if ! OLD=$old NEW=$new awk -v target="$line" '
    NR == target {
      at = index($0, ENVIRON["OLD"])
      if (at == 0) exit 1
      $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
      applied = 1
    }
    { print }
    END { exit !applied }' "$root/$file" > "$out"; then
  echo "apply.sh: line $line of $file no longer holds the old text of $id" >&2
  exit 1
fi

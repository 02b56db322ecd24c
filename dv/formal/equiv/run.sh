#!/usr/bin/env bash
# Proves one row of the mutant table equivalent to the product RTL.
# Usage: run.sh ID PROOF   (PROOF names dv/formal/equiv/PROOF.sby)
set -uo pipefail
cd "$(dirname "$0")/../../.."

id=$1
proof=$2
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=${EQUIV_WORK:-build/equiv}/$proof
limit=${EQUIV_TIMEOUT:-600}
config=dv/formal/equiv/$proof.sby

fail() {
  echo "UNPROVED $id $proof: $1"
  exit 1
}

[ -f "$config" ] || fail "no $config"
command -v sby > /dev/null || fail "sby not found"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || fail "no row $id in $table"
IFS=$'\t' read -r _ file line _ old new _ <<< "$row"

# Gate copy: the row's change on its line, and the module renamed so that
# gold and gate can be read into one design
module=$(basename "$file" .sv)
rm -rf "$work"
mkdir -p "$work"
work=$(cd "$work" && pwd)
gate=$work/${module}_gate.sv

if [[ "$(sed -n "${line}p" "$file")" != *"$old"* ]]; then
  fail "$file:$line no longer holds '$old'"
fi
OLD="$old" NEW="$new" LINE="$line" MODULE="$module" perl -pe \
  'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ }
   s/^module \Q$ENV{MODULE}\E\b/module $ENV{MODULE}_gate/' "$file" > "$gate"
changed=$(diff "$file" "$gate" | grep -c '^>')
[ "$changed" -eq 2 ] || fail "gate copy differs from $file in $changed lines, not 2"

# An undecided proof, a time-out or a tool error is no proof
start=$SECONDS
EQUIV_GATE=$gate timeout "$limit" sby -f -d "$work/sby" "$config" > "$work/sby.log" 2>&1
status=$?
seconds=$((SECONDS - start))
if [ "$status" -eq 124 ]; then
  fail "time-out after $limit s"
fi
result=$(grep -o 'DONE ([A-Z]*' "$work/sby.log" | tail -n 1 | cut -d'(' -f2)
[ "$result" = PASS ] || fail "sby returned ${result:-nothing} (log $work/sby.log)"
depth=$(awk '$1 == "depth" { print $2 }' "$config")
echo "PROVED $id $file:$line '$old' -> '$new' ($proof, k-induction depth $depth, $seconds s)"

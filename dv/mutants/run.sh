#!/usr/bin/env bash
# Runs the planted faults of mutants.tsv, each on its own copy of the tree,
# and proves the rows that name a proof equivalent to the product.
# Usage: run.sh [ID ...]
set -uo pipefail
cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=${MUTANT_WORK:-build/mutants}
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"
results="$work/results.txt"

# A build error or a wall-clock time-out is never a kill. The testbench's own
# cycle watchdog fails the run, and that is a kill. A row whose test column
# reads sby:NAME is proved equivalent by dv/formal/equiv/NAME.sby instead.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy="$work/$id"
  if [[ "$test" == sby:* ]]; then
    local proof_log="$work/$id.proof"
    if EQUIV_WORK="$work/$id" dv/formal/equiv/run.sh "$id" "${test#sby:}" > "$proof_log" 2>&1; then
      grep '^PROVED' "$proof_log"
    else
      echo "NOT-RUN $id proof failed: $(tail -n 1 "$proof_log")"
    fi
    return
  fi
  local log="$copy/build/sim/$test/seed1.log"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z --cached --others --exclude-standard | tar --null -T - -cf - | tar -xf - -C "$copy"
  if [[ "$(sed -n "${line}p" "$copy/$file")" != *"$old"* ]]; then
    echo "NOT-RUN $id line gone: $file:$line no longer holds '$old'"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ }' "$copy/$file"
  if ! make -C "$copy" --no-print-directory BUILD=build JOBS=2 KGL_COVERAGE=0 "simv-$test" \
    > "$copy/build.out" 2>&1; then
    echo "NOT-RUN $id build error: $file:$line '$old' -> '$new' ($test)"
    return
  fi
  if make -C "$copy" --no-print-directory BUILD=build KGL_COVERAGE=0 TEST_TIMEOUT="$timeout" \
    "build/sim/$test/seed1.pass" >> "$copy/build.out" 2>&1; then
    echo "SURVIVED $id $file:$line '$old' -> '$new' ($test)"
  elif grep -q '^TIMEOUT' "$log" 2>/dev/null; then
    echo "NOT-RUN $id time-out after $timeout s: $file:$line ($test)"
  elif [ ! -f "$log" ]; then
    echo "NOT-RUN $id no log: $file:$line ($test)"
  else
    echo "KILLED $id $file:$line '$old' -> '$new' ($test)"
    rm -rf "$copy"
  fi
}
export -f run_one
export work
export timeout=${MUTANT_TIMEOUT:-1200}

wanted=" $* "
selected=" ${MUTANT_TESTS:-} "
: > "$work/waiting.txt"
# Proofs and top-level rows, the longest, start first
grep -v '^#' "$table" | awk -F'\t' '{ print ($7 ~ /^(sby:|kgl_top_)/ ? 0 : 1) "\t" $0 }' \
  | sort -s -k1,1n | cut -f2- | while IFS=$'\t' read -r id file line kind old new test; do
  if [ $# -gt 0 ] && [[ "$wanted" != *" $id "* ]]; then continue; fi
  if [ -n "${MUTANT_TESTS:-}" ] && [[ "$test" != sby:* ]] && [[ "$selected" != *" $test "* ]]; then
    echo "NOT-RUN $id test not passing yet: $test" >> "$work/waiting.txt"
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ > "$results.new"
cat "$results.new" "$work/waiting.txt" | sort -k2,2 > "$results"
rm -f "$results.new"
cat "$results"

# Summary
ids_of() { grep "$1" "$results" | awk '{print $2}' | tr '\n' ' ' | sed 's/ $//'; }
known=" ${MUTANT_KNOWN:-} "
killed=$(grep -c '^KILLED' "$results")
survivors=$(ids_of '^SURVIVED')
survived=$(grep -c '^SURVIVED' "$results")
unexpected=0
survivor_names=""
for id in $survivors; do
  if [[ "$known" == *" $id "* ]]; then
    survivor_names+=", $id known"
  else
    survivor_names+=", $id"
    unexpected=$((unexpected + 1))
  fi
done
proved=$(grep -c '^PROVED' "$results")
not_run=$(grep -c '^NOT-RUN' "$results")
reasons=""
for reason in "test not passing yet" "line gone" "build error" "time-out" "no log" "proof failed"; do
  ids=$(ids_of "^NOT-RUN [^ ]* $reason")
  [ -z "$ids" ] || reasons+="; $reason: $ids"
done
line="mutants: $killed killed, $survived survived"
[ -z "$survivor_names" ] || line+=" (${survivor_names#, })"
line+=", $proved proved equivalent, $not_run not run"
[ -z "$reasons" ] || line+=" (${reasons#; })"
echo "$line"

# Rows waiting for their test are listed as known issues. Everything else
# that did not end in a kill or a known survivor fails the run.
broken=$(grep -c '^NOT-RUN [^ ]* \(line gone\|build error\|time-out\|no log\|proof failed\)' "$results")
[ "$unexpected" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$killed" -gt 0 ]

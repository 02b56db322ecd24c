#!/usr/bin/env bash
# Applies mutants of mutants.tsv to copies of the tree and runs each one's test.
# A mutant is killed when its test fails; a build error is reported, not a kill.
# Usage: run.sh [ID ...]; MUTANT_TESTS limits the rows to those tests, and a
# survivor named in MUTANT_KNOWN is reported apart (the README lists it).
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"

# One mutant: prints KILLED, SURVIVED, GONE or BUILD with its row
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$copy"
  if [[ "$(sed -n "${line}p" "$copy/$file")" != *"$old"* ]]; then
    echo "GONE $id $file:$line no longer holds '$old'"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ }' "$copy/$file"
  if ! make -C "$copy" --no-print-directory BUILD=build JOBS=2 "build/sim/$test/simv" \
    > "$copy/build.out" 2>&1; then
    echo "BUILD $id $file:$line does not build"
    return
  fi
  if make -C "$copy" --no-print-directory BUILD=build "build/sim/$test/seed1.pass" \
    >> "$copy/build.out" 2>&1; then
    echo "SURVIVED $id $file:$line '$old' -> '$new' ($test)"
  else
    echo "KILLED $id $file:$line '$old' -> '$new' ($test)"
    rm -rf "$copy"
  fi
}
export -f run_one
export work

wanted=" $* "
selected=" ${MUTANT_TESTS:-} "
grep -v '^#' "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  if [ $# -gt 0 ] && [[ "$wanted" != *" $id "* ]]; then continue; fi
  if [ -n "${MUTANT_TESTS:-}" ] && [[ "$selected" != *" $test "* ]]; then continue; fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$work/results.txt"

known=" ${MUTANT_KNOWN:-} "
killed=$(grep -c '^KILLED' "$work/results.txt")
survived=0
while read -r outcome id rest; do
  if [[ "$known" == *" $id "* ]]; then
    echo "KNOWN-SURVIVOR $id"
  else
    survived=$((survived + 1))
  fi
done < <(grep '^SURVIVED' "$work/results.txt")
other=$(grep -c '^GONE\|^BUILD' "$work/results.txt")
echo "mutants: $killed killed, $survived survived, $other not run"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ] && [ "$killed" -gt 0 ]

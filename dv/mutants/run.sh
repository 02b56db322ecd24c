#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of the tree and runs its test.
# A mutant is killed when the test fails; a build error is reported, not a kill.
# Usage: run.sh [ID ...]   (default: every row whose test is listed in CI_MUTANT_TESTS or all)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=${MUTANT_WORK:-build/mutants}
mkdir -p "$work"
wanted=" $* "
killed=0
survived=0
broken=0

while IFS=$'\t' read -r id file line kind old new test; do
  [[ "$id" == \#* ]] && continue
  if [ $# -gt 0 ] && [[ "$wanted" != *" $id "* ]]; then continue; fi
  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$copy"
  text=$(sed -n "${line}p" "$copy/$file")
  if [[ "$text" != *"$old"* ]]; then
    echo "GONE $id $file:$line no longer holds '$old'"
    broken=$((broken + 1))
    continue
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ }' "$copy/$file"
  seed=1
  make -C "$copy" --no-print-directory BUILD=build "build/sim/$test/simv" > "$copy/build.out" 2>&1
  if [ $? -ne 0 ]; then
    echo "BUILD $id $file:$line does not build"
    broken=$((broken + 1))
    continue
  fi
  if make -C "$copy" --no-print-directory BUILD=build "build/sim/$test/seed$seed.pass" >> "$copy/build.out" 2>&1; then
    echo "SURVIVED $id $file:$line '$old' -> '$new' ($test)"
    survived=$((survived + 1))
  else
    echo "KILLED $id $file:$line '$old' -> '$new' ($test)"
    killed=$((killed + 1))
    rm -rf "$copy"
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken not run"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]

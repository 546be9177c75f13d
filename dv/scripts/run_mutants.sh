#!/usr/bin/env bash
# make mutants: the mutation campaign of dv/mutants/mutants.tsv (deliberate test bugs, each
# applied only to a copy of the tree, never to the product).
# For each row: copies the tracked files of rtl/, dv/ and the Makefile to
# build/mutants/<id>/tree, replaces the row's old text by its new text in the copy (the old text
# must occur exactly once in the file, else the mutant cannot be applied), then
#   - result KILLED or WAIVED: builds the row's test from the copy and runs it on the row's seed
#     (dv/scripts/run_test.sh of the copy, build folder build/mutants/<id>/run); the outcome is
#     KILLED when the run's log holds TEST FAILED or a failed assertion (a scoreboard, checker or
#     cycle watchdog failure), SURVIVED when the test passes;
#   - a row whose plusargs column is not "-" runs its test with those run-time plusargs (a
#     tighter +WATCHDOG, so that a hang ends by the test's cycle watchdog inside the runner's
#     wall-clock limit); each such test also runs on an unmutated copy with them (BASE-<test>),
#     which must pass;
#   - result EQUIVALENT: runs the row's eqy proof (its test column names dv/mutants/<id>.eqy)
#     between the product's file and the copy's mutated file; the outcome is EQUIVALENT only
#     when eqy proves every partition.
# A row passes when its outcome is the table's result (WAIVED expects SURVIVED). A build error,
# a missing log, a crash without a test verdict, the runner's wall-clock limit, text that cannot
# be applied or an undecided proof fails the row: none of them is a kill.
# Prints one PASS or FAIL line per mutant and closes with "N passed, N failed".
# Usage: bash dv/scripts/run_mutants.sh [ID ...]   (default every row; VG_JOBS mutants at once,
# default the number of cores: each mutant runs one build at a time)
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root" || exit 2
table=dv/mutants/mutants.tsv
out="$root/build/mutants"
mkdir -p "$out"
jobs="${VG_JOBS:-$(nproc)}"
if [ ! -f "$table" ]; then
  echo "FAIL mutants: $table not found"
  echo "0 passed, 1 failed"
  exit 1
fi
ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ && $1 != "id" && NF > 0 { print $1 }' "$table")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "FAIL mutants: no mutant in $table"
  echo "0 passed, 1 failed"
  exit 1
fi
# The tests that a row runs with its own plusargs also run unmutated with them (BASE-<test>):
# the product must pass them.
sel="$(printf '%s\n' "${ids[@]}")"
mapfile -t bases < <(awk -F'\t' -v sel="$sel" 'BEGIN { n = split(sel, a, "\n");
    for (i = 1; i <= n; i++) want[a[i]] = 1 }
  !/^#/ && ($1 in want) && $12 != "" && $12 != "-" { print "BASE-" $8 }' "$table" | sort -u)
ids=("${bases[@]}" "${ids[@]}")
t_start=$SECONDS
export root out table
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash "$root/dv/scripts/run_mutant_one.sh" {}
pass=0
fail=0
for id in "${ids[@]}"; do
  line="$(cat "$out/$id/verdict" 2>/dev/null)"
  [ -n "$line" ] || line="FAIL $id: no verdict (the mutant's run did not finish)"
  echo "$line"
  case "$line" in
    PASS\ *) pass=$((pass + 1)) ;;
    *) fail=$((fail + 1)) ;;
  esac
done
echo "mutants wall seconds $((SECONDS - t_start)) with VG_JOBS=$jobs"
echo "${pass} passed, ${fail} failed"
[ "$fail" -eq 0 ]

#!/usr/bin/env bash
# One mutant of dv/mutants/mutants.tsv (see run_mutants.sh): copy, apply, run, classify. Writes
# build/mutants/<id>/verdict (one PASS or FAIL line) and the details beside it.
# Usage: bash dv/scripts/run_mutant_one.sh ID
set -u
id="$1"
root="${root:-$(cd "$(dirname "$0")/../.." && pwd)}"
cd "$root" || exit 2
table="${table:-dv/mutants/mutants.tsv}"
out="${out:-$root/build/mutants}"
d="$out/$id"
rm -rf "$d"
mkdir -p "$d/tree"
verdict() {
  echo "$1" > "$d/verdict"
  exit 0
}
# BASE-<test>: the unmutated copy run on the test with the plusargs of the first row that names
# both, which must pass (a tighter watchdog must not fail the product).
base=0
case "$id" in
  BASE-*)
    base=1
    row="$(awk -F'\t' -v t="${id#BASE-}" '!/^#/ && $8 == t && $12 != "-"' "$table" | head -n 1)"
    ;;
  *) row="$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")" ;;
esac
[ -n "$row" ] || verdict "FAIL $id: not in $table"
IFS=$'\t' read -r _ file line _ _ old new test seed _ result plus <<< "$row"
[ -n "${plus:-}" ] || verdict "FAIL $id: row has fewer than 12 columns"
# The copy: the files git tracks (or would track) under rtl/, dv/ and the Makefile.
if git -C "$root" rev-parse --is-inside-work-tree > /dev/null 2>&1; then
  git -C "$root" ls-files -co --exclude-standard -- Makefile rtl dv \
    | tar -C "$root" -cf - -T - | tar -C "$d/tree" -xf -
else
  tar -C "$root" --exclude=build -cf - Makefile rtl dv | tar -C "$d/tree" -xf -
fi
[ -f "$d/tree/$file" ] || verdict "FAIL $id: cannot apply ($file not in the copy)"
# A BASE run keeps the copy unmutated.
if [ "$base" -eq 1 ]; then
  result=BASE
  at="unmutated"
else
  OLD="$old" NEW="$new" python3 - "$d/tree/$file" > "$d/apply.txt" 2>&1 <<'PY'
import os
import sys
p = sys.argv[1]
# A backslash and n in a row's text stand for a line break: a row whose drawn line now occurs
# more than once gives the line before it as context (only the drawn line differs).
old = os.environ["OLD"].replace("\\n", "\n")
new = os.environ["NEW"].replace("\\n", "\n")
s = open(p).read()
n = s.count(old)
if n != 1 or old == new:
    print(f"old text occurs {n} times")
    sys.exit(1)
open(p, "w").write(s.replace(old, new, 1))
print(f"applied at line {s[:s.index(old)].count(chr(10)) + 1}")
PY
  [ $? -eq 0 ] ||
    verdict "FAIL $id: cannot apply ($(cat "$d/apply.txt"), drawn line $line of $file)"
  at="$(cat "$d/apply.txt")"
fi
# Run-time plusargs of the row (a tighter +WATCHDOG, so that a hang ends by the test's cycle
# watchdog within the runner's wall-clock limit), added to the test in the copy only.
if [ "$plus" != "-" ]; then
  echo "${test}_PLUSARGS += $plus" > "$d/tree/dv/tests/zz_mutant_plusargs.mk"
  at="$at, $plus"
fi

case "$result" in
  EQUIVALENT*)
    # The proof: the eqy script named in the test column, run with GOLD (the product's file)
    # and GATE (the copy's mutated file) substituted.
    proof="$root/$test"
    [ -f "$proof" ] || verdict "FAIL $id: proof $test not found"
    mkdir -p "$d/eqy"
    sed -e "s#@GOLD@#$root/$file#g" -e "s#@GATE@#$d/tree/$file#g" -e "s#@INC@#$root/rtl/include#g" \
      "$proof" > "$d/eqy/$id.eqy"
    command -v eqy > /dev/null || verdict "FAIL $id: eqy not found"
    (cd "$d/eqy" && timeout 900 eqy -f "$id.eqy" > eqy.log 2>&1)
    rc=$?
    if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$d/eqy/eqy.log"; then
      verdict "PASS $id EQUIVALENT: $file ($at), proved by eqy ($test)"
    fi
    verdict "FAIL $id: eqy did not prove equivalence (rc $rc, see $d/eqy/eqy.log)"
    ;;
  KILLED*|WAIVED*|BASE) ;;
  *) verdict "FAIL $id: unknown result '$result' in the table" ;;
esac

t0=$SECONDS
(
  cd "$d/tree" || exit 2
  export VG_BUILD_DIR="$d/run"
  export CCACHE_DIR="$out/ccache"
  export CCACHE_BASEDIR="$d"
  export CCACHE_NOHASHDIR=true
  bash dv/scripts/run_test.sh "$test" "$seed"
) > "$d/run.txt" 2>&1
secs=$((SECONDS - t0))
log="$d/run/$test/run_seed$seed.log"
if grep -q "build error" "$d/run.txt" || [ ! -f "$log" ]; then
  verdict "FAIL $id: build error or no log, not a kill (see $d/run.txt)"
fi
if grep -q "wall-clock limit" "$d/run.txt"; then
  verdict "FAIL $id: wall-clock limit of the runner reached, not a kill (see $log)"
fi
if grep -q -E "TEST FAILED|Assertion failed" "$log"; then
  outcome=KILLED
  why="$(grep -m 1 -E "TEST FAILED|Assertion failed" "$log" | cut -c1-120)"
elif grep -q "TEST PASSED" "$log" && ! grep -q "%Error" "$log" \
    && grep -q "^PASS $test seed $seed" "$d/run.txt"; then
  outcome=SURVIVED
  why="test passed"
else
  verdict "FAIL $id: no test verdict in the log (a crash is not a kill; see $log)"
fi
case "$result:$outcome" in
  BASE:SURVIVED)
    verdict "PASS $id: $test seed $seed passes on the product with $plus ($secs s)" ;;
  BASE:KILLED)
    verdict "FAIL $id: $test seed $seed fails on the product with $plus ($why)" ;;
  KILLED*:KILLED)
    verdict "PASS $id KILLED by $test seed $seed ($secs s; $at): $why" ;;
  WAIVED*:SURVIVED)
    verdict "PASS $id WAIVED (survives $test seed $seed, $secs s): ${result#WAIVED}" ;;
  WAIVED*:KILLED)
    verdict "FAIL $id: table says WAIVED but $test seed $seed kills it ($why)" ;;
  *)
    verdict "FAIL $id: SURVIVED $test seed $seed ($secs s), table says $result" ;;
esac

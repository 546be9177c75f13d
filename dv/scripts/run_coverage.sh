#!/usr/bin/env bash
# make coverage: RTL line and branch coverage of rtl/ (both configurations, every unit and
# top-level test), the test plan's covergroup cover points and the corner-case cover properties,
# from the runs of make test (doc/testplan.rst, "Coverage").
# make test builds every bench with coverage and each run writes its data file beside its log
# (dv/scripts/run_test.sh), so the runs are shared: with COV_REUSE=1 (.ci/run, after make test)
# this script takes the runs of the last make test in $VG_BUILD_DIR (default build/test);
# without, it first runs every registered test (dv/scripts/run_all.sh, log in
# build/coverage/test.log). It merges the data files of the passing runs with
# verilator_coverage into build/coverage/merged.dat and checks them with cov_report.py; closes
# with "N passed, N failed". A registered run missing from the results, a passing run without
# a data file, a failed merge, an unparsed data line or a missing unit fails; failed runs
# (counted by make test) and failed runs of known-issue tests are listed, not merged.
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root" || exit 2
broot="${VG_BUILD_DIR:-build/test}"
out="build/coverage"
rm -rf "$out"
mkdir -p "$out"
tests="$(make -s --no-print-directory list-tests | tr '\n' ' ')"
if [ "${COV_REUSE:-0}" != "1" ]; then
  bash dv/scripts/run_all.sh $tests > "$out/test.log" 2>&1
  echo "INFO  make test runs: $(tail -n 1 "$out/test.log") (log $out/test.log)"
fi
res="$broot/results.txt"
fails=0
if [ ! -s "$res" ]; then
  echo "FAIL no results of make test in $res"
  echo "0 passed, 1 failed"
  exit 1
fi
# Every registered run: test and seeds in one make call (as run_all.sh reads them).
us=$'\x1f'
dump="$(make -s --no-print-directory print-var VAR=VG_RUN_ALL_DUMP VG_RUN_ALL_NAMES="$tests" \
  "VG_RUN_ALL_DUMP=\$(foreach t,\$(VG_RUN_ALL_NAMES),\$(t)${us}\$(\$(t)_SEEDS)${us}@@)")"
: > "$out/runs.txt"
nrun=0
while IFS="$us" read -r t seeds _; do
  t="${t//[[:space:]]/}"
  [ -n "$t" ] || continue
  [ -n "${seeds// /}" ] || seeds="1"
  for s in $seeds; do
    nrun=$((nrun + 1))
    if grep -q "^PASS ${t} seed ${s} " "$res"; then
      echo "${t} ${s} ${broot}/${t}/run_seed${s}.dat" >> "$out/runs.txt"
    elif grep -q "^KNOWN ${t} seed ${s}:" "$res"; then
      echo "INFO  ${t} seed ${s}: known-issue run failed, its data are not merged"
    elif grep -q "^FAIL ${t} seed ${s}:" "$res"; then
      echo "INFO  ${t} seed ${s}: failed in make test, its data are not merged"
    else
      echo "FAIL run ${t} seed ${s}: not in the results of make test ($res)"
      fails=$((fails + 1))
    fi
  done
done < <(printf '%s' "$dump" | sed 's/@@/\n/g')
echo "INFO  $(wc -l < "$out/runs.txt") passing runs of ${nrun} registered runs to merge"
mapfile -t dats < <(cut -d' ' -f3 "$out/runs.txt")
merge_ok=0
t0=$SECONDS
if [ ${#dats[@]} -gt 0 ] && verilator_coverage -write "$out/merged.dat" "${dats[@]}" \
    > "$out/merge.log" 2>&1; then
  merge_ok=1
fi
echo "INFO  merge of ${#dats[@]} data files: $((SECONDS - t0)) s"
if [ "$merge_ok" != 1 ]; then
  echo "FAIL merge: verilator_coverage -write failed or no passing run (see $out/merge.log)"
  fails=$((fails + 1))
fi
python3 dv/scripts/cov_report.py "$out/merged.dat" "$out/runs.txt" \
  dv/coverage/exclusions.txt "$root" > "$out/report.txt" 2>&1
rc=$?
grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$out/report.txt"
if [ $rc -ne 0 ] && ! grep -q '^FAIL ' "$out/report.txt"; then
  echo "FAIL cov_report.py ended with status $rc"
  fails=$((fails + 1))
fi
p=$(grep -c '^PASS ' "$out/report.txt")
f=$(( $(grep -c '^FAIL ' "$out/report.txt") + fails ))
# The report's own closing line counts only its checks; this one adds the runs and the merge.
echo "${p} passed, ${f} failed"
[ "$f" -eq 0 ]

#!/usr/bin/env bash
# Build (once) and run one registered test on one seed.
# Usage: dv/scripts/run_test.sh <test> <seed>             build the bench if needed, then run
#        dv/scripts/run_test.sh --build <test>            build the bench only (if needed)
#        dv/scripts/run_test.sh --prebuilt <test> <seed>  run on the build that the --build step
#                                                         of this make test left (run_all.sh)
# Reads the test's make fragment through `make -s print-var`, builds with Verilator once per
# bench (top module, files and arguments, blanks collapsed) into $VG_BUILD_DIR/obj_<hash>/
# (default build/test), so tests that share a bench share its build, and runs the test there;
# exits 0 only if the log holds "TEST PASSED" and no failure.
set -u
mode=run
case "${1:-}" in
  --build) mode=build; shift ;;
  --prebuilt) mode=prebuilt; shift ;;
esac
test="${1:-}"
seed="${2:-}"
if [ -z "$test" ] || { [ "$mode" != build ] && [ -z "$seed" ]; }; then
  echo "usage: run_test.sh [--build <test> | [--prebuilt] <test> <seed>]"
  exit 2
fi
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root" || exit 2
top="$(make -s --no-print-directory print-var VAR="${test}_TOP")"
files="$(make -s --no-print-directory print-var VAR="${test}_FILES")"
args="$(make -s --no-print-directory print-var VAR="${test}_ARGS")"
plusargs="$(make -s --no-print-directory print-var VAR="${test}_PLUSARGS")"
if [ -z "$top" ] || [ -z "$files" ]; then
  echo "TEST FAILED: ${test} is not registered (no ${test}_TOP or ${test}_FILES)"
  exit 2
fi
# Known issues ("Tests", "Pass and fail"): one seed of a test is marked by
# <test>_KNOWN_ISSUE_<seed> (the reason) together with <test>_KNOWN_FAIL_<seed> (an extended
# regular expression that each failure line of that seed's log must match). Any other
# variable <test>_KNOWN* (a mark for every seed, as <test>_KNOWN_ISSUE; half a mark; a mark
# for a seed that is not registered) is refused: every run of the test fails.
kvars="$(make -s --no-print-directory print-var VAR=VG_KNOWN_VARS \
  "VG_KNOWN_VARS=\$(filter ${test}_KNOWN%,\$(.VARIABLES))")"
kseeds="$(make -s --no-print-directory print-var VAR="${test}_SEEDS")"
[ -n "${kseeds// /}" ] || kseeds="1"
mark_err=""
for v in $kvars; do
  case "$v" in
    "${test}_KNOWN_ISSUE_"*) ks="${v#"${test}_KNOWN_ISSUE_"}"; kother="${test}_KNOWN_FAIL_${ks}" ;;
    "${test}_KNOWN_FAIL_"*) ks="${v#"${test}_KNOWN_FAIL_"}"; kother="${test}_KNOWN_ISSUE_${ks}" ;;
    *) mark_err="${v} is no per-seed mark (${test}_KNOWN_ISSUE_<seed>, ${test}_KNOWN_FAIL_<seed>)"
      break ;;
  esac
  if ! [[ "$ks" =~ ^[0-9]+$ ]] || ! grep -q -w -- "$ks" <<< "$kseeds"; then
    mark_err="${v}: ${ks} is no registered seed of ${test} (${test}_SEEDS: ${kseeds})"
    break
  fi
  kval="$(make -s --no-print-directory print-var VAR="$v")"
  if [ -z "$kval" ] || [ -z "$(make -s --no-print-directory print-var VAR="$kother")" ]; then
    mark_err="${v}: a mark needs both ${test}_KNOWN_ISSUE_${ks} and ${test}_KNOWN_FAIL_${ks} set"
    break
  fi
  # An expected failure that grep cannot read (status 2) would match nothing and everything.
  if [ "$v" = "${test}_KNOWN_FAIL_${ks}" ]; then
    grep -q -E -- "$kval" < /dev/null
    [ $? -ne 2 ] || { mark_err="${v} is no extended regular expression: ${kval}"; break; }
  fi
done
known=""
known_fail=""
if [ -n "$seed" ]; then
  known="$(make -s --no-print-directory print-var VAR="${test}_KNOWN_ISSUE_${seed}")"
  known_fail="$(make -s --no-print-directory print-var VAR="${test}_KNOWN_FAIL_${seed}")"
fi
if [ "$mode" != build ] && [ -n "$mark_err" ]; then
  echo "FAIL ${test} seed ${seed}: known-issue mark refused: ${mark_err}"
  exit 1
fi
broot="${VG_BUILD_DIR:-build/test}"
# Coverage (dv/tests/README.rst, "Coverage"): every bench is built with Verilator's line and
# user coverage and the environment's coverage monitor, and every run writes its data file
# next to its log, so that make coverage merges the runs of make test. VG_COVERAGE=0 builds
# without (another build folder key), for a run that needs no coverage data.
cov="${VG_COVERAGE:-1}"
cov_args=""
[ "$cov" = "0" ] ||
  cov_args="--coverage-line --coverage-user +define+VG_COVERAGE dv/coverage/coverage.vlt"
# The key: the words of the top module, files and arguments, so that blanks do not matter (the
# shell splits them into the same Verilator arguments). run_all.sh groups tests the same way.
read -r -a fwords <<< "$files"
read -r -a awords <<< "$args"
key="$(printf '%s\n' "$top" "${fwords[*]}" "${awords[*]}" | sha1sum | cut -c1-12)"
[ -n "$cov_args" ] || key="${key}_nocov"
# ccache, where installed, keeps the C++ objects that benches have in common (the Verilator
# runtime, the DPI-C files) in $VG_BUILD_DIR/ccache; OBJCACHE= (empty) turns it off.
# Depend mode: ccache reads the compiler's -MMD output instead of running the preprocessor.
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DEPEND="${CCACHE_DEPEND:-true}"
  case "$broot" in
    /*) export CCACHE_DIR="${CCACHE_DIR:-$broot/ccache}" ;;
    *) export CCACHE_DIR="${CCACHE_DIR:-$root/$broot/ccache}" ;;
  esac
fi
bdir="$broot/obj_${key}"
bin="$bdir/obj/V${top}"
mkdir -p "$bdir" "$broot/${test}"
lock="$bdir/.build.lock"
# cpu_mark: sets cpu_secs to the user plus system seconds of the finished child processes of
# this shell (bash `times`, so called here and not in a subshell).
cpu_mark() {
  local f="$bdir/.times.$BASHPID"
  times > "$f"
  cpu_secs="$(awk 'NR == 2 { n = 0; for (i = 1; i <= 2; i++) { split($i, a, /[ms]/);
    n += a[1] * 60 + a[2] } printf "%.1f\n", n }' "$f")"
  rm -f "$f"
}
if [ "$mode" != prebuilt ]; then
  (
    flock 9
    printf '%s\n%s\n%s\n' "$top" "$files" "$args" > "$bdir/bench.txt"
    if [ ! -x "$bin" ] || [ -n "$(find ${files//-f /} rtl dv -newer "$bin" \
        -name '*.*v*' 2>/dev/null | head -n 1)" ]; then
      # A failed rebuild must not leave the old binary behind for a --prebuilt run.
      rm -f "$bin"
      t0=$SECONDS
      cpu_mark
      c0="$cpu_secs"
      # C++ (see dv/tests/README.rst): -O1 for the fast-path code (Verilator's default is
      # -Os), and the generated code compiled as one file (VM_PARALLEL_BUILDS=0), which takes
      # less CPU time than the split files with their precompiled headers. Under run_all.sh
      # the C++ build takes its jobs from the make job server (Verilator passes no -j then);
      # -j 4 sets the threads of the Verilation itself.
      # With coverage the construction code holds one insert call per point and instance (about
      # 16,000 in one function of the gateway bench), which gcc at -O1 in one file takes most of
      # the build on: coverage builds compile the split files in parallel, the construction
      # ("slow") code at -O0 (it runs once).
      mkflags="OPT_FAST=-O1 VM_PARALLEL_BUILDS=0"
      [ -n "$cov_args" ] && mkflags="OPT_FAST=-O1 OPT_SLOW=-O0 VM_PARALLEL_BUILDS=1"
      # shellcheck disable=SC2086
      verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique \
        -Irtl/include -Idv -Idv/sva -Idv/agents -Idv/model -Idv/scoreboard -Idv/env \
        --top-module "$top" -Mdir "$bdir/obj" -o "V${top}" -j 4 \
        -MAKEFLAGS "$mkflags" \
        $cov_args $args $files > "$bdir/build.log" 2>&1 \
        || { tail -n 30 "$bdir/build.log"; rm -f "$bin"; exit 3; }
      cpu_mark
      awk -v s=$((SECONDS - t0)) -v a="$c0" -v b="$cpu_secs" \
        'BEGIN { printf "build seconds %d, CPU seconds %.0f\n", s, b - a }' >> "$bdir/build.log"
    fi
  ) 9>"$lock"
  rc=$?
  if [ $rc -ne 0 ]; then
    # A bench that does not build is a failure, known issue or not: the test could not run.
    # The --build step of run_all.sh names the bench; each run of it then prints its FAIL line.
    if [ "$mode" = build ]; then
      echo "BUILD FAILED: bench of ${test} (see $bdir/build.log)"
    else
      echo "FAIL ${test} seed ${seed}: build error (see $bdir/build.log)"
    fi
    exit $rc
  fi
  [ "$mode" = build ] && exit 0
fi
if [ ! -x "$bin" ]; then
  echo "FAIL ${test} seed ${seed}: build error (see $bdir/build.log)"
  exit 3
fi
log="$broot/${test}/run_seed${seed}.log"
dat="$broot/${test}/run_seed${seed}.dat"
rm -f "$dat"
covplus=""
[ -n "$cov_args" ] && covplus="+verilator+coverage+file+${dat}"
t0=$SECONDS
cpu_mark
c0="$cpu_secs"
# shellcheck disable=SC2086
timeout 900 "$bin" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +seed="$seed" $covplus $plusargs > "$log" 2>&1
rc=$?
secs=$((SECONDS - t0))
cpu_mark
awk -v s="$secs" -v a="$c0" -v b="$cpu_secs" \
  'BEGIN { printf "run seconds %d, CPU seconds %.0f\n", s, b - a }' >> "$log"
if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" \
    && ! grep -q -E "TEST FAILED|%Error|Assertion failed" "$log"; then
  echo "PASS ${test} seed ${seed} (${secs} s)"
  exit 0
fi
fail_re="TEST FAILED|%Error|Assertion failed|ERROR"
grep -m 5 -E "$fail_re" "$log"
[ $rc -eq 124 ] && echo "wall-clock limit of 900 s reached"
# KNOWN only for a marked seed whose run ended normally (status 0: no crash, no time-out) with
# TEST FAILED, and whose every failure line matches the mark's expected failure; any other
# failure of the test, on any seed, is FAIL.
if [ -n "$known" ] && [ $rc -eq 0 ] && grep -q "TEST FAILED" "$log"; then
  if grep -E "$fail_re" "$log" | grep -q -v -E -- "$known_fail"; then
    echo "FAIL ${test} seed ${seed}: rc ${rc}, log ${log}; a failure line does not match the" \
      "known issue's expected failure /${known_fail}/: $(grep -E "$fail_re" "$log" |
        grep -v -m 1 -E -- "$known_fail" | cut -c1-160)"
    exit 1
  fi
  echo "KNOWN ${test} seed ${seed}: rc ${rc}, log ${log} [known issue: ${known}]"
  exit 0
fi
[ -n "$known" ] && echo "(seed ${seed} is marked as a known issue, but this run did not end" \
  "normally with TEST FAILED)"
echo "FAIL ${test} seed ${seed}: rc ${rc}, log ${log}"
exit 1

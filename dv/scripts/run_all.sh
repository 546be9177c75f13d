#!/usr/bin/env bash
# Run the named tests on each of their registered seeds, in parallel, and print the closing line
# "N passed, N failed". Exits non-zero if any run failed or no test ran. A failed run of a seed
# marked as a known issue, with the mark's expected failure, prints a KNOWN line and is counted
# apart (see run_test.sh).
# Schedule: one build step per bench (tests whose top module, files and arguments are the same
# words share it), each run after its bench's build. Builds and runs start longest first, by the
# fragments' <test>_COST (seconds of one run; VG_COST_DEFAULT without one), a build ahead of the
# runs it gates. One make job server of VG_JOBS slots (default: the cores) runs them; the C++
# compiles of the builds take their jobs from it too, so a build uses the slots left idle.
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root" || exit 2
jobs="${VG_JOBS:-$(nproc)}"
cost_default="${VG_COST_DEFAULT:-60}"
# Added to the longest run of a bench to rank its build.
build_cost=90
broot="${VG_BUILD_DIR:-build/test}"
mkdir -p "$broot"
res="$broot/results.txt"
: > "$res"
# Every test's variables in one make call: fields end with US, tests with RS.
us=$'\x1f'
rs=$'\x1e'
dump="$(make -s --no-print-directory print-var VAR=VG_RUN_ALL_DUMP VG_RUN_ALL_NAMES="$*" \
  "VG_RUN_ALL_DUMP=\$(foreach t,\$(VG_RUN_ALL_NAMES),\$(t)${us}\$(\$(t)_SEEDS)${us}\
\$(\$(t)_COST)${us}\$(\$(t)_TOP)${us}\$(\$(t)_FILES)${us}\$(\$(t)_ARGS)${us}${rs})")"
nruns=0
declare -A bench_cost=()
declare -A bench_test=()
goals=()
rules=()
IFS="$rs" read -r -d '' -a recs <<< "$dump"
for r in "${recs[@]}"; do
  r="${r#"${r%%[![:space:]]*}"}"
  [ -n "$r" ] || continue
  IFS="$us" read -r t seeds cost top files args _ <<< "$r"
  [ -n "$seeds" ] || seeds="1"
  [[ "$cost" =~ ^[0-9]+$ ]] || cost="$cost_default"
  dep=""
  if [ -n "$top" ] && [ -n "$files" ]; then
    # The same key as run_test.sh: the words of the top module, files and arguments.
    read -r -a fwords <<< "$files"
    read -r -a awords <<< "$args"
    key="$(printf '%s\n' "$top" "${fwords[*]}" "${awords[*]}" | sha1sum | cut -c1-12)"
    dep="b.${key}"
    [ -n "${bench_test[$key]:-}" ] || bench_test[$key]="$t"
    [ "${bench_cost[$key]:-0}" -ge "$cost" ] || bench_cost[$key]="$cost"
  fi
  for s in $seeds; do
    nruns=$((nruns + 1))
    goals+=("${cost} r.${t}.${s}")
    rules+=("r.${t}.${s}: ${dep}"$'\n\t'"@bash dv/scripts/run_test.sh --prebuilt ${t} ${s} \
>> '${res}' 2>&1; true")
  done
done
if [ "$nruns" -eq 0 ]; then
  echo "no test registered"
  echo "0 passed, 1 failed"
  exit 1
fi
for key in "${!bench_test[@]}"; do
  goals+=("$((bench_cost[$key] + build_cost)) b.${key}")
  # '+': the recipe joins the job server, and Verilator's C++ build with it.
  rules+=("b.${key}:"$'\n\t'"+@bash dv/scripts/run_test.sh --build ${bench_test[$key]} \
>> '${res}' 2>&1; true")
done
sched="$broot/schedule.mk"
{
  echo "# Written by dv/scripts/run_all.sh for one make test; not a source file."
  order="$(printf '%s\n' "${goals[@]}" | sort -s -k1,1nr | cut -d' ' -f2 | tr '\n' ' ')"
  echo ".PHONY: all ${order}"
  echo "all: ${order}"
  printf '%s\n' "${rules[@]}"
} > "$sched"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s --no-print-directory -k -j "$jobs" -f "$sched" all
pass=$(grep -c '^PASS ' "$res")
known=$(grep -c '^KNOWN ' "$res")
fail=$(( nruns - pass - known ))
grep -v -E '^(PASS|KNOWN) ' "$res" || true
grep '^PASS ' "$res" | sort || true
# Runs of tests listed as known issues (README) that failed: reported, not counted as failed.
grep '^KNOWN ' "$res" | sort || true
[ "$known" -eq 0 ] || echo "${known} runs of known-issue tests failed (listed in README)"
echo "${pass} passed, ${fail} failed"
[ "$fail" -eq 0 ]

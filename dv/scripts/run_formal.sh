#!/usr/bin/env bash
# make formal: every SymbiYosys proof in dv/formal (*.sby), task by task. Prints one PASS/FAIL
# line per task and closes with "N passed, N failed"; exits non-zero if any task failed, or
# ended in any status other than PASS (FAIL, UNKNOWN, ERROR, a time-out), or nothing ran.
# Work directories go under $VG_FORMAL_DIR (default build/formal); each task has a wall-clock
# limit of $VG_FORMAL_TIMEOUT seconds (default 900), past which it fails.
set -u
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root" || exit 2
wdir="${VG_FORMAL_DIR:-build/formal}"
limit="${VG_FORMAL_TIMEOUT:-900}"
case "$wdir" in
  /*) ;;
  *) wdir="$root/$wdir" ;;
esac
if ! command -v sby > /dev/null; then
  echo "FAIL formal: sby not found"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$wdir"
pass=0
fail=0
t_all=$SECONDS
# tasks_of <file.sby>: the task names of the [tasks] section, one a line; none for a file
# without one (a single unnamed task).
tasks_of() {
  awk '
    /^\[/ { in_tasks = ($0 ~ /^\[tasks\]/); next }
    in_tasks && $0 !~ /^[[:space:]]*(#|$)/ { sub(/:.*/, "", $1); print $1 }
  ' "$1"
}
mapfile -t sbys < <(find dv/formal -maxdepth 1 -name '*.sby' | sort)
if [ ${#sbys[@]} -eq 0 ]; then
  echo "FAIL formal: no .sby file in dv/formal"
  echo "0 passed, 1 failed"
  exit 1
fi
for sbyf in "${sbys[@]}"; do
  name="$(basename "$sbyf" .sby)"
  mapfile -t tasks < <(tasks_of "$sbyf")
  [ ${#tasks[@]} -gt 0 ] || tasks=("")
  for task in "${tasks[@]}"; do
    label="${name}${task:+_${task}}"
    prefix="$wdir/$name"
    tdir="${prefix}${task:+_${task}}"
    t0=$SECONDS
    # shellcheck disable=SC2086
    (cd dv/formal && timeout "$limit" sby -f --prefix "$prefix" "$(basename "$sbyf")" $task) \
      > "$wdir/${label}.log" 2>&1
    rc=$?
    secs=$((SECONDS - t0))
    status="$(head -n 1 "$tdir/status" 2> /dev/null | awk '{print $1}')"
    if [ $rc -eq 0 ] && [ "$status" = "PASS" ] && grep -q "DONE (PASS, rc=0)" "$wdir/${label}.log"
    then
      echo "PASS formal ${label} (${secs} s)"
      pass=$((pass + 1))
    else
      [ $rc -eq 124 ] && status="TIMEOUT after ${limit} s"
      echo "FAIL formal ${label}: status ${status:-none}, rc ${rc}" \
        "(${secs} s, log $wdir/${label}.log)"
      grep -m 5 -E "Assert failed|ERROR|Error|failed assertion" "$wdir/${label}.log"
      fail=$((fail + 1))
    fi
  done
done
echo "formal wall time $((SECONDS - t_all)) s"
echo "${pass} passed, ${fail} failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]

#!/usr/bin/env bash
# Run every proof; any failure, time-out or undecided result fails the run.
# Usage: dv/formal/run.sh [BUILD_DIR]   (FORMAL_JOBS sets how many run at once)
set -u

here="$(cd "$(dirname "$0")" && pwd)"
build="$(realpath -m "${1:-$here/../../build/formal}")"
jobs="${FORMAL_JOBS:-$(nproc)}"

# Proof folder and task, in the order they are reported
proofs=(
  "mont_mul pipeline"
  "mont_mul cancel"
  "mont_mul result"
  "ct exec"
  "ct bank"
  "ct core"
  "keymem bank"
  "keymem network"
  "keymem cover"
  "noc credits"
  "noc fifo"
  "noc order"
  "noc sent"
  "noc route"
  "noc packets"
  "noc bound"
  "noc cover"
)

command -v sby >/dev/null || { echo "sby not found"; echo "0 passed, ${#proofs[@]} failed"; exit 1; }
mkdir -p "$build"

# Wall and processor seconds are both kept, because on a shared machine only the second says
# what the task costs
run_one() {
  local proof="$1" task="$2"
  local log="$build/$proof.$task.log"
  local times="$build/$proof.$task.times"
  local TIMEFORMAT='%0R %0U %0S'
  local rc=1
  if cd "$here/$proof"; then
    { time sby -f "$proof.sby" -d "$build/$proof/$task" "$task" >"$log" 2>&1; } 2>"$times"
    rc=$?
  fi
  local status=FAIL wall=0 user=0 system=0
  read -r wall user system <"$times" || true
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$log"; then status=PASS; fi
  echo "$status $wall $((user + system))" >"$build/$proof.$task.status"
}

for entry in "${proofs[@]}"; do
  read -r proof task <<<"$entry"
  rm -f "$build/$proof.$task.status"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$proof" "$task" &
done
wait

passed=0
failed=0
for entry in "${proofs[@]}"; do
  read -r proof task <<<"$entry"
  if [ -f "$build/$proof.$task.status" ]; then
    read -r status seconds cpu <"$build/$proof.$task.status"
  else
    status=FAIL
    seconds=0
    cpu=0
  fi
  printf '%-10s %-10s %s (%s s, processor %s s)\n' "$proof" "$task" "$status" "$seconds" "$cpu"
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -h "summary:\|ERROR" "$build/$proof.$task.log" 2>/dev/null | tail -5
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Model-check the network and key bank protocols with rumur
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_BUILD_DIR:-$here/../../build/murphi}
limit=300
status=0

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found (rumur is the Debian package rumur)"
    exit 1
  fi
done
mkdir -p "$out"

# name | model | deadlock mode | "pass" or the message the run must stop on | constants
checks=(
  "noc|noc.m|stuck|pass|"
  "noc_no_lock|noc.m|stuck|write flits interleaved at the target|RULE_OUTPUT_LOCK=false"
  "noc_no_both_flits|noc.m|stuck|request output locked only to a waiting second flit|RULE_BOTH_FLITS_QUEUED=false"
  "noc_no_response_room|noc.m|stuck|target response holds its credits|RULE_RESPONSE_ROOM=false"
  "noc_no_reserve|noc.m|stuck|response plane never blocked by an initiator|RULE_RESERVE_ROOM=false"
  "keybank|keybank.m|stuttering|pass|"
  "keybank_progress|keybank.m|stuttering|pass|REQS_SECOND=1 CHECK_PROGRESS=true"
  "keybank_no_in_flight|keybank.m|stuttering|response FIFO overflow in the mask stage|RULE_COUNT_IN_FLIGHT=false"
  "keybank_no_quiet_release|keybank.m|stuttering|lines of a released owner are cleared|RULE_QUIET_RELEASE=false"
  "keybank_no_sweep_turn|keybank.m|stuttering|sweep refused twice in a row|RULE_SWEEP_TURN=false"
  "keybank_no_drop|keybank.m|stuttering|tags match the specification|RULE_DROP_FOREIGN_WRITE=false"
)

build() {
  local name=$1 model=$2 deadlock=$3 settings=$4
  local source=$out/$name.m log=$out/$name.build.log
  rm -f "$out/$name" "$out/$name.c"
  cp "$here/$model" "$source"
  for setting in $settings; do
    local constant=${setting%%=*} value=${setting#*=}
    if ! grep -q "^  $constant : " "$source"; then
      echo "$model has no constant $constant" > "$log"
      return 1
    fi
    sed -i "s/^  $constant : .*;/  $constant : $value;/" "$source"
  done
  rumur --quiet --deadlock-detection "$deadlock" --output "$out/$name.c" "$source" > "$log" 2>&1 \
    && cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$log" 2>&1
}

# The generated verifiers take most of a minute each to compile, so build them together
for entry in "${checks[@]}"; do
  IFS='|' read -r name model deadlock expect settings <<< "$entry"
  build "$name" "$model" "$deadlock" "$settings" &
done
wait

for entry in "${checks[@]}"; do
  IFS='|' read -r name model deadlock expect settings <<< "$entry"
  log=$out/$name.log
  if [ ! -x "$out/$name" ]; then
    echo "FAIL $name: does not build, see $out/$name.build.log"
    status=1
    continue
  fi

  start=$SECONDS
  timeout "$limit" "$out/$name" > "$log" 2>&1
  rc=$?
  seconds=$((SECONDS - start))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    echo "FAIL $name: still running after $limit s"
    status=1
  elif [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "PASS $name: ${states:-?} states in $seconds s"
    else
      echo "FAIL $name: exit $rc, see $log"
      status=1
    fi
  elif [ "$rc" -ne 0 ] && grep -qF "$expect" "$log"; then
    echo "PASS $name: stops on \"$expect\""
  else
    echo "FAIL $name: expected \"$expect\", exit $rc, see $log"
    status=1
  fi
done

exit $status

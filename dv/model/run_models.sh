#!/usr/bin/env bash
# usage: run_models.sh BUILD_DIR
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${1:-build/model}"
limit=300
mkdir -p "$build"
build="$(cd "$build" && pwd)"
failures=0

# the lockstep protocol model checks for deadlock, the others for their
# properties only
deadlock_mode() {
  case "$1" in
    ls_protocol*) echo stuttering ;;
    *) echo off ;;
  esac
}

# compile one model and run it, leaving its log beside the binary
run() {
  local name="$1" source="$2"
  shift 2
  rumur --quiet --deadlock-detection "$(deadlock_mode "$name")" "$@" "$source" --output "$build/$name.c"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  local status=0
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1 || status=$?
  return "$status"
}

summary() {
  grep -E "states, .* rules fired" "$1" | sed 's/^[[:space:]]*//'
}

# each model must finish with no error and every cover hit
for model in msg_retry pipeline rt_buffers ls_protocol ls_forward; do
  status=0
  run "$model" "$here/$model.m" || status=$?
  if [ "$status" -eq 0 ] && grep -q "No error found" "$build/$model.log"; then
    echo "$model: no error, $(summary "$build/$model.log")"
  elif [ "$status" -eq 124 ]; then
    echo "$model: FAIL, did not finish in $limit s"
    failures=$((failures + 1))
  else
    echo "$model: FAIL, see $build/$model.log"
    grep -A3 "error trace for the error" "$build/$model.log" | sed -n 3p || true
    grep "not hit" "$build/$model.log" || true
    failures=$((failures + 1))
  fi
done

# each rejected alternative must still give its counterexample
while read -r model variant message; do
  name="$model.$variant"
  sed "s/^  $variant: false;/  $variant: true;/" "$here/$model.m" > "$build/$name.m"
  if ! grep -q "^  $variant: true;" "$build/$name.m"; then
    echo "$name: FAIL, no constant $variant in $model.m"
    failures=$((failures + 1))
    continue
  fi
  status=0
  run "$name" "$build/$name.m" --threads 1 || status=$?
  if [ "$status" -eq 1 ] && grep -q "$message" "$build/$name.log"; then
    echo "$name: counterexample as expected ($message)"
  else
    echo "$name: FAIL, expected the counterexample \"$message\""
    failures=$((failures + 1))
  fi
done <<'VARIANTS'
msg_retry EARLY_DECISION counted reply without its attempt
pipeline BUFFER_AT_CAPTURE the block uses a buffer the host may use
pipeline TOGGLE_FROM_SNAPSHOT the block uses a buffer the host may use
pipeline END_TAKEN_BEFORE_RESULT_ROW the block uses a buffer the host may use
pipeline READY_WITHOUT_HEALTH_HANDOVER acceptance before the last health event was applied
pipeline STAGING_DURING_COMMIT commit wrote other words than were committed
pipeline SNAPSHOT_DURING_UPDATE torn snapshot
rt_buffers LOCK_DONE_BEFORE_MIRROR a buffer was written while the host reads it
rt_buffers UNLOCK_FLIP_IN_MESSAGE the current receive buffer was written
rt_buffers FLIP_WITHOUT_FRESH a torn receive buffer was made current
rt_buffers SWAP_ON_TOGGLE_WRITE the host wrote the buffer being sent
ls_protocol MERGE_DEVICE_STORES device writes are a prefix of the checkpoint being drained
ls_protocol DEVICE_LOAD_PASSES_STORES device load passed an earlier store
ls_protocol DEVICE_LOAD_WITHOUT_VERDICT device load issued before its comparison
ls_protocol NO_WITHDRAW_AT_HALT deadlock
ls_protocol DRAIN_BEFORE_COMPARE an unchecked store reached the system
ls_protocol ROLLBACK_CUTS_DRAIN memory is the committed image
ls_forward MERGE_AFTER_LOOKUP a load saw other stores than those granted before it
ls_forward MATCH_AT_RESPONSE a load saw other stores than those granted before it
ls_forward OLDEST_BYTE_WINS a load saw other stores than those granted before it
VARIANTS

if [ "$failures" -ne 0 ]; then
  echo "model: $failures failed"
  exit 1
fi
echo "model: all passed"

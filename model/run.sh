#!/bin/sh
# Check the protocol models with rumur, one run per configuration
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
out=${MODEL_BUILD:-$root/build/model}
time_limit=300
threads=${MODEL_THREADS:-0}

for tool in rumur cc timeout; do
  if ! command -v $tool > /dev/null 2>&1; then
    echo "FAIL: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$out"

# name, model, then constant overrides
configs='
credit_modes_rt2   credit CELL_DELAY=0 CREDIT_DELAY=0 DRAIN_TIME=5
credit_modes_rt4   credit CELL_DELAY=1 CREDIT_DELAY=1 DRAIN_TIME=6
credit_modes_rt6   credit CELL_DELAY=2 CREDIT_DELAY=2 DRAIN_TIME=8
credit_errors_rt2  credit CELL_DELAY=0 CREDIT_DELAY=0 DRAIN_TIME=5 MODE_CHANGES=false MAX_CRC_ERRORS=1 MAX_RESETS=1
credit_errors_rt4  credit CELL_DELAY=1 CREDIT_DELAY=1 DRAIN_TIME=6 MODE_CHANGES=false MAX_CRC_ERRORS=1 MAX_RESETS=1
credit_errors_rt6  credit CELL_DELAY=2 CREDIT_DELAY=2 DRAIN_TIME=8 MODE_CHANGES=false MAX_CRC_ERRORS=1 MAX_RESETS=1
credit_exchange    credit CELL_DELAY=1 CREDIT_DELAY=1 RECORD_DELAY=2 DRAIN_TIME=7 MODE_CHANGES=false MAX_CRC_ERRORS=1 MAX_RESETS=1
share_resize_rt2   credit_share CELL_DELAY=0 CREDIT_DELAY=0 DRAIN_TIME=5
share_resize_rt4   credit_share CELL_DELAY=1 CREDIT_DELAY=1 DRAIN_TIME=6
share_resize_rt6   credit_share CELL_DELAY=2 CREDIT_DELAY=2 DRAIN_TIME=8
share_resize_k0    credit_share CELL_DELAY=1 CREDIT_DELAY=1 DRAIN_TIME=6 SHIFT=0
share_errors_rt2   credit_share CELL_DELAY=0 CREDIT_DELAY=0 DRAIN_TIME=5 RESIZES=false MAX_CRC_ERRORS=1 MAX_RESETS=1
share_errors_rt4   credit_share CELL_DELAY=1 CREDIT_DELAY=1 DRAIN_TIME=6 RESIZES=false MAX_CRC_ERRORS=1 MAX_RESETS=1
share_errors_rt6   credit_share CELL_DELAY=2 CREDIT_DELAY=2 DRAIN_TIME=8 RESIZES=false MAX_CRC_ERRORS=1 MAX_RESETS=1
share_exchange     credit_share CELL_DELAY=1 CREDIT_DELAY=1 RECORD_DELAY=2 DRAIN_TIME=7 RESIZES=false MAX_CRC_ERRORS=1 MAX_RESETS=1
share_recall_rt2   credit_share CELL_DELAY=0 CREDIT_DELAY=0 DRAIN_TIME=5 RECALLS=true DISABLES=true MAX_LOSSES=0
share_recall_rt4   credit_share CELL_DELAY=1 CREDIT_DELAY=1 DRAIN_TIME=6 RECALLS=true DISABLES=true RESIZES=false MAX_LOSSES=0
qm_bank            qm_bank
split_rt1          split_link LINK_LATENCY=1 ROW1_POOL=0 MAX_REQUESTS=1
split_rt2          split_link LINK_LATENCY=2 ROW1_POOL=0 MAX_REQUESTS=1 MAX_FENCES=0
split_rt3          split_link LINK_LATENCY=3 ROW1_POOL=0 MAX_REQUESTS=1 MAX_FENCES=0 DISABLES=false
split_window_rt2   split_link LINK_LATENCY=2 ROW1_POOL=0 MAX_REQUESTS=0
split_window_rt3   split_link LINK_LATENCY=3 ROW1_POOL=0 MAX_REQUESTS=0
split_loss_rt1     split_link LINK_LATENCY=1 ROW1_POOL=0 MAX_LOSSES=1 MAX_REQUESTS=1 MAX_FENCES=0
split_loss_rt2     split_link LINK_LATENCY=2 ROW1_POOL=0 MAX_LOSSES=1 MAX_REQUESTS=0
split_reset_rt1    split_link LINK_LATENCY=1 ROW1_POOL=0 MAX_RESETS=1 MAX_REQUESTS=1 MAX_FENCES=0 DISABLES=false
split_reset_rt2    split_link LINK_LATENCY=2 ROW1_POOL=0 MAX_RESETS=1 MAX_REQUESTS=0 MAX_FENCES=0
split_two_rows     split_link LINK_LATENCY=1 ROW1_POOL=1 MAX_REQUESTS=0 MAX_FENCES=0
split_both_halves  split_link LINK_LATENCY=1 ROW1_POOL=0 MAX_REQUESTS=1 EVENT_HALVES=2
'

# Rules without their fix must still fail with the named error, so the
# checks are known to reach them. Underscores in the error stand for spaces.
unfixed='
share_unfixed_apply   credit_share allocations_within_the_range APPLY_RESET=false
share_unfixed_write   credit_share allocations_within_the_range APPLY_RESET=false RECALLS=true DISABLES=true
share_unfixed_flags   credit_share allocation_between_guarantee_and_limit FLAGS_EVERY_SLOT=false RESIZES=false MAX_CRC_ERRORS=1
share_unfixed_recall  credit_share grant_for_a_domain_that_is_not_live RECALL_CHECKS=false RECALLS=true DISABLES=true RESIZES=false
split_unfixed_drop    split_link reinit_discards_a_queued_copy FIX_FOLLOWER_DROP=false ROW1_POOL=0 MAX_FENCES=0 RESIZES=false
split_unfixed_window  split_link follower_copy_without_its_bit FIX_REINIT_WINDOW=false ROW1_POOL=0 MAX_REQUESTS=0
split_short_window    split_link follower_copy_without_its_bit LINK_LATENCY=2 REINIT_WINDOW=3 ROW1_POOL=0 MAX_REQUESTS=0
split_unfixed_decisions split_link halves_hold_different_areas_while_the_link_is_up FIX_JOINT_DECISIONS=false ROW1_POOL=0 MAX_FENCES=0 DISABLES=false
split_unfixed_loss    split_link address_leaked_after_a_drain FIX_LOSS_LINK_DOWN=false MAX_LOSSES=1 ROW1_POOL=0 MAX_FENCES=0 MAX_REQUESTS=0
'

# Copy a model, set its constants and build it.
build() {
  name=$1
  model=$2
  shift 2
  source=$out/$name.m
  cp "$here/$model.m" "$source"

  # Every override must hit exactly one constant, so a renamed one fails.
  for pair in "$@"; do
    key=${pair%%=*}
    value=${pair#*=}
    if [ "$(grep -c "^  $key: " "$source")" -ne 1 ]; then
      echo "FAIL $name: no constant $key" >&2
      return 1
    fi
    sed -i "s/^  $key: .*;/  $key: $value;/" "$source"
  done

  if ! rumur --quiet --threads "$threads" "$source" --output "$out/$name.c" ||
     ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "FAIL $name: build" >&2
    return 1
  fi
}

# Run a built model, leaving status and seconds behind.
check() {
  start=$(date +%s)
  timeout $time_limit "$out/$1" > "$out/$1.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  if [ $status -eq 124 ]; then
    echo "FAIL $1: time-out after $time_limit s" >&2
    return 1
  fi
}

# Every configuration runs, and any failure fails the script.
failed=0
echo "$configs" | {
bad=0
while read -r name model overrides; do
  [ -n "$name" ] || continue
  build "$name" "$model" $overrides && check "$name" || { bad=1; continue; }

  # A pass needs a clean exit, the verifier's own verdict and a state count.
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .* rules fired in .*/\1/p' "$out/$name.log")
  if [ $status -ne 0 ] || ! grep -q "No error found" "$out/$name.log" || [ -z "$states" ]; then
    echo "FAIL $name: see $out/$name.log" >&2
    bad=1
    continue
  fi
  echo "PASS $name: $states states in $seconds s"
done
exit $bad
} || failed=1

echo "$unfixed" | {
bad=0
while read -r name model error overrides; do
  [ -n "$name" ] || continue
  build "$name" "$model" $overrides && check "$name" || { bad=1; continue; }

  error=$(echo "$error" | tr _ ' ')
  if [ $status -eq 0 ] || ! grep -q "error(s) found" "$out/$name.log" ||
     ! grep -q -F "$error" "$out/$name.log"; then
    echo "FAIL $name: \"$error\" not found, see $out/$name.log" >&2
    bad=1
    continue
  fi
  echo "PASS $name: fails with \"$error\" in $seconds s"
done
exit $bad
} || failed=1

exit $failed

#!/bin/sh
# Check the protocol models with rumur, one run per configuration
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
out=${MODEL_BUILD:-$root/build/model}
time_limit=300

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
qm_bank            qm_bank
'

failed=0
echo "$configs" | while read -r name model overrides; do
  [ -n "$name" ] || continue
  source=$out/$name.m
  cp "$here/$model.m" "$source"

  # Every override must hit exactly one constant, so a renamed one fails.
  for pair in $overrides; do
    key=${pair%%=*}
    value=${pair#*=}
    if [ "$(grep -c "^  $key: " "$source")" -ne 1 ]; then
      echo "FAIL $name: no constant $key" >&2
      exit 1
    fi
    sed -i "s/^  $key: .*;/  $key: $value;/" "$source"
  done

  if ! rumur --quiet "$source" --output "$out/$name.c" ||
     ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "FAIL $name: build" >&2
    exit 1
  fi

  start=$(date +%s)
  timeout $time_limit "$out/$name" > "$out/$name.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))

  # A pass needs a clean exit, the verifier's own verdict and a state count.
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .* rules fired in .*/\1/p' "$out/$name.log")
  if [ $status -eq 124 ]; then
    echo "FAIL $name: time-out after $time_limit s" >&2
    exit 1
  elif [ $status -ne 0 ] || ! grep -q "No error found" "$out/$name.log" || [ -z "$states" ]; then
    echo "FAIL $name: see $out/$name.log" >&2
    exit 1
  fi
  echo "PASS $name: $states states in $seconds s"
done || failed=1

exit $failed

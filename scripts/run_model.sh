#!/usr/bin/env bash
# Check each Rumur model and fail unless it finishes clean within five minutes
set -u
out=build/model
mkdir -p "$out"

# Use one verifier thread per core unless MODEL_THREADS is set
threads=${MODEL_THREADS:-$(nproc)}
status=0
for spec in "$@"; do
  model=${spec%%:*}
  name=$(basename "$model" .m)

  # Set a constant in a copy for a configuration (model/orb_replay.m:NUM_CHAN=2)
  if [ "$spec" != "$model" ]; then
    setting=${spec#*:}
    constant=${setting%%=*}
    value=${setting#*=}
    name="${name}_$(echo "$constant" | tr 'A-Z' 'a-z')_$value"
    echo "model: $name ($constant = $value)"
    sed -E "s/^([[:space:]]*$constant:)[[:space:]]*[^;]*;/\1 $value;/" "$model" >"$out/$name.m"
    if ! grep -Eq "^[[:space:]]*$constant: $value;" "$out/$name.m"; then
      echo "FAIL $name: $model has no constant $constant"
      status=1
      continue
    fi
    model="$out/$name.m"
  else
    echo "model: $name"
  fi

  if ! rumur "$model" --output "$out/$name.c" >"$out/$name.rumur.log" 2>&1; then
    echo "FAIL $name: rumur could not translate the model"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread 2>"$out/$name.cc.log"; then
    echo "FAIL $name: the verifier did not compile"
    status=1
    continue
  fi
  timeout 300 "$out/$name" --threads "$threads" >"$out/$name.log" 2>&1
  rc=$?
  grep -E "states, .* rules fired" "$out/$name.log" | tail -n 1
  if [ $rc -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, see $out/$name.log)"
    status=1
  fi
done
exit $status

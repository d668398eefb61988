#!/bin/sh
# Check one Murphi model with rumur, optionally weakened by one line
#
# usage: run_model.sh BUILD_DIR MODEL.m[:CONST=VALUE[,CONST=VALUE...]]
#        run_model.sh BUILD_DIR MODEL.m[:CONST=VALUE[,...]] NAME LINE OLD NEW EXPECT
# A CONST=VALUE suffix checks a configuration of the model with those
# constants changed. The weakened form copies the model, replaces line LINE
# (which must read exactly OLD) by NEW, and passes only if the checker reports
# an error that matches EXPECT (an extended regular expression).
set -eu

build=$1
model=${2%%:*}
config=""
case $2 in *:*) config=${2#*:} ;; esac
mkdir -p "$build"

# Configuration copy, with each constant's line rewritten
if [ -n "$config" ]; then
  configured="$build/$(basename "$model" .m)_$(printf '%s' "$config" | tr -d '=' | tr ',' '_').m"
  # Weakened copies of one configuration may run side by side
  [ $# -eq 7 ] && configured="$build/$3.config.m"
  cp "$model" "$configured"
  for setting in $(printf '%s' "$config" | tr ',' ' '); do
    const=${setting%%=*}
    value=${setting#*=}
    grep -q "^  $const: .*;\$" "$configured" \
      || { echo "FAIL $(basename "$model" .m): no constant $const"; exit 1; }
    sed -i "s/^  $const: .*;\$/  $const: $value;/" "$configured"
  done
  model=$configured
fi
command -v rumur >/dev/null || { echo "FAIL $(basename "$model" .m): rumur not found"; exit 1; }

# Weakened copies run on one thread, so the first error found is always the same
threads="--threads 2"
if [ $# -eq 7 ]; then
  threads="--threads 1"
  name=$3 line=$4 old=$5 new=$6 expect=$7
  src="$build/$name.m"
  actual=$(sed -n "${line}p" "$model")
  if [ "$actual" != "$old" ]; then
    echo "FAIL $name: line $line of $model does not read as the table says"
    exit 1
  fi
  NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$model" > "$src"
else
  name=$(basename "$model" .m)
  src=$model
  expect=""
fi

log="$build/$name.log"
rumur --colour off --deadlock-detection off $threads --output "$build/$name.c" "$src" > "$build/$name.gen.log" 2>&1 \
  || { echo "FAIL $name: rumur could not generate the checker"; exit 1; }
${CC:-cc} -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
  || { echo "FAIL $name: checker did not compile"; exit 1; }

# The seen-state set grows without limit, so cap the checker's address space
# (MODEL_MEM_MB, in MiB). A run that hits the cap fails as a crash.
start=$(date +%s)
status=0
( ulimit -v $(( ${MODEL_MEM_MB:-3600} * 1024 )) && exec timeout 300 "$build/$name" ) > "$log" 2>&1 \
  || status=$?
seconds=$(( $(date +%s) - start ))
states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

if [ "$status" -eq 124 ]; then
  echo "FAIL $name: no verdict within 300 s"
  exit 1
fi
# The checker exits with 1 when it reports an error, anything else is a crash
if [ "$status" -ne 0 ] && [ "$status" -ne 1 ]; then
  echo "FAIL $name: checker exited with $status"
  exit 1
fi

if [ -z "$expect" ]; then
  if grep -q 'No error found' "$log" && ! grep -q 'error(s) found' "$log"; then
    echo "PASS $name: ${states:-?} states, ${seconds} s"
    exit 0
  fi
  reason=$(grep -m 1 -E 'failed|Assertion|error "|deadlock' "$log" || echo "no verdict in the log")
  echo "FAIL $name: $reason"
  exit 1
fi

if grep -q 'error(s) found' "$log" && grep -q -E "$expect" "$log"; then
  echo "PASS $name: counterexample found ($expect), ${states:-?} states, ${seconds} s"
  exit 0
fi
echo "FAIL $name: expected a counterexample naming \"$expect\""
exit 1

#!/usr/bin/env bash
# Run one top-level test of a test list

set -u
build_dir=$1
list=$2
name=$3
coverage_dir=$4
limit=${TB_TIME_LIMIT:-1800}

# Find the line of the test: name, build, seed, then plusargs
line=$(awk -v name="$name" '!/^#/ && $1 == name { print; exit }' "$list")
if [ -z "$line" ]; then
  echo "run: $name is not in $list"
  echo "TEST $name FAIL"
  exit 1
fi
read -r _ build seed plusargs <<< "$line"
sim="$build_dir/$build/sim"
log="$build_dir/$(basename "$list" .txt)/$name.log"
mkdir -p "$coverage_dir" "$(dirname "$log")"

# Run with a wall-clock limit and check the closing line of the test
echo "run: $name (build $build, seed $seed${plusargs:+, $plusargs}), log in $log"
start=$(date +%s)
# shellcheck disable=SC2086
timeout "$limit" "$sim" +TEST="$name" +SEED="$seed" $plusargs +verilator+rand+reset+2 \
  +verilator+seed+"$seed" +verilator+coverage+file+"$coverage_dir/$name.dat" 2>&1 \
  | if [ -t 1 ]; then tee "$log" | sed -u "s/^/$name: /"; else cat > "$log"; fi
code=${PIPESTATUS[0]}
elapsed=$(($(date +%s) - start))
if [ $code -eq 0 ] && grep -qx "TEST $name PASS" "$log"; then
  echo "run: $name passed after $elapsed s"
  echo "TEST $name PASS"
  exit 0
fi
[ -t 1 ] || tail -n 40 "$log" | sed "s/^/$name: /"
[ $code -eq 124 ] && echo "run: $name hit the wall-clock limit of $limit s"
[ $code -ne 0 ] && [ $code -ne 124 ] && echo "run: $name exited with status $code"
echo "run: $name failed after $elapsed s"
echo "TEST $name FAIL"
exit 1

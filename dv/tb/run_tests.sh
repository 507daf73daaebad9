#!/usr/bin/env bash
# Run top-level tests of one build from the test list, or only the one named

set -u
build_dir=$1
build=$2
list=$3
only=${4:-}
status=0
limit=${TB_TIME_LIMIT:-1800}

while read -r name test_build seed; do
  case "$name" in ''|'#'*) continue ;; esac
  [ "$test_build" = "$build" ] || continue
  [ -z "$only" ] || [ "$name" = "$only" ] || continue
  log="$build_dir/$name.log"
  if [ ! -x "$build_dir/$build/sim" ]; then
    echo "run: $name has no simulator, the $build build failed"
    echo "TEST $name FAIL"
    status=1
    continue
  fi
  echo "run: $name (build $build, seed $seed), log in $log"
  timeout "$limit" "$build_dir/$build/sim" +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" ${COV_DIR:++verilator+coverage+file+$COV_DIR/$name.dat} 2>&1 | tee "$log" | sed -u "s/^/$name: /"
  code=${PIPESTATUS[0]}
  if [ $code -eq 0 ] && grep -qx "TEST $name PASS" "$log"; then
    echo "TEST $name PASS"
  else
    [ $code -eq 124 ] && echo "run: $name hit the wall-clock limit"
    [ $code -ne 0 ] && [ $code -ne 124 ] && echo "run: $name exited with status $code"
    echo "TEST $name FAIL"
    status=1
  fi
done < "$list"
exit $status

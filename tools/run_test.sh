#!/usr/bin/env bash
# Run one registered test on a built testbench
set -u

test_name=$1
build=$2
seed_name=$3
simulator=$4
top=$5
bench_dir=$6
out=$7
random_modules=$8
extra=${9:-}
four_state=${FOUR_STATE:-}

# Only the simulator has a four-state mode
[ "$simulator" = poppy ] || four_state=

seed=$(printf '%s' "$seed_name" | cksum | cut -d' ' -f1)
run_dir=$out/$test_name.$build.$seed_name.$simulator
rm -rf "$run_dir"
mkdir -p "$run_dir"
log=$run_dir/log
times=$run_dir/time.txt
timed=(/usr/bin/time -o "$times" -f "%e %U %S")

echo "run $test_name build=$build seed=$seed_name simulator=$simulator${four_state:+ four-state}"
if [ "$(cat "$bench_dir/status" 2>/dev/null)" != ok ]; then
  { echo "testbench not built: $bench_dir"; tail -n 20 "$bench_dir/build.log" 2>/dev/null; } > "$log"
  status=1
else
  case $simulator in
    poppy)
      # Start the design from random two-state values, as Verilator does
      two_state=("--two-state=random:$seed")
      for module in $random_modules; do
        two_state+=(--two-state-module "$module")
      done

      # Leave a four-state test's registers unknown until its reset
      [ "$four_state" = 1 ] && two_state=()
      if [ "$four_state" != 1 ] && [ ${#two_state[@]} -eq 1 ]; then
        echo "no design module named for a random start" > "$log"
        status=1
      else
        # Simulate on one thread, which takes a fifth less processor time when make runs a job per core
        "${timed[@]}" poppy sim -f "$bench_dir/files.f" --top "$top" --threads "${SIM_THREADS:-1}" --seed "$seed" \
          "${two_state[@]}" "+test=$test_name" "+seed_name=$seed_name" $extra > "$log" 2>&1
        status=$?
      fi
      ;;
    verilator)
      # Verilator takes seeds below 2^31 only
      "${timed[@]}" "$bench_dir/obj/V$top" "+test=$test_name" "+seed_name=$seed_name" "+verilator+seed+$((seed % 2147483646 + 1))" \
        +verilator+rand+reset+2 "+verilator+coverage+file+$run_dir/coverage.dat" $extra > "$log" 2>&1
      status=$?
      ;;
    *)
      echo "unknown simulator $simulator" > "$log"
      status=1
      ;;
  esac
fi

# Keep the run's wall and processor seconds, the last line of the time file
read -r wall cpu < <(tail -n 1 "$times" 2> /dev/null | awk '{ printf "%.0f %.0f\n", $1, $2 + $3 }')
echo "${wall:-0} ${cpu:-0}" > "$times"
spent="${wall:-0} s wall, ${cpu:-0} s cpu"

# Count failed assertions and error messages, because +verilator+error+limit lets a Verilator run go on past them
# and exit 0. The "Verilog $stop" line that repeats an error stopping the run is left out
case $simulator in
  poppy) error_pattern='^(ERROR|FATAL): [^ ]+:[0-9]+: ' ;;
  verilator) error_pattern='^(\[[^]]*\] )?%(Error|Fatal): ' ;;
  *) error_pattern='^(ERROR|FATAL|%Error|%Fatal)' ;;
esac
errors=$(grep -E "$error_pattern" "$log" | grep -cv ': Verilog \$stop$')

# Pass needs exit 0, no assertion or error message and a closing count with no failure
if [ "$status" -eq 0 ] && [ "$errors" -eq 0 ] && grep -Eq "^${test_name}: [1-9][0-9]* passed, 0 failed\s*$" "$log"; then
  echo "PASS $test_name $build $seed_name $simulator in $spent"
else
  tail -n 20 "$log"
  noun=messages
  [ "$errors" -eq 1 ] && noun=message
  echo "FAIL $test_name $build $seed_name $simulator in $spent, $errors assertion or error $noun"
fi

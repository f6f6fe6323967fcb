#!/usr/bin/env bash
# Run one registered test under one simulator
set -u

test_name=$1
build=$2
seed_name=$3
simulator=$4
files=$5
top=$6
out=$7
extra=${8:-}

seed=$(printf '%s' "$seed_name" | cksum | cut -d' ' -f1)
run_dir=$out/$test_name.$build.$seed_name.$simulator
mkdir -p "$run_dir"
list=$run_dir/files.f
printf '%s\n' "rtl/build/$build/kg_build_pkg.sv" "-f rtl/kg_common.f" "-f $files" > "$list"

echo "run $test_name build=$build seed=$seed_name simulator=$simulator"
case $simulator in
  poppy)
    poppy sim -f "$list" --top "$top" --seed "$seed" "+seed_name=$seed_name" $extra > "$run_dir/log" 2>&1
    status=$?
    ;;
  verilator)
    if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
        -O1 --top-module "$top" -f "$list" -Mdir "$run_dir/obj" -j 4 > "$run_dir/build.log" 2>&1; then
      "$run_dir/obj/V$top" "+seed_name=$seed_name" "+verilator+seed+$seed" +verilator+rand+reset+2 > "$run_dir/log" 2>&1
      status=$?
    else
      cp "$run_dir/build.log" "$run_dir/log"
      status=1
    fi
    ;;
  *)
    echo "unknown simulator $simulator" > "$run_dir/log"
    status=1
    ;;
esac

# Pass needs exit 0 and a closing count with no failure
if [ "$status" -eq 0 ] && grep -Eq "${test_name}: [1-9][0-9]* passed, 0 failed\s*$" "$run_dir/log"; then
  echo "PASS $test_name $build $seed_name $simulator"
else
  tail -n 20 "$run_dir/log"
  echo "FAIL $test_name $build $seed_name $simulator"
fi

#!/usr/bin/env bash
# Build one testbench for one build and simulator
set -u

bench=$1
build=$2
simulator=$3
top=$4
files=$5
dir=$6
random_modules=${7:-}
jobs=${BUILD_JOBS:-2}

mkdir -p "$dir"
rm -f "$dir/status"
list=$dir/files.f
printf '%s\n' "rtl/build/$build/kg_build_pkg.sv" "-f rtl/kg_common.f" "-f $files" > "$list"

echo "build $bench build=$build simulator=$simulator"
times=$dir/time.txt
rm -f "$times"

# Add each step's wall and processor seconds to the build's total
timed() {
  /usr/bin/time -a -o "$times" -f "%e %U %S" "$@"
}

case $simulator in
  poppy)
    # The simulator compiles on every run, so only check that the bench elaborates
    timed poppy sim --lint-only -f "$list" --top "$top" > "$dir/build.log" 2>&1
    status=$?

    # Refuse a random-start module that is not in the sources, which the simulator would ignore
    if [ "$status" -eq 0 ]; then
      timed poppy pp -E -f "$list" > "$dir/source.txt" 2>> "$dir/build.log"
      for module in $random_modules; do
        if ! grep -Eq "^\s*module\s+$module\b" "$dir/source.txt"; then
          echo "random-start module $module not found" >> "$dir/build.log"
          status=1
        fi
      done
      rm -f "$dir/source.txt"
    fi
    ;;
  verilator)
    # Split the C++ and compile it at -O1, which cuts the top level's build by a third at the same run time
    make_flags="OPT_FAST=-O1 OPT_SLOW=-O0"

    # Share the compiled runtime between testbenches through ccache where it is installed
    if command -v ccache > /dev/null; then
      export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
      make_flags="$make_flags OBJCACHE=ccache"
    fi
    # Count lines, branches and cover properties in every build, so that each run of make test writes its own
    # coverage file. COVERAGE_CONFIG names the files whose lines are left uncounted
    options=(--coverage-line --coverage-user ${COVERAGE_CONFIG:-})

    # Build the long runs' variant on several threads and without counters
    if [ -n "${VERILATOR_THREADS:-}" ]; then
      options=(--threads "$VERILATOR_THREADS")
      echo "build $bench: $VERILATOR_THREADS threads, no coverage"
    fi
    timed verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
      -O1 --output-split 4000 -MAKEFLAGS "$make_flags" "${options[@]}" --top-module "$top" -f "$list" \
      -Mdir "$dir/obj" -j "$jobs" > "$dir/build.log" 2>&1
    status=$?
    ;;
  *)
    echo "unknown simulator $simulator" > "$dir/build.log"
    status=1
    ;;
esac

# Sum the steps' seconds
read -r wall cpu < <(awk '{ wall += $1; cpu += $2 + $3 } END { printf "%.0f %.0f\n", wall, cpu }' "$times" 2> /dev/null)
echo "${wall:-0} ${cpu:-0}" > "$times"

if [ "$status" -eq 0 ]; then
  echo ok > "$dir/status"
  echo "built $bench build=$build simulator=$simulator in ${wall:-0} s wall, ${cpu:-0} s cpu"
else
  echo failed > "$dir/status"
  tail -n 20 "$dir/build.log"
  echo "build of $bench failed, build=$build simulator=$simulator, after ${wall:-0} s wall, ${cpu:-0} s cpu"
fi

#!/usr/bin/env bash
# Equivalence of a routed netlist to the RTL, unit by unit
set -uo pipefail

top=$1
file_list=$2
netlist=$3
sdc=$4
dir=$5
clocks=$6
threads=${7:-2}
units=${8:-}
synth_script=$(dirname "$(realpath "$0")")/synth.tcl
wall=${EQUIVALENCE_WALL:-3600}
memory=${EQUIVALENCE_MEMORY:-3}
jobs_named=${EQUIVALENCE_JOBS:-top $units}

# The checker refuses symbolic links and inputs in its own folder, so the inputs go one folder below
dir=$(realpath -m "$dir")
rm -rf "$dir"
mkdir -p "$dir/in/lib"
echo "equivalence: $top from $file_list against $netlist in $dir"

# Unpack the libraries
libraries=()
for library in $SYNTH_LIBS; do
  name=$(basename "$library" .gz)
  case $library in
    *.gz) gunzip -c "$library" > "$dir/in/lib/$name" ;;
    *) cp "$library" "$dir/in/lib/$name" ;;
  esac
  libraries+=("'in/lib/$name'")
done
libraries_list=$(IFS=,; echo "${libraries[*]}")
if [ ! -f "$netlist" ] || [ ! -f "$sdc" ]; then
  echo "equivalence: FAIL the netlist $netlist or the constraints $sdc are missing"
  exit 1
fi
cp "$netlist" "$dir/in/net.v"
cp "$sdc" "$dir/in/constraints.sdc"

# Every unit must be a module of the netlist
missing=0
for unit in $units; do
  if ! grep -q "^module $unit\b" "$dir/in/net.v"; then
    echo "equivalence: FAIL the netlist has no module $unit"
    missing=1
  fi
done
[ "$missing" -eq 0 ] || exit 1

# Copy the netlist without the modules of the units named, which the job then takes as boxes
cut_units() {
  awk -v names="$1" '
    BEGIN { n = split(names, list, " "); for (i = 1; i <= n; i++) cut[list[i]] = 1 }
    /^module / { name = $2; sub(/\(.*/, "", name); skip = (name in cut) }
    !skip { print }
    /^endmodule/ { skip = 0 }
  ' "$dir/in/net.v" > "$dir/in/$2"
}

# Synthesize the design again with the job's boxed units as black boxes, and keep its stages as the
# job's hints. The checker leaves out a stage in which a box of the job has no partner, so the
# stages of the whole design, which hold every unit, give no hint to a job with boxes. Only the
# stages are written, as nothing reads this netlist.
hint_stages() {
  local name=$1 kept=$2 boxes=$3
  echo "equivalence: $name: writing the stages with the other units as boxes"
  if ! SYNTH_OUTPUTS=stages SYNTH_KEEP_UNITS="$kept" SYNTH_BLACKBOXES="$boxes" /usr/bin/time -f "%e s wall, %U s user, %M KB peak" \
      -o "$dir/time_hint_$name.txt" gatesyn "$synth_script" "$top" "$file_list" "$dir/in/constraints.sdc" \
      "$dir/hint_$name" 1 > "$dir/hint_$name.log" 2>&1; then
    tail -n 20 "$dir/hint_$name.log"
    echo "equivalence: $name: FAIL the stages were not written"
    return 1
  fi
  echo "equivalence: $name: stages written in $(tail -n 1 "$dir/time_hint_$name.txt")"
  mv "$dir/hint_$name/stages" "$dir/in/stages_$name"
}

# Write one job: name, golden top, candidate netlist, clocks, extra reference options
write_job() {
  local name=$1 candidate=$2 job_clocks=$3
  shift 3
  echo "equivalence: $name: writing the reference"
  if ! gatesyn ref --top "$top" $(printf -- '--lib %s ' "$dir"/in/lib/*) -o "$dir/in/ref_$name.v" \
      --findings "$dir/in/findings_$name.txt" "$@" -f "$file_list" > "$dir/ref_$name.log" 2>&1; then
    tail -n 20 "$dir/ref_$name.log"
    echo "equivalence: $name: FAIL the reference was not written"
    return 1
  fi
  echo "equivalence: $name: findings $(cut -d' ' -f1 "$dir/in/findings_$name.txt" | sort | uniq -c | xargs)"
  local clock_list
  clock_list=$(printf "'%s', " $job_clocks)
  cat > "$dir/job_$name.yaml" << EOF
input_paths:
  - ['in/ref_$name.v', 'in/ref_$name.v.boxes']
  - ['in/$candidate', 'in/ref_$name.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries_list]
mode: replace
golden_x: free
coarse_cells: true
clock: [${clock_list%, }]
control_rule: off
hints: ['in/stages_$name']
threads: $threads
budget_wall_s: $wall
budget_rss_gb: $memory
report_json: report_$name.json
log_file: check_$name.log
EOF
}

# Run one job and keep its verdict
prove() {
  local name=$1 status=0
  echo "equivalence: $name: proving"
  (cd "$dir" && /usr/bin/time -f "%e s wall, %U s user, %M KB peak" -o "time_$name.txt" \
    eqcheck --config "job_$name.yaml" > "run_$name.log" 2>&1) || status=$?
  tail -n 2 "$dir/run_$name.log" | sed "s/^/equivalence: $name: /"
  echo "equivalence: $name: exit $status after $(tail -n 1 "$dir/time_$name.txt")"
  echo "$name exit $status, $(tail -n 1 "$dir/time_$name.txt"), stages in $(tail -n 1 "$dir/time_hint_$name.txt")" \
    >> "$dir/results.txt"
  return "$status"
}

# Prepare and prove one job: the top with every unit as a box, or one unit in place with the others
# as boxes
run_job() {
  local name=$1 boxes=() kept=""
  for unit in $units; do
    if [ "$unit" = "$name" ]; then
      kept=$unit
    else
      boxes+=("$unit")
    fi
  done
  cut_units "${boxes[*]}" "net_$name.v"
  if ! hint_stages "$name" "$kept" "${boxes[*]}"; then
    echo "$name no stages" >> "$dir/results.txt"
  elif write_job "$name" "net_$name.v" "$clocks" $(printf -- '--blackbox %s ' "${boxes[@]}"); then
    prove "$name"
  else
    echo "$name no reference" >> "$dir/results.txt"
  fi
  rm -rf "$dir/in/net_$name.v" "$dir/in/stages_$name"
}

# Run the jobs side by side, one thread each, as many at once as threads allow. Several clocks need
# the pulse rule off, so glitches and crossings are left unchecked.
: > "$dir/results.txt"
job_threads=$threads
threads=1
for name in $jobs_named; do
  while [ "$(jobs -rp | wc -l)" -ge "$job_threads" ]; do
    wait -n
  done
  run_job "$name" &
done
wait

# Every job must have ended with exit status 0
failed=()
for name in $jobs_named; do
  grep -q "^$name exit 0," "$dir/results.txt" || failed+=("$name")
done
echo "equivalence: results"
sed 's/^/equivalence:   /' "$dir/results.txt"

if [ ${#failed[@]} -gt 0 ]; then
  for name in "${failed[@]}"; do
    grep -hE "REJECTED|NOT VERIFIED|INCONCLUSIVE" "$dir/run_$name.log" 2> /dev/null | head -n 20 |
      sed "s/^/equivalence: $name: /"
  done
  echo "equivalence: FAIL ${failed[*]}"
  exit 1
fi
echo "equivalence: equivalent, $(wc -l < "$dir/results.txt") jobs"

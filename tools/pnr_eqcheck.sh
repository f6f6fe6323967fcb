#!/usr/bin/env bash
# Equivalence of a routed netlist to the RTL
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
dir=$5
clocks=$6
threads=${7:-2}

# The checker refuses symbolic links and inputs in its own folder, so the inputs go one folder below
dir=$(realpath -m "$dir")
rm -rf "$dir"
mkdir -p "$dir/in/lib"
echo "eqcheck: $top from $file_list against $netlist in $dir"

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
cp "$netlist" "$dir/in/net.v"
cp -r "$(realpath "$stages")" "$dir/in/stages"

# Write the reference from the RTL, with the macros as boxes
echo "eqcheck: writing the reference"
if ! gatesyn ref --top "$top" $(printf -- '--lib %s ' "$dir"/in/lib/*) -o "$dir/in/ref.v" \
    --findings "$dir/in/findings.txt" -f "$file_list" > "$dir/ref.log" 2>&1; then
  tail -n 20 "$dir/ref.log"
  echo "eqcheck: FAIL the reference was not written"
  exit 1
fi

# Let an x of the reference take any value where the findings name one
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$dir/in/findings.txt"; then
  golden_x=dont_care
fi
echo "eqcheck: golden_x $golden_x, findings: $(cut -d' ' -f1 "$dir/in/findings.txt" | sort | uniq -c | xargs)"

# Several clocks need the pulse rule off, so glitches and crossings are left unchecked
clock_list=$(printf "'%s', " $clocks)
libraries_list=$(IFS=,; echo "${libraries[*]}")
cat > "$dir/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [${clock_list%, }]
control_rule: off
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
budget_rss_gb: 9
report_json: report.json
log_file: check.log
EOF

echo "eqcheck: proving"
status=0
(cd "$dir" && /usr/bin/time -f "%e s wall, %U s user, %M KB peak" -o time.txt \
  eqcheck --config job.yaml > run.log 2>&1) || status=$?
tail -n 5 "$dir/run.log"
echo "eqcheck: exit $status after $(cat "$dir/time.txt")"
if [ "$status" -ne 0 ]; then
  echo "eqcheck: FAIL"
  exit 1
fi
echo "eqcheck: equivalent"

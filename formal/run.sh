#!/usr/bin/env bash
# Run every formal proof, one at a time
set -u

out=${1:-build/formal}
only=${2:-}
mkdir -p "$out"
out=$(cd "$out" && pwd)
summary=$out/summary.txt
: > "$summary"
passed=0
failed=0
known=0
time_limit=${FORMAL_TIME_LIMIT:-600}

# Fail when the prover is missing, since a proof that cannot run is no pass
for tool in sby yosys yosys-abc python3; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; exit 1; }
done

# Keep the prover's scratch files on a short path, because it hangs on a long one
export TMPDIR=/tmp

# Read an option of one task, given for all tasks or for that task alone
option() {
  awk -v task="$2:" -v name="$3" '$1 == name { print $2 } $1 == task && $2 == name { print $3 }' "$1" | tail -n 1
}

cd "$(dirname "$0")"

# Regenerate the small build package from the lite one and stop when the committed copy differs
echo "formal: regenerating kg_build_small_pkg.sv from the lite build"
python3 kg_build_small_pkg_gen.py --out "$out/kg_build_small_pkg.sv" || exit 1
if ! diff -u kg_build_small_pkg.sv "$out/kg_build_small_pkg.sv"; then
  echo "formal: kg_build_small_pkg.sv is out of date, run formal/kg_build_small_pkg_gen.py and commit it"
  exit 1
fi

for file in *.sby; do
  name=${file%.sby}
  tasks=$(sby --dumptasks "$file")
  for task in $tasks; do
    proof=${name}_$task
    [[ -z "$only" || "$proof" == $only* ]] || continue
    mode=$(option "$file" "$task" mode)
    depth=$(option "$file" "$task" depth)
    case $mode in
      prove) kind=unbounded ;;
      cover) kind="cover $depth" ;;
      *) kind="depth $depth" ;;
    esac
    echo "formal $proof: running ($kind)"
    start=$(date +%s.%N)
    rm -rf "${out:?}/$proof"
    timeout "$time_limit" sby -f "$file" -d "$out/$proof" "$task" > "$out/$proof.log" 2>&1
    seconds=$(echo "$start $(date +%s.%N)" | awk '{ printf "%.1f", $2 - $1 }')
    result=$(awk '{ print $1; exit }' "$out/$proof/status" 2> /dev/null)
    result=${result:-MISSING}
    if [ "$result" = PASS ]; then
      passed=$((passed + 1))
    elif [ "$result" = FAIL ] && grep -qx "$proof" known.txt 2> /dev/null; then
      known=$((known + 1))
      result="FAIL (known)"
    else
      failed=$((failed + 1))
      grep -h "failed assertion\|ERROR" "$out/$proof.log" | head -n 5
    fi
    printf '%-28s %-12s %-13s %6s s\n' "$proof" "$kind" "$result" "$seconds" | tee -a "$summary"
  done
done

echo "formal: $passed passed, $failed failed, $known known to fail"
test "$failed" -eq 0 -a "$passed" -gt 0

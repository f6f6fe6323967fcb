#!/usr/bin/env bash
# Prove a surviving notch mutant equivalent to its module with the open equivalence passes
set -euo pipefail

id=$1
top=$2
row=$(grep -P "^$id\t" dv/mutants/mutants.tsv) || { echo "equiv: no row $id"; exit 1; }
file=$(cut -f3 <<< "$row")
line=$(cut -f4 <<< "$row")
old=$(cut -f7 <<< "$row")
new=$(cut -f8 <<< "$row")
work=build/mutants/equiv-$id
rm -rf "$work"
mkdir -p "$work"

# Plant the fault in a renamed copy of the module
cp "$file" "$work/mutant.sv"
MUTANT_OLD=$old MUTANT_NEW=$new /usr/bin/python3 dv/mutants/plant.py "$work/mutant.sv" "$line" ||
  { echo "equiv: the row's line is gone"; exit 1; }
sed -i "s/^module $top\b/module ${top}_mutant/" "$work/mutant.sv"

# Read the notch sources with the survey build, then match and prove every output and register. A mutant
# may index one past an array's end, which the simulators accept, so the reader lets it.
sources="rtl/build/survey/kg_build_pkg.sv rtl/pkg/kg_pkg.sv rtl/pkg/kg_csr_pkg.sv $(grep -h 'kg_fe_notch\|kg_fe_requant' rtl/frontend/kg_frontend.f | tr '\n' ' ')"
cat > "$work/prove.ys" <<YS
read_slang -Wno-index-oob $sources $work/mutant.sv --top ${top}_mutant --top $top
proc
memory
opt_clean
async2sync
equiv_make $top ${top}_mutant equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
YS
echo "equiv $id: proving $top against its mutant"
if TMPDIR=/tmp yosys -q -l "$work/prove.log" "$work/prove.ys" > /dev/null 2>&1; then
  grep -q "Equivalence successfully proven" "$work/prove.log"
  echo "equiv $id: equivalent"
else
  tail -n 5 "$work/prove.log"
  echo "equiv $id: FAIL, not proved"
  exit 1
fi

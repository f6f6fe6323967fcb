#!/usr/bin/env bash
# Run every mutant of the listed units against its test
set -u

table=dv/mutants/mutants.tsv
units=" $* "
out=build/mutants
time_limit=${MUTANT_TIME_LIMIT:-600}
mkdir -p "$out"
killed=0
survived=0
rm -f "$out"/*.verdict

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test_name=$6
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z --cached --others --exclude-standard | xargs -0 cp --parents -t "$copy" 2> /dev/null

  # Take the row's line, or the line with its text nearest to it if edits above it moved it
  if ! MUTANT_OLD=$old MUTANT_NEW=$new /usr/bin/python3 dv/mutants/plant.py "$copy/$file" "$line"; then
    echo "$id gone" > "$out/$id.verdict"
    return
  fi
  # Run the test's builds and seeds one at a time, and stop at the first run that kills the mutant
  local runs run verdict=survived
  local deadline=$((SECONDS + time_limit))
  runs=$(cd "$copy" && make -s --no-print-directory "runs-$test_name" 'SIMULATORS=$(PRIMARY_SIMULATOR)')
  for run in $runs; do
    # A run past the time limit is not a kill
    if [ "$SECONDS" -ge "$deadline" ]; then
      verdict=timed-out
      break
    fi
    (cd "$copy" && timeout $((deadline - SECONDS)) make --no-print-directory "build/make/runs/$run.result" \
      'SIMULATORS=$(PRIMARY_SIMULATOR)' >> mutant.log 2>&1)
    if [ $? -eq 124 ]; then
      verdict=timed-out
      break
    fi

    # A failed check (an assertion or error message counted by the runner, or a closing count with
    # failures) or the watchdog kills it, never a build error
    if grep -Eq ", [1-9][0-9]* assertion or error messages?$" "$copy/build/make/runs/$run.result" 2> /dev/null ||
      grep -Eq ": [0-9]+ passed, [1-9][0-9]* failed" "$copy/build/make/runs/$run/log" 2> /dev/null; then
      verdict=killed
      break
    fi
  done
  echo "$id $verdict" > "$out/$id.verdict"
}

while IFS=$'\t' read -r id unit file line kind operator old new test_name; do
  case $id in id | "#"*) continue ;; esac
  case "$units" in *" $unit "*) ;; *) continue ;; esac
  echo "mutant $id ($unit, $kind, $operator) against $test_name"
  run_one "$id" "$file" "$line" "$old" "$new" "$test_name" &
  while [ "$(jobs -rp | wc -l)" -ge "${MUTANT_JOBS:-$(nproc)}" ]; do wait -n; done
done < "$table"
wait

# Survivors listed in open.tsv are reported but do not fail the run
known=0
for verdict in "$out"/*.verdict; do
  [ -e "$verdict" ] || continue
  id=$(cut -d' ' -f1 "$verdict")
  case $(cut -d' ' -f2 "$verdict") in
    killed)
      killed=$((killed + 1))
      cat "$verdict"
      ;;
    *)
      if grep -q "^$id"$'\t' dv/mutants/open.tsv; then
        known=$((known + 1))
        echo "$(cat "$verdict") (listed in open.tsv)"
      else
        survived=$((survived + 1))
        cat "$verdict"
      fi
      ;;
  esac
done
echo "mutants listed as open or waived: $known"
echo "mutants: $killed passed, $survived failed"
test "$survived" -eq 0

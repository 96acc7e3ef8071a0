#!/usr/bin/env bash
# Run every mutant of the table against its test, each on its own copy of the tree
# A test is unit-NAME (the unit testbench in the simulator) or BUILD/NAME:SEED.
# MUTANT_ROOT and MUTANT_TABLE point the script at another tree or table, and
# MUTANT_ONLY takes a list of ids. MUTANT_REUSE_RESULTS=1 takes the baseline
# from the tree's own build/ results, which must come from the committed tree.
set -euo pipefail

root=${MUTANT_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
table=${MUTANT_TABLE:-$root/dv/mutants/table.tsv}
work=$root/build/mutants
results=$work/results.tsv
only=${MUTANT_ONLY:-}

if [[ ! -f $table ]]; then
  echo "run.sh: no mutant table at $table" >&2
  exit 1
fi

# Copy of the committed tree, so that work in progress never leaks in
copy_tree() {
  local destination=$1
  rm -rf "$destination"
  mkdir -p "$destination"
  git -C "$root" archive HEAD | tar -C "$destination" -xf -
}

# Result file and compile target of a test
result_of() {
  local test=$1
  if [[ $test == unit-* ]]; then
    echo "build/unit/${test#unit-}/sim.result"
  elif [[ $test =~ ^([a-z]+)/([A-Za-z0-9_]+):([0-9]+)$ ]]; then
    echo "build/test/${BASH_REMATCH[1]}/${BASH_REMATCH[2]}-${BASH_REMATCH[3]}.result"
  else
    echo "run.sh: test name '$test' is neither unit-NAME nor BUILD/NAME:SEED" >&2
    return 1
  fi
}

compile_target_of() {
  local test=$1
  if [[ $test == unit-* ]]; then
    echo "sim-elab-$test"
  else
    echo "sim-elab-${test%%/*}"
  fi
}

# Runs a test in a tree and prints passed, failed, timeout or build-error
run_test() {
  local tree=$1 test=$2 log=$3 result
  result=$(result_of "$test")
  if ! make -C "$tree" --no-print-directory "$(compile_target_of "$test")" > "$log" 2>&1; then
    echo build-error
    return
  fi
  make -C "$tree" --no-print-directory "$tree/$result" >> "$log" 2>&1 || true
  if [[ ! -f $tree/$result ]]; then
    echo build-error
  elif [[ $(cat "$tree/$result") == passed ]]; then
    echo passed
  elif grep -q 'exit 124' "$tree/$result"; then
    echo timeout
  else
    echo failed
  fi
}

mkdir -p "$work"
printf 'id\ttest\toutcome\n' > "$results"

# Rows, with the header and comments left out
mapfile -t rows < <(grep -vE $'^(#|id\t|[[:space:]]*$)' "$table" || true)
if [[ ${#rows[@]} -eq 0 ]]; then
  echo "run.sh: the table has no rows" >&2
  exit 1
fi

# Unchanged tree first, so that a test that already fails kills nothing
# The baseline tests run side by side in one copy; each writes its own result
jobs=${MUTANT_JOBS:-$(nproc)}
declare -A baseline
copy_tree "$work/baseline"
baseline_tests=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id _ _ _ _ _ _ test <<< "$row"
  if [[ -n $only && " $only " != *" $id "* ]]; then
    continue
  fi
  if [[ -n $test && $test != waived:* && $test != eqy:* && " ${baseline_tests[*]} " != *" $test "* ]]; then
    baseline_tests+=("$test")
  fi
done
# A clean tree that has just run its tests is its own baseline
reuse=${MUTANT_REUSE_RESULTS:-}
if [[ -n $reuse && -n $(git -C "$root" status --porcelain --untracked-files=no) ]]; then
  echo "run.sh: the tree has local changes, so its results cannot stand as the baseline" >&2
  reuse=
fi
to_run=()
for test in "${baseline_tests[@]}"; do
  result=$root/$(result_of "$test")
  if [[ -n $reuse && -f $result ]]; then
    if [[ $(cat "$result") == passed ]]; then baseline[$test]=passed; else baseline[$test]=failed; fi
  else
    to_run+=("$test")
  fi
done

# Shared products are built once before the tests start side by side
if [[ ${#to_run[@]} -gt 0 ]]; then
  make -C "$work/baseline" --no-print-directory "$work/baseline/build/model/libgmb_model.so" \
    "$work/baseline/build/model/libgmb_vec_model.so" > "$work/baseline-model.log" 2>&1 || true
  for build in $(printf '%s\n' "${to_run[@]}" | sed -n 's#^\([a-z]*\)/.*#\1#p' | sort -u); do
    make -C "$work/baseline" --no-print-directory "sim-elab-$build" > "$work/baseline-$build.log" 2>&1 || true
  done
fi
index=0
for test in "${to_run[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n || true
  done
  (run_test "$work/baseline" "$test" "$work/baseline-$index.log" > "$work/baseline-$index.outcome") &
  index=$((index + 1))
done
wait || true
index=0
for test in "${to_run[@]}"; do
  baseline[$test]=$(cat "$work/baseline-$index.outcome")
  index=$((index + 1))
done
for test in "${baseline_tests[@]}"; do
  echo "baseline $test: ${baseline[$test]}"
done

# Equivalence of a mutant copy with the committed tree, by an eqy job whose
# @GOLD@ and @GATE@ stand for the two trees; prints equivalent or not-proved
prove_equivalent() {
  local tree=$1 job=$2 log=$3
  sed -e "s#@GOLD@#$work/baseline#g" -e "s#@GATE@#$tree#g" "$root/$job" > "$tree/equiv.eqy"
  if (cd "$tree" && timeout 600 eqy -f equiv.eqy -d equiv > "$log" 2>&1); then
    echo equivalent
  else
    echo not-proved
  fi
}

# One mutant on its own copy; prints its outcome
run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 tree current indent outcome
  tree=$work/$id
  copy_tree "$tree"
  current=$(sed -n "${line}p" "$tree/$file")
  indent=${current%%[![:space:]]*}
  if [[ ${current#"$indent"} != "$old" ]]; then
    echo "run.sh: $id: line $line of $file is not the table's old text" >&2
    echo "  table: $old" >&2
    echo "  file:  ${current#"$indent"}" >&2
    echo stale-line
    return
  fi
  LINE="$line" NEW="$indent$new" python3 -c '
import os, sys
path = sys.argv[1]
with open(path) as handle:
    lines = handle.read().split("\n")
lines[int(os.environ["LINE"]) - 1] = os.environ["NEW"]
with open(path, "w") as handle:
    handle.write("\n".join(lines))
' "$tree/$file"
  if [[ $test == eqy:* ]]; then
    prove_equivalent "$tree" "${test#eqy:}" "$tree/mutant.log"
    return
  fi
  outcome=$(run_test "$tree" "$test" "$tree/mutant.log")
  case $outcome in
    failed) echo killed ;;
    passed) echo survived ;;
    *) echo "$outcome" ;;
  esac
}

# Mutants run side by side, each writing its outcome to a file of its own
declare -A row_class row_unit row_test
ids=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line class old new test <<< "$row"
  if [[ -n $only && " $only " != *" $id "* ]]; then
    continue
  fi
  ids+=("$id")
  row_class[$id]=$class
  row_unit[$id]=$unit
  row_test[$id]=$test
  rm -f "$work/$id.outcome"
  if [[ -z $test ]]; then
    echo unassigned > "$work/$id.outcome"
  elif [[ $test == waived:* ]]; then
    echo waived > "$work/$id.outcome"
  elif [[ $test != eqy:* && ${baseline[$test]} != passed ]]; then
    echo "baseline-${baseline[$test]}" > "$work/$id.outcome"
  else
    while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
      wait -n || true
    done
    (run_mutant "$id" "$file" "$line" "$old" "$new" "$test" > "$work/$id.outcome.part" &&
      mv "$work/$id.outcome.part" "$work/$id.outcome") &
  fi
done
wait || true

killed=0
survived=0
not_run=0
waived=0
for id in "${ids[@]}"; do
  outcome=$(cat "$work/$id.outcome" 2> /dev/null || echo no-outcome)
  case $outcome in
    killed | equivalent) killed=$((killed + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "${row_test[$id]}" "$outcome" >> "$results"
  echo "$id (${row_class[$id]}, ${row_unit[$id]}) $outcome"
done

# At most two survivors may be waived, each with its reason in the table
echo "$killed killed or proved equivalent, $survived survived, $waived waived, $not_run not run"
[[ $survived -eq 0 && $not_run -eq 0 && $waived -le 2 ]]

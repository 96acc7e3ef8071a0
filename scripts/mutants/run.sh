#!/usr/bin/env bash
# Run every mutant of the table against its test, each on its own copy of the tree
# A test is unit-NAME (the unit testbench in the simulator) or BUILD/NAME:SEED.
# MUTANT_ROOT and MUTANT_TABLE point the script at another tree or table, and
# MUTANT_ONLY takes a list of ids.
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

# Copy of the tree without build products or history
copy_tree() {
  local destination=$1
  rm -rf "$destination"
  mkdir -p "$destination"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$destination" -xf -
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
declare -A baseline
copy_tree "$work/baseline"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r _ _ _ _ _ _ _ test <<< "$row"
  if [[ -n $test && -z ${baseline[$test]:-} ]]; then
    baseline[$test]=$(run_test "$work/baseline" "$test" "$work/baseline.log")
    echo "baseline $test: ${baseline[$test]}"
  fi
done

killed=0
survived=0
not_run=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line class old new test <<< "$row"
  if [[ -n $only && " $only " != *" $id "* ]]; then
    continue
  fi
  if [[ -z $test ]]; then
    outcome=unassigned
  elif [[ ${baseline[$test]} != passed ]]; then
    outcome=baseline-${baseline[$test]}
  else
    tree=$work/$id
    copy_tree "$tree"
    current=$(sed -n "${line}p" "$tree/$file")
    indent=${current%%[![:space:]]*}
    if [[ ${current#"$indent"} != "$old" ]]; then
      echo "run.sh: $id: line $line of $file is not the table's old text" >&2
      echo "  table: $old" >&2
      echo "  file:  ${current#"$indent"}" >&2
      exit 1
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
    outcome=$(run_test "$tree" "$test" "$tree/mutant.log")
    case $outcome in
      failed) outcome=killed ;;
      passed) outcome=survived ;;
    esac
  fi
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$test" "$outcome" >> "$results"
  echo "$id ($class, $unit) $outcome"
done

echo "$killed killed, $survived survived, $not_run not run"
[[ $survived -eq 0 && $not_run -eq 0 ]]

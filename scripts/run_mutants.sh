#!/usr/bin/env bash
# Usage: scripts/run_mutants.sh [--units FILE] [ID...]
#
# Runs the rows of dv/mutants/mutants.tsv, all of them or those of the units listed in FILE, each
# on its own copy of the repository in $BUILD/mutants/<id>/. Only a test failure on the mutant
# counts as killed, and only when the same test passes on an unchanged copy.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-$root/build}
python=${PYTHON:-$build/venv/bin/python}
time_limit=${MUTANT_TIMEOUT:-900}

die() {
  echo "run_mutants: $*" >&2
  exit 1
}

units_file=
if [[ ${1:-} == --units ]]; then
  units_file=$2
  shift 2
fi
ids=("$@")

[[ -f $table ]] || die "no table at $table"
rows=$(awk -F '\t' '!/^#/ && $1 != "id" && NF' "$table")

if [[ -n $units_file ]]; then
  [[ -f $units_file ]] || die "no unit list at $units_file"
  units=$(sed -e 's/#.*//' -e 's/[[:space:]]//g' "$units_file" | awk 'NF')
  if [[ -z $units ]]; then
    echo "run_mutants: no units listed in $units_file, so no mutants run"
    exit 0
  fi
  rows=$(awk -F '\t' 'NR == FNR { listed[$1] = 1; next } $2 in listed' <(echo "$units") - <<< "$rows")
fi
if ((${#ids[@]} > 0)); then
  rows=$(awk -F '\t' 'NR == FNR { listed[$1] = 1; next } $1 in listed' <(printf '%s\n' "${ids[@]}") - <<< "$rows")
fi
[[ -n $rows ]] || die "no rows to run in $table"

[[ -x $python ]] || die "no Python at $python"
command -v timeout > /dev/null || die "timeout not found"

# Fresh copy of the repository without build products
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# Runs one test in a copy; prints passed, failed, time-out or error
run_test() {
  local tree=$1 test_id=$2 status=0
  (cd "$tree" && CW_BUILD_ROOT="$tree/build" PYTHONPATH="$tree/dv/model" \
    timeout --kill-after=30 "$time_limit" "$python" -m pytest -p no:cacheprovider -q "$test_id") \
    > "$tree/pytest.log" 2>&1 || status=$?
  if ((status == 0)); then
    echo passed
  elif ((status == 124 || status == 137)); then
    echo time-out
  elif ((status == 1)) && grep -qsE '<(failure|error)[ >]' "$tree"/build/*/*.result.xml; then
    # A failing test result, as opposed to a build that stopped before any test ran
    echo failed
  else
    echo error
  fi
}

# Each test must pass on unchanged RTL first
baseline=$build/mutants/baseline
declare -A baseline_result
while read -r test_id; do
  [[ $test_id == - ]] && continue
  copy_tree "$baseline"
  baseline_result[$test_id]=$(run_test "$baseline" "$test_id")
  echo "baseline $test_id: ${baseline_result[$test_id]}"
done < <(cut -f 7 <<< "$rows" | sort -u)

killed=0
survived=0
not_run=0
while IFS=$'\t' read -r id unit file line old new test_id; do
  tree=$build/mutants/$id
  copy_tree "$tree"
  current=$(sed -n "${line}p" "$tree/$file" 2> /dev/null | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')

  if [[ $test_id == - ]]; then
    status="no test"
  elif [[ ${baseline_result[$test_id]} != passed ]]; then
    status="test fails without the mutant"
  elif [[ $current != "$old" ]]; then
    status="line gone"
  else
    NEW=$new awk -v target="$line" 'NR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
      "$tree/$file" > "$tree/$file.mutant"
    mv "$tree/$file.mutant" "$tree/$file"
    case $(run_test "$tree" "$test_id") in
      failed) status=killed ;;
      passed) status=survived ;;
      time-out) status="time-out" ;;
      *) status="does not build or run" ;;
    esac
  fi

  case $status in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  printf '%s\t%s\t%s:%s\t%s\n' "$id" "$unit" "$file" "$line" "$status"
done <<< "$rows"

echo "mutants: $killed killed, $survived survived, $not_run not run"
((survived == 0 && not_run == 0))

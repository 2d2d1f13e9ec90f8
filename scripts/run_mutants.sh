#!/usr/bin/env bash
# Usage: scripts/run_mutants.sh [-j JOBS] [--units FILE] [ID...]
#
# Runs the rows of dv/mutants/mutants.tsv, all of them or those of the units listed in FILE, each
# on its own copy of the repository in $BUILD/mutants/<id>/, JOBS copies at a time (MUTANT_JOBS, 1
# by default), the rows with the longest test first. Each row runs the one test it names, which builds
# only the bench of that test. Only a test failure on the mutant counts as killed, and only when the
# same test passes on an unchanged copy. The unchanged copy is shared by every test, so each bench is
# built once there.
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
jobs=${MUTANT_JOBS:-1}
while (($# > 0)); do
  case $1 in
    --units)
      units_file=${2:-}
      shift 2 || die "--units needs a file"
      ;;
    -j)
      jobs=${2:-}
      shift 2 || die "-j needs a number"
      ;;
    -j*)
      jobs=${1#-j}
      shift
      ;;
    *) break ;;
  esac
done
[[ $jobs =~ ^[1-9][0-9]*$ ]] || die "-j needs a positive number, not '$jobs'"
ids=("$@")

# Parallel runs share the machine, so each Verilator build gets one job unless told otherwise
if ((jobs > 1)); then
  export CW_BUILD_JOBS=${CW_BUILD_JOBS:-1}
fi

[[ -f $table ]] || die "no table at $table"

# Survivors shown to be equivalent by a proof that is not eqy or mcy, at most two, each with a reason
waiver_file=$root/dv/mutants/waivers.tsv
declare -A waived
if [[ -f $waiver_file ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == \#* || $id == id ]] && continue
    [[ -n $reason ]] || die "waiver of $id has no reason"
    waived[$id]=$reason
  done < "$waiver_file"
fi
((${#waived[@]} <= 2)) || die "more than two waivers in $waiver_file"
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

# Runs one test in a copy with the given build root, with any extra environment after the log; prints passed,
# failed, time-out or error
run_test() {
  local tree=$1 build_root=$2 test_id=$3 log=$4 status=0
  shift 4
  (cd "$tree" && env "$@" CW_BUILD_ROOT="$build_root" PYTHONPATH="$tree/dv/model" \
    timeout --kill-after=30 "$time_limit" "$python" -m pytest -p no:cacheprovider -q "$test_id") \
    > "$log" 2>&1 || status=$?
  if ((status == 0)); then
    echo passed
  elif ((status == 124 || status == 137)); then
    echo time-out
  elif ((status == 1)) && grep -rqsE --include='*.xml' '<(failure|error)[ />]' "$build_root"; then
    # A failing test result, as opposed to a build that stopped before any test ran
    echo failed
  else
    echo error
  fi
}

# Runs up to $jobs commands at a time
running=0
start_job() {
  if ((running >= jobs)); then
    wait -n || true
    running=$((running - 1))
  fi
  "$@" &
  running=$((running + 1))
}

# Each test must pass on unchanged RTL first. Only a pass counts there, so the tests share one build root.
run_baseline() {
  local tree=$build/mutants/baseline/tree index=$1 test_id=$2
  run_test "$tree" "$tree/build" "$test_id" "$build/mutants/baseline/$index.log" > "$build/mutants/baseline/$index.result"
}

# Applies one row to its own copy and runs its test, leaving the status in <id>.result
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test_id=$6 baseline=$7
  local tree=$build/mutants/$id current status
  copy_tree "$tree"
  current=$(sed -n "${line}p" "$tree/$file" 2> /dev/null | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')

  if [[ $test_id == - ]]; then
    status="no test"
  elif [[ $baseline != passed ]]; then
    status="test fails without the mutant"
  elif [[ $current != "$old" ]]; then
    status="line gone"
  else
    NEW=$new awk -v target="$line" 'NR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
      "$tree/$file" > "$tree/$file.mutant"
    mv "$tree/$file.mutant" "$tree/$file"
    # A bench that runs several cocotb tests stops at the first failure, which already kills the mutant
    case $(run_test "$tree" "$tree/build" "$test_id" "$tree/pytest.log" COCOTB_MAX_FAILURES=1) in
      failed) status=killed ;;
      passed) status=survived ;;
      time-out) status="time-out" ;;
      *) status="does not build or run" ;;
    esac
    # The bench build of a mutant is not used again
    rm -rf "$tree/build/benches"
  fi
  echo "$status" > "$tree.result"
}

# Longest test first, by the times of dv/test_times.tsv, and a test not listed there before all others
times_file=$root/dv/test_times.tsv
by_time() {
  awk -F '\t' -v column="$1" 'FILENAME == ARGV[1] { if (!/^#/) seconds[$1] = $2; next }
    { print (($column in seconds) ? seconds[$column] : 1e9) "\t" $0 }' \
    "$([[ -f $times_file ]] && echo "$times_file" || echo /dev/null)" - | sort -t $'\t' -k1,1gr -s | cut -f 2-
}
table_rows=$rows
rows=$(by_time 7 <<< "$rows")

mapfile -t tests < <(cut -f 7 <<< "$rows" | grep -vx -- - | awk '!seen[$0]++')
rm -rf "$build/mutants/baseline"
mkdir -p "$build/mutants/baseline"
copy_tree "$build/mutants/baseline/tree"
for index in "${!tests[@]}"; do
  start_job run_baseline "$index" "${tests[$index]}"
done
wait
running=0
declare -A baseline_result
for index in "${!tests[@]}"; do
  baseline_result[${tests[$index]}]=$(cat "$build/mutants/baseline/$index.result" 2> /dev/null || echo error)
  echo "baseline ${tests[$index]}: ${baseline_result[${tests[$index]}]}"
done

while IFS=$'\t' read -r id unit file line old new test_id; do
  rm -f "$build/mutants/$id.result"
  start_job run_row "$id" "$file" "$line" "$old" "$new" "$test_id" "${baseline_result[$test_id]:-}"
done <<< "$rows"
wait

killed=0
survived=0
waived_count=0
not_run=0
while IFS=$'\t' read -r id unit file line old new test_id; do
  status=$(cat "$build/mutants/$id.result" 2> /dev/null || echo "no result")
  case $status in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [[ -n ${waived[$id]:-} ]]; then
        status="survived, waived: ${waived[$id]}"
        waived_count=$((waived_count + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  printf '%s\t%s\t%s:%s\t%s\n' "$id" "$unit" "$file" "$line" "$status"
done <<< "$table_rows"

echo "mutants: $killed killed, $survived survived, $waived_count waived, $not_run not run"
((survived == 0 && not_run == 0))

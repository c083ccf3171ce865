#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANTS_TABLE:-$root/dv/mutants/mutants.tsv}
waivers=${MUTANTS_WAIVERS:-$root/dv/mutants/waivers.txt}
work=${MUTANTS_WORK:-$root/build/mutants}
baseline=${MUTANTS_BASELINE:-$root/build/results}
jobs=${MUTANTS_JOBS:-2}
default_test=${MUTANTS_DEFAULT_TEST:-random}
limit=${MUTANTS_TIMEOUT:-1800}
configs="full small full_800g small_800g"
control=${MUTANTS_PROOF_CONTROL:-m016}
build_limit=${MUTANTS_BUILD_TIMEOUT:-3600}
build_jobs=${MUTANTS_VERILATOR_JOBS:-2}
apply_only=0

usage() {
  echo "usage: $0 [--apply-only] [id ...]" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case $1 in
    --apply-only) apply_only=1; shift ;;
    -*) usage ;;
    *) break ;;
  esac
done

for tool in rsync make verilator slang python3 timeout yosys yosys-abc; do
  command -v "$tool" > /dev/null || { echo "error: $tool not found"; exit 1; }
done
test -f "$table" || { echo "error: $table missing"; exit 1; }
head -1 "$table" | grep -q -i '^#.*deliberate test bugs' \
  || { echo "error: $table must open with the comment that its rows are deliberate test bugs"; exit 1; }
grep -q -x $'id\tfile\tline\told\tnew\ttest' "$table" || { echo "error: $table has no header line"; exit 1; }

if command -v ccache > /dev/null; then
  export OBJCACHE=${OBJCACHE-ccache}
fi
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
unset SIM_PLUSARGS

# rows whose test is "equiv" are proved equivalent with a tool, the others are switched
mkdir -p "$work/rows" "$work/proofs"
switched_table=$work/switched.tsv
awk -F'\t' '$6 != "equiv"' "$table" > "$switched_table"
proof_rows=$(awk -F'\t' '$6 == "equiv" { print $1 }' "$table")
proofs=
switched=
for id in "$@"; do
  if grep -q -x -F "$id" <<< "$proof_rows"; then proofs="$proofs $id"; else switched="$switched $id"; fi
done
if [ $# -eq 0 ]; then
  proofs=$proof_rows
fi

# one copy, every switched row behind its switch
tree=$work/tree
mkdir -p "$tree"
rsync -a --delete --exclude=/build --exclude=/.git "$root/" "$tree/"
jobs_file=$work/jobs.tsv
rm -f "$jobs_file"
if ! python3 "$root/dv/mutants/switch_rows.py" --jobs "$jobs_file" --default-test "$default_test" \
  "$switched_table" "$tree" $switched > "$work/switch.log" 2>&1; then
  cat "$work/switch.log"
  echo "error: the rows above do not switch, rewrite them in $table"
  exit 1
fi
if [ "$apply_only" = 1 ]; then
  cat "$work/switch.log"
  exit 0
fi
tail -1 "$work/switch.log"
if [ $# -gt 0 ] && [ -z "$switched" ]; then
  : > "$jobs_file"
fi
tests=$(cut -f3 "$jobs_file" | sort -u)

# every proof at all four configurations, beside the simulations
prove() {
  local id=$1 config=$2
  python3 "$root/dv/mutants/prove_row.py" --work "$work/proofs" --cpu-limit "$limit" \
    "$table" "$id" "$config" > "$work/proofs/$id.$config.log" 2>&1 || true
}
export root table work limit
export -f prove
proof_start=$(date +%s)
{
  [ -z "$proofs" ] || echo "$control full"
  for id in $proofs; do
    for config in $configs; do echo "$id $config"; done
  done
} | xargs -r -n 2 -P "$jobs" nice -n 5 bash -c 'prove "$@"' _ &
proof_pid=$!
trap 'kill "$proof_pid" 2> /dev/null || true' EXIT

# pass, fail, build-error or timeout from a test log
verdict() {
  local log=$1
  if [ ! -f "$log" ]; then
    echo build-error
  elif grep -q '^BUILD-ERROR' "$log"; then
    echo build-error
  elif [ "$(grep '^EXIT ' "$log" | tail -1)" = "EXIT 124" ]; then
    echo timeout
  elif grep -q -E '^\s*TEST \S+ PASS' "$log" && ! grep -q -E '^\s*TEST \S+ FAIL' "$log" \
    && [ "$(grep '^EXIT ' "$log" | tail -1)" = "EXIT 0" ]; then
    echo pass
  else
    echo fail
  fi
}

make_tests() {
  local dir=$1 log=$2
  shift 2
  make -C "$dir" --no-print-directory -k -j "$jobs" UNIT_TIMEOUT="$build_limit" TOP_TIMEOUT="$limit" \
    VERILATOR_JOBS="$build_jobs" TOP_VERILATOR_JOBS="$jobs" $(printf 'build/results/%s.log ' "$@") > "$log" 2>&1 || true
}

# every test must pass on the product, from the test stage's logs where present
missing=
for test in $tests; do
  [ -f "$baseline/$test.log" ] || missing="$missing $test"
done
if [ -n "$missing" ]; then
  echo "baseline:$missing not in $baseline, running on the product"
  make_tests "$root" "$work/product.log" $missing
fi
for test in $tests; do
  log=$baseline/$test.log
  [ -f "$log" ] || log=$root/build/results/$test.log
  result=$(verdict "$log")
  echo "baseline $test: $result"
  [ "$result" = pass ] || { echo "error: $test does not pass on the product, see $log"; exit 1; }
done

# each test built once in the copy, and passing with no row selected
start=$(date +%s)
for test in $tests; do rm -f "$tree/build/results/$test.log"; done
[ -z "$tests" ] || make_tests "$tree" "$work/copy.log" $tests
for test in $tests; do
  result=$(verdict "$tree/build/results/$test.log")
  echo "switched copy, no row, $test: $result"
  [ "$result" = pass ] || { echo "error: see $tree/build/results/$test.log"; exit 1; }
done
echo "switched copy built and run in $(($(date +%s) - start)) s"

# the simulator arguments and the test and seed of a top-level run, as make test has them
make_value() {
  make --no-print-directory -s -C "$tree" --eval "mutant-value: ; @echo $1" mutant-value
}
sim_args=$(make_value '$(SIM_ARGS)')

# caught, survived, timeout, unparsed or no-log
row_result() {
  local log=$1 status=$2
  if [ ! -s "$log" ]; then
    echo no-log
  elif [ "$status" = 124 ] || [ "$status" = 137 ]; then
    echo timeout
  elif grep -q -E '^\s*TEST \S+ FAIL|Assertion failed' "$log"; then
    echo caught
  elif [ "$status" = 0 ] && grep -q -E '^\s*TEST \S+ PASS' "$log"; then
    echo survived
  else
    echo unparsed
  fi
}

run_row() {
  local id=$1 number=$2 test=$3 log=$work/rows/$1.log start status unit target vectors
  start=$(date +%s)
  rm -rf "$log" "$work/rows/$id.vectors"
  # a row is decided by its first failure, so its run stops there
  export SIM_PLUSARGS="+rpe_mutant=$number +stop_on_failure"
  set +e
  case $test in
    unit_*)
      unit=${test#unit_}
      if [ -f "$tree/dv/unit/$unit/Makefile" ]; then
        # a unit that can rerun reads the vectors of the copy's run with no row
        target=sim
        vectors=$work/rows/$id.vectors
        if grep -q '^rerun:' "$tree/dv/unit/$unit/Makefile"; then
          target=rerun
          vectors=$tree/build/unit/$unit/vectors
        fi
        timeout "$limit" make --no-print-directory -C "$tree/dv/unit/$unit" "$target" \
          BUILD="$tree/build/unit/$unit" VECTORS="$vectors" > "$log" 2>&1
      else
        (cd "$tree" && timeout "$limit" "build/unit/$unit/obj/Vtb_$unit" $sim_args $SIM_PLUSARGS) > "$log" 2>&1
      fi
      status=$?
      ;;
    small_*)
      (cd "$tree" && RPE_CONFIG=small TB_BUILD=$tree/build/small/top STIM_DIR=$tree/build/small/tests \
        timeout "$limit" sh dv/tb/run_top.sh "${test#small_}" "$(make_value '$(SIM_SEED)')" "mutant_$id") > "$log" 2>&1
      status=$?
      cat "$tree/build/small/top/logs/mutant_$id.log" >> "$log" 2> /dev/null
      ;;
    x4s_*)
      (cd "$tree" && RPE_CONFIG=small RPE_SEGMENTS=4 TB_BUILD=$tree/build/x4s/top STIM_DIR=$tree/build/x4s/tests \
        timeout "$limit" sh dv/tb/run_top.sh "${test#x4s_}" "$(make_value '$(SIM_SEED)')" "mutant_$id") > "$log" 2>&1
      status=$?
      cat "$tree/build/x4s/top/logs/mutant_$id.log" >> "$log" 2> /dev/null
      ;;
    *)
      read -r name seed <<< "$(make_value "\$(or \$(TEST_OF_$test),$test) \$(or \$(SEED_OF_$test),\$(SIM_SEED))")"
      (cd "$tree" && TB_BUILD=$tree/build/top STIM_DIR=$tree/build/tests \
        timeout "$limit" sh dv/tb/run_top.sh "$name" "$seed" "mutant_$id") > "$log" 2>&1
      status=$?
      cat "$tree/build/top/logs/mutant_$id.log" >> "$log" 2> /dev/null
      ;;
  esac
  set -e
  echo "EXIT $status" >> "$log"
  printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$(row_result "$log" "$status")" "$(($(date +%s) - start))" \
    > "$work/rows/$id.tsv"
}

export tree work limit sim_args
export -f make_value row_result run_row

# every row one run of a built testbench, top-level rows first
rm -f "$work"/rows/*.tsv
start=$(date +%s)
{
  awk -F'\t' '$3 !~ /^unit_/ { print $1, $2, $3 }' "$jobs_file"
  awk -F'\t' '$3 ~ /^unit_/ { print $1, $2, $3 }' "$jobs_file"
} | xargs -r -n 3 -P "$jobs" bash -c 'run_row "$@"' _
echo "rows run in $(($(date +%s) - start)) s"

# a row is proved when every configuration is, and differs when any differs
wait "$proof_pid"
echo "proofs run in $(($(date +%s) - proof_start)) s"

# a caught row must come out of the same check as differing, or no proof counts
if [ -n "$proofs" ]; then
  if grep -q -x "RESULT differs full [0-9]*" "$work/proofs/$control.full.log" 2> /dev/null; then
    echo "equivalence check of the caught row $control: differs, as it must"
  else
    echo "error: the equivalence check did not find the fault of the caught row $control, see $work/proofs/$control.full.log"
    exit 1
  fi
fi
for id in $proofs; do
  result=proved
  seconds=0
  for config in $configs; do
    line=$(grep -E '^RESULT ' "$work/proofs/$id.$config.log" 2> /dev/null | tail -1)
    read -r _ verdict _ took <<< "${line:-RESULT undecided $config 0}"
    seconds=$((seconds + took))
    if [ "$verdict" = differs ]; then
      result=differs
    elif [ "$verdict" != proved ] && [ "$result" = proved ]; then
      result=undecided
    fi
  done
  printf '%s\tequiv\t%s\t%s\n' "$id" "$result" "$seconds" > "$work/rows/$id.tsv"
done

results=$work/results.tsv
printf 'id\ttest\tresult\tseconds\n' > "$results"
{
  while IFS=$'\t' read -r id _ test _; do
    cat "$work/rows/$id.tsv" 2> /dev/null || printf '%s\t%s\tno-result\t0\n' "$id" "$test"
  done < "$jobs_file"
  for id in $proofs; do cat "$work/rows/$id.tsv"; done
} | sort -t m -k 2 -n >> "$results"
column -t -s $'\t' "$results"

# at most two survivors may be waived, each with a reason
waived=" "
if [ -f "$waivers" ]; then
  while read -r id reason; do
    case $id in '' | '#'*) continue ;; esac
    [ -n "$reason" ] || { echo "error: waiver of $id has no reason"; exit 1; }
    waived="$waived$id "
  done < "$waivers"
fi
[ "$(wc -w <<< "$waived")" -le 2 ] || { echo "error: more than two waived mutants in $waivers"; exit 1; }

caught=0
proved=0
waived_count=0
survived=0
while IFS=$'\t' read -r id test result _; do
  [ "$id" = id ] && continue
  if [ "$result" = caught ]; then
    caught=$((caught + 1))
  elif [ "$result" = proved ] && [ "$test" = equiv ]; then
    proved=$((proved + 1))
  elif [ "$test" = equiv ]; then
    echo "$id: $result, see $work/proofs/$id.*.log"
    survived=$((survived + 1))
  elif [ "$result" = survived ] && [[ "$waived" == *" $id "* ]]; then
    echo "waived $id"
    waived_count=$((waived_count + 1))
  else
    echo "$id: $result against $test, see $work/rows/$id.log"
    survived=$((survived + 1))
  fi
done < "$results"
echo "$caught caught, $proved proved, $waived_count waived, $survived survived"
[ "$survived" -eq 0 ]

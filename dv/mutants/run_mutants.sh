#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANTS_TABLE:-$root/dv/mutants/mutants.tsv}
waivers=${MUTANTS_WAIVERS:-$root/dv/mutants/waivers.txt}
work=${MUTANTS_WORK:-$root/build/mutants}
jobs=${MUTANTS_JOBS:-2}
default_test=${MUTANTS_DEFAULT_TEST:-random}
limit=${MUTANTS_TIMEOUT:-1800}
apply_only=0

usage() {
  echo "usage: $0 [--apply-only] [id ...]" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case $1 in
    --apply-only) apply_only=1; shift ;;
    -h | --help) usage ;;
    -*) usage ;;
    *) break ;;
  esac
done
selected=" $* "

for tool in rsync make verilator slang python3; do
  command -v "$tool" > /dev/null || { echo "error: $tool not found"; exit 1; }
done
test -f "$table" || { echo "error: $table missing, draw it with make draw-mutants"; exit 1; }
mkdir -p "$work"

# The baseline and every copy compile through one ccache, so that a mutant build
# compiles only the C++ files that its changed line reaches.
if command -v ccache > /dev/null; then
  export OBJCACHE=${OBJCACHE-ccache}
fi
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
build_jobs=${MUTANTS_VERILATOR_JOBS:-2}

# rows to run: id, file, line, old, new, test
rows=$work/rows.tsv
awk -F'\t' -v selected="$selected" '
  /^#/ || $1 == "id" || NF == 0 { next }
  NF < 5 { print "error: short row " NR > "/dev/stderr"; bad = 1; next }
  selected == "  " || index(selected, " " $1 " ") { print }
  END { exit bad }' "$table" > "$rows"
test -s "$rows" || { echo "error: no mutants selected from $table"; exit 1; }

# a blank test column falls back to a unit testbench that builds the file, else the default test
test_of() {
  local file=$1 test=$2 unit list
  if [ -n "$test" ]; then
    echo "$test"
    return
  fi
  unit=$(basename "$file" .sv)
  unit=${unit#rpe_}
  if [ -d "$root/dv/unit/$unit" ]; then
    echo "unit_$unit"
    return
  fi
  for list in "$root"/dv/unit/*/files.f; do
    if [ -f "$list" ] && grep -q -E "(^|/)$(basename "$file")\s*$" "$list"; then
      echo "unit_$(basename "$(dirname "$list")")"
      return
    fi
  done
  echo "$default_test"
}

copy_tree() {
  mkdir -p "$1"
  rsync -a --delete --exclude=/build --exclude=/.git "$root/" "$1/"
}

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

run_test() {
  local dir=$1 test=$2
  rm -f "$dir/build/results/$test.log"
  make -C "$dir" --no-print-directory UNIT_TIMEOUT="$limit" TOP_TIMEOUT="$limit" \
    VERILATOR_JOBS="$build_jobs" "build/results/$test.log" > "$dir/make_$test.log" 2>&1 || true
  verdict "$dir/build/results/$test.log"
}

# edit one line, found at its number or, when lines moved, as the only equal line
apply_mutant() {
  python3 - "$@" << 'EOF'
import pathlib
import sys

path, number, old, new = pathlib.Path(sys.argv[1]), int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = path.read_text().split("\n")
strip = [line.split("//", 1)[0].strip() for line in lines]
if number <= len(lines) and strip[number - 1] == old:
    index = number - 1
elif strip.count(old) == 1:
    index = strip.index(old)
else:
    sys.exit(3)
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
path.write_text("\n".join(lines))
print(index + 1)
EOF
}

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id start result where
  start=$(date +%s)
  copy_tree "$dir"
  # slang elaborates the whole changed design in about a second, where a Verilator lint takes over a minute
  if ! where=$(apply_mutant "$dir/$file" "$line" "$old" "$new"); then
    result=line-gone
  elif ! (cd "$dir" && slang --top rpe_top -f rtl/rpe.f -f rtl/rpe_checkers.f > "$dir/lint.log" 2>&1); then
    result=build-error
  elif [ "$apply_only" = 1 ]; then
    result=applied
  else
    result=$(run_test "$dir" "$test")
    case $result in
      pass) result=survived ;;
      fail) result=killed ;;
    esac
  fi
  diff -u "$root/$file" "$dir/$file" > "$dir/mutant.diff" || true
  if [ -z "${MUTANTS_KEEP:-}" ]; then
    rm -rf "$dir/build/top/obj" "$dir/build/unit" "$dir/build/tests"
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$test" "$result" "$(($(date +%s) - start))" "${where:-}" \
    | tee "$dir/result.tsv"
}

export root work limit apply_only build_jobs
export -f copy_tree verdict run_test apply_mutant run_mutant

# every row gets its test
jobs_file=$work/jobs.tsv
while IFS=$'\t' read -r id file line old new test; do
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$(test_of "$file" "${test:-}")"
done < "$rows" > "$jobs_file"

# top-level rows start first, because each builds the whole testbench
order_file=$work/order.tsv
awk -F'\t' '$6 !~ /^unit_/' "$jobs_file" > "$order_file"
awk -F'\t' '$6 ~ /^unit_/' "$jobs_file" >> "$order_file"

# each test must pass on the unchanged design before a failure can count as a kill
if [ "$apply_only" = 0 ]; then
  base=$work/base
  copy_tree "$base"
  tests=$(cut -f6 "$jobs_file" | sort -u)
  rm -rf "$base/build/results"
  make -C "$base" --no-print-directory -k -j "$jobs" UNIT_TIMEOUT="$limit" TOP_TIMEOUT="$limit" \
    VERILATOR_JOBS="$build_jobs" $(printf 'build/results/%s.log ' $tests) > "$base/make.log" 2>&1 || true
  for test in $tests; do
    result=$(verdict "$base/build/results/$test.log")
    echo "baseline $test: $result"
    if [ "$result" != pass ]; then
      echo "error: $test does not pass on the unchanged design, see $base/build/results/$test.log"
      exit 1
    fi
  done
fi

# mutants in parallel, one copy each
tr '\t\n' '\0\0' < "$order_file" | xargs -0 -n 6 -P "$jobs" bash -c 'run_mutant "$@"' _ > /dev/null

results=$work/results.tsv
printf 'id\ttest\tresult\tseconds\tline\n' > "$results"
while IFS=$'\t' read -r id _; do
  if [ -f "$work/$id/result.tsv" ]; then
    cat "$work/$id/result.tsv"
  else
    printf '%s\t-\tno-result\t0\t\n' "$id"
  fi
done < "$jobs_file" >> "$results"
column -t -s $'\t' "$results"

if [ "$apply_only" = 1 ]; then
  for diff in "$work"/m*/mutant.diff; do
    grep -h -E '^[-+][^-+]' "$diff" || true
  done
  ! grep -q -E $'\t(line-gone|build-error|no-result)\t' "$results"
  exit $?
fi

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
waived_count=0
survived=0
while IFS=$'\t' read -r id test result _; do
  [ "$id" = id ] && continue
  if [ "$result" = killed ]; then
    caught=$((caught + 1))
  elif [ "$result" = survived ] && [[ "$waived" == *" $id "* ]]; then
    echo "waived $id"
    waived_count=$((waived_count + 1))
  else
    case $result in
      line-gone | build-error) echo "$id: $result, remove the row from the table" ;;
      *) echo "$id: $result against $test" ;;
    esac
    survived=$((survived + 1))
  fi
done < "$results"
echo "$caught caught, $waived_count waived, $survived survived"
[ "$survived" -eq 0 ]

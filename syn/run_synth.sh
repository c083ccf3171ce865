#!/bin/bash
# Synthesize and time each unit given on the command line, then write the report
# over every unit given. With --report-only the units are not run again, and
# with --sta-only their netlists are timed again.
set -u

report_only=0
sta_only=0
if [ "${1:-}" = --report-only ]; then
  report_only=1
  shift
elif [ "${1:-}" = --sta-only ]; then
  sta_only=1
  shift
fi

root=$(cd "$(dirname "$0")/.." && pwd)

# another build (SYNTH_DEFINES, for example RPE_CONFIG_800G) gets its own folder, so that the
# figures of the default build are never overwritten
defines=${SYNTH_DEFINES:-}
folder=synth
for define in $defines; do
  case $define in
    [!A-Za-z_]* | *[!A-Za-z0-9_]*) echo "error: bad define $define"; exit 1 ;;
  esac
  folder=$folder-$define
done
build=${SYNTH_BUILD:-$root/build/$folder}
timeout_s=${SYNTH_TIMEOUT:-3600}
memory_kb=${SYNTH_MEMORY_KB:-8000000}
platform=$FLOW_HOME/platforms/asap7
lib_dir=$platform/lib/NLDM

for tool in yosys sta gzip; do
  command -v $tool > /dev/null || { echo "error: $tool not found"; exit 1; }
done

# slow corner, RVT, unpacked once for the tools that cannot read gzip
mkdir -p "$build/lib"
cell_libs=
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  source=$lib_dir/asap7sc7p5t_$group.lib
  target=$build/lib/asap7sc7p5t_$group.lib
  if [ -f "$source.gz" ]; then
    [ -f "$target" ] || gzip -dc "$source.gz" > "$target" || exit 1
  elif [ -f "$source" ]; then
    target=$source
  else
    echo "error: $source missing"; exit 1
  fi
  cell_libs="$cell_libs $target"
done
macro_libs=$lib_dir/fakeregfile_64x64.lib
test -f "$macro_libs" || { echo "error: $macro_libs missing"; exit 1; }

export SYNTH_CELL_LIBS=${cell_libs# }
export SYNTH_SEQ_LIB=$build/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
test -f "$SYNTH_SEQ_LIB" || SYNTH_SEQ_LIB=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
export SYNTH_MACRO_LIBS=$macro_libs
export SYNTH_PERIOD=2604
export SYNTH_FILE_LIST=$root/rtl/rpe.f
export SYNTH_NOSHARE=${SYNTH_NOSHARE:-}
export SYNTH_DEFINES=$defines
export TMPDIR=/tmp

status=0
for unit in "$@"; do
  [ $report_only = 1 ] && break
  out=$build/$unit
  if [ $sta_only = 0 ]; then
    rm -rf "$out"
    mkdir -p "$out"
  fi
  export SYNTH_UNIT=$unit SYNTH_OUT=$out
  export SYNTH_BLACKBOXES=
  if [ "$unit" = rpe_top ]; then
    export SYNTH_BLACKBOXES="${SYNTH_TOP_BLACKBOXES:-}"
  elif [ "$unit" = rpe_lane_tail ]; then
    export SYNTH_BLACKBOXES="${SYNTH_TAIL_BLACKBOXES:-}"
  fi
  start=$(date +%s)
  (
    cd "$root" || exit 1
    ulimit -v "$memory_kb"
    if [ $sta_only = 0 ]; then
      timeout "$timeout_s" yosys -q -l "$out/yosys.log" -c syn/synth.tcl > /dev/null 2>&1 || exit 1
    fi
    timeout "$timeout_s" sta -no_init -no_splash -exit syn/sta.tcl > "$out/sta.log" 2>&1 || exit 1
  )
  result=$?
  seconds=$(( $(date +%s) - start ))
  if [ $result -ne 0 ] || ! grep -q '^RESULT ' "$out/sta.log"; then
    echo "$unit FAILED after $seconds s, see $out" | tee "$out/summary.txt"
    grep -E '^ERROR|Error' "$out/yosys.log" "$out/sta.log" 2>/dev/null | head -5
    status=1
    continue
  fi
  cells=$(awk '$NF == "cells" { value = $1 } END { print value + 0 }' "$out/stat.txt")
  flops=$(awk '$NF ~ /^DFF/ { sum += $1 } END { print sum + 0 }' "$out/stat.txt")
  buffers=$(awk '$NF ~ /^BUF/ { sum += $1 } END { print sum + 0 }' "$out/stat.txt")
  macros=$(awk '$NF ~ /^fake/ { sum += $1 } END { print sum + 0 }' "$out/stat.txt")
  grep '^RESULT ' "$out/sta.log" | tail -1 \
    | sed "s/^RESULT /cells=$cells flops=$flops buffers=$buffers macros=$macros seconds=$seconds /" \
    > "$out/summary.txt"
  echo "$unit: $(cat "$out/summary.txt")"
done

# report, one line per unit and then each unit's worst path in full
field() { sed -n "s/.*\b$1=\([^ ]*\).*/\1/p" "$2"; }
report=$build/report.txt
{
  echo "ASAP7 RVT slow corner, clock 2604 ps, cells include buffers${defines:+, defines $defines}"
  echo
  printf '%-16s %9s %8s %8s %6s %9s %6s %9s  %s\n' unit cells buffers flops macros slack depth \
    internal "start -> end"
  for unit in "$@"; do
    summary=$build/$unit/summary.txt
    if ! grep -q 'slack=' "$summary" 2> /dev/null; then
      printf '%-16s FAILED\n' "$unit"
      status=1
      continue
    fi
    note=
    if [ "$unit" = rpe_top ] || { [ "$unit" = rpe_lane_tail ] && [ -n "${SYNTH_TAIL_BLACKBOXES:-}" ]; }; then
      note=" (units black boxed)"
    elif [ "$(field flops "$summary")" = 0 ]; then
      note=" (no registers, body pending)"
    fi
    # summaries written before the macro count was kept show a dash, so the columns stay aligned
    macros=$(field macros "$summary")
    printf '%-16s %9s %8s %8s %6s %9s %6s %9s  %s -> %s%s\n' "$unit" "$(field cells "$summary")" \
      "$(field buffers "$summary")" "$(field flops "$summary")" "${macros:--}" \
      "$(field slack "$summary")" "$(field depth "$summary")" "$(field internal "$summary")" \
      "$(field start "$summary")" "$(field end "$summary")" "$note"
  done
  echo
  for unit in "$@"; do
    grep -h '^NAMED ' "$build/$unit/named.txt" 2> /dev/null | sed "s/^NAMED /$unit /"
  done
  for unit in "$@"; do
    paths=$build/$unit/paths.txt
    [ -s "$paths" ] || continue
    echo
    echo "== $unit worst path"
    awk '/slack \(/ { print; exit } { print }' "$paths"
  done
} > "$report"
awk 'NR > 2 && /^$/ { exit } NR > 2' "$report"

# a unit that did not run, or a violated setup check, fails the target
violated=$(awk 'NR > 3 && /^$/ { exit } NR > 3 && $6 ~ /^-/ { print $1 }' "$report")
if [ -n "$violated" ]; then
  echo "setup not met:" $violated
  status=1
fi
exit $status

#!/bin/sh
set -e

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${TB_BUILD:-$root/build/tb}
stim_dir=${STIM_DIR:-$root/build/tests}
seed=${2:-1}
jobs=${VERILATOR_JOBS:-4}
defines=
case "${RPE_CONFIG:-full}" in
  full) ;;
  small) defines=+define+RPE_CONFIG_SMALL ;;
  *)
    echo "unknown RPE_CONFIG $RPE_CONFIG" >&2
    exit 2
    ;;
esac
case "${RPE_SEGMENTS:-2}" in
  2) ;;
  4) defines="$defines +define+RPE_CONFIG_800G" ;;
  *)
    echo "unknown RPE_SEGMENTS $RPE_SEGMENTS" >&2
    exit 2
    ;;
esac

rtl_list() {
  if [ -n "$RTL_F" ]; then
    cat "$RTL_F"
  elif [ -f "$root/rtl/rpe.f" ]; then
    for list in "$root/rtl/rpe.f" "$root/rtl/rpe_checkers.f"; do
      [ -f "$list" ] && sed -e '/^[[:space:]]*#/d' -e '/^[[:space:]]*$/d' -e "s|^rtl/|$root/rtl/|" "$list"
    done
  else
    echo "$root/rtl/rpe_pkg.sv"
    ls "$root"/rtl/*_if.sv
    ls "$root"/rtl/*.sv | grep -v -e '/rpe_pkg\.sv$' -e '_if\.sv$'
  fi
}

if [ "$1" = build ]; then
  mkdir -p "$build"
  rtl_list > "$build/rtl.f"
  sed -e "s|^dv/|$root/dv/|" "$root/dv/tb/tb.f" > "$build/tb.f"
  # Verilator and the compiler run as two steps, so that the 4 GB that
  # Verilator holds is freed before the compiler jobs start.
  verilator --cc --exe --main --timing -j "$jobs" --top-module tb_top $defines \
    --x-assign unique --x-initial unique --assert \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
    -Mdir "$build/obj" -o tb_top "$root/dv/tb/tb_build.vlt" \
    -f "$build/rtl.f" -f "$build/tb.f" > "$build/build.log" 2>&1 || {
    tail -40 "$build/build.log"
    exit 1
  }

  # The slow code (construction and settle) runs once per test, so it
  # is compiled without optimization. An -O level in CFLAGS would override
  # these make variables on every compiler line.
  make -C "$build/obj" -f Vtb_top.mk -j "$jobs" \
    OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> "$build/build.log" 2>&1 || {
    tail -40 "$build/build.log"
    exit 1
  }
  echo "built $build/obj/tb_top"
  exit 0
fi

if [ -z "$1" ]; then
  echo "usage: $0 build | $0 <test> [seed [log name]]" >&2
  exit 2
fi

test=$1
name=${3:-$test}
mkdir -p "$build/logs"
log="$build/logs/$name.log"
status=0
"$build/obj/tb_top" +test="$test" +stimdir="$stim_dir" +seed="$seed" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+quiet $SIM_PLUSARGS > "$log" 2>&1 || status=$?
last=$(tail -n 1 "$log")
echo "$last"
if [ "$status" -ne 0 ] || [ "$last" != "TEST $test PASS" ]; then
  exit 1
fi

#!/bin/sh
# usage: macro_rams.sh <verilator obj folder> <ram path under dut>...
set -e

obj=$1
shift
syms=$obj/Vtb_top__Syms.h
root_header=$obj/Vtb_top___024root.h
column='__DOT__g_column__BRA__[0-9]+__KET____DOT__u_macro__DOT__mem;'

mangle() {
  echo "$1" | sed -e 's/\./__DOT__/g' -e 's/\[/__BRA__/g' -e 's/\]/__KET__/g'
}

# class of a unit that tb_build.vlt keeps apart, empty when it is inlined
class_of() {
  awk -v member="TOP__tb_top__DOT__dut__DOT__$(mangle "$1");" '$2 == member { print $1; exit }' "$syms"
}

# macro rams declared in one header, each name once
rams_in() {
  { grep -o -E "[A-Za-z0-9_]+$column" "$1" || true; } |
    sed -E -e "s/$column\$//" -e 's/^__PVT__//' | sort -u
}

status=0

# a unit kept as its own class names its rams from the unit and not from the top, and its
# instances share one class, so the longest instance prefix with a class is looked up first
for ram in "$@"; do
  path=$ram
  rest=
  class=
  while [ -n "$path" ]; do
    class=$(class_of "$path")
    [ -n "$class" ] && break
    case "$path" in
      *.*)
        rest=${path##*.}${rest:+.$rest}
        path=${path%.*}
        ;;
      *)
        path=
        rest=$ram
        ;;
    esac
  done
  if [ -n "$class" ]; then
    header=$obj/$class.h
    name=$(mangle "$rest")
  else
    header=$root_header
    name=tb_top__DOT__dut__DOT__$(mangle "$ram")
  fi
  columns=$({ grep -o -E "(^|[^A-Za-z0-9_]|__PVT__)$name$column" "$header" || true; } | sort -u | wc -l)
  if [ "$columns" -gt 0 ]; then
    echo "macro-test: $ram, $columns macro columns"
  else
    echo "macro-test: $ram not built from macros"
    status=1
  fi
done

# every macro ram of the build, each class counted once per instance
found=0
for header in "$obj"/*.h; do
  rams=$(rams_in "$header" | wc -l)
  [ "$rams" -eq 0 ] && continue
  class=$(basename "$header" .h)
  if [ "$header" = "$root_header" ]; then
    instances=1
  else
    instances=$(awk -v class="$class" '$1 == class && $2 ~ /^TOP__/ { count++ } END { print count + 0 }' "$syms")
  fi
  found=$((found + rams * instances))
done
if [ "$found" -ne "$#" ]; then
  echo "macro-test: $found RAMs built from macros, $# expected"
  status=1
fi
exit $status

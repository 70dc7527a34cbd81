#!/bin/sh
# =============================================================================
# top_order.sh : objects of a verilated folder, longest compile first
# =============================================================================
# A grouped file is sized by the files it includes. Slow objects compile
# without optimization, so they count a third of their size.
cd "$1" || exit 1
for name in $(sed -n 's/^  \([A-Za-z0-9_]*\) \\$/\1/p' "$2_classes.mk"); do
  [ -f "$name.cpp" ] || continue
  parts=$(sed -n 's/^#include "\(.*\.cpp\)"$/\1/p' "$name.cpp")
  size=$(cat "$name.cpp" $parts | wc -c)
  case $name in *Slow*) size=$((size / 3)) ;; esac
  echo "$size $name.o"
done | sort -rn | cut -d' ' -f2

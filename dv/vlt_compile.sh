#!/bin/bash
# Compile a verilated bench: vlt_compile.sh folder top jobs design-level block-level bench-level
set -euo pipefail
folder=$1
top=$2
jobs=$3
design_opt=$4
block_opt=$5
bench_opt=$6
cd "$folder"

# The bench's processes, one coroutine per test, make up most of the C++ and
# run little, and the compiler needs many minutes for the longest at -O2.
# Files holding a coroutine of more than 1,000 lines are compiled at the
# bench's level, everything else at the design's. A precompiled header is
# only taken with the options it was made with, so such a file takes the
# header of the slow files when the bench's level is theirs. Parsing the
# header's text instead costs 20 s of CPU a file in the product bench.
slow_opt=-O0
long=$(awk '/^VlCoroutine .*\) \{$/ { start = FNR } /^}$/ && start { if (FNR - start > 1000) print FILENAME; start = 0 }' \
  V"${top}"_*.cpp | grep -v '__Slow\.cpp$' | sort -u || true)

# Each file costs the compiler about half a second of CPU before its code, for
# the precompiled header alone, and the product bench has some 550 of them.
# So the files of each level are compiled in groups of about 8 MB of C++, a
# file that includes them, and the long coroutines stay in files of their own.
group_bytes=8000000
classes=V"${top}"_classes.mk
lists='VM_CLASSES_FAST|VM_SUPPORT_FAST|VM_CLASSES_SLOW|VM_SUPPORT_SLOW'
members() {
  awk -v lists="^($1) [+]?=" '$0 ~ lists { on = 1; next } on && NF == 0 { on = 0 } on && $1 != "\\" { print $1 }' "$classes"
}
group() {
  local kind=$1 count=0 size=0 name file
  shift
  for file in "$@"; do
    if [ "$size" -eq 0 ]; then
      name=V${top}__group_${kind}_${count}
      : > "$name.cpp"
      echo "$name"
      count=$((count + 1))
    fi
    echo "#include \"$file.cpp\"" >> "$name.cpp"
    size=$((size + $(stat -c %s "$file.cpp")))
    [ "$size" -lt "$group_bytes" ] || size=0
  done
}
if grep -q "__group_" "$classes"; then
  echo "vlt_compile.sh: $classes is grouped already, verilate again" >&2
  exit 1
fi
fast_files=$(members 'VM_CLASSES_FAST|VM_SUPPORT_FAST' | grep -vxF -f <(printf '%s\n' $long | sed 's/\.cpp$//') || true)
slow_files=$(members 'VM_CLASSES_SLOW|VM_SUPPORT_SLOW')
fast_groups=$(group fast $fast_files)
slow_groups=$(group slow $slow_files)
awk -v lists="^(${lists}) [+]?=" '$0 ~ lists { on = 1; next } on && NF == 0 { on = 0 } !on' "$classes" > "$classes.new"
{
  echo "VM_CLASSES_FAST += $(echo $fast_groups $(printf '%s\n' $long | sed 's/\.cpp$//'))"
  echo "VM_CLASSES_SLOW += $(echo $slow_groups)"
} >> "$classes.new"
mv "$classes.new" "$classes"

{
  echo "include V${top}.mk"
  echo "OPT_FAST := ${design_opt}"
  echo "OPT_SLOW := ${slow_opt}"
  echo "OPT_GLOBAL := -O2"
  # Verilator's own run-time files are the same in every bench, so they go
  # through the compiler cache when one is given. The bench's files differ
  # from bench to bench and would only pay the cache's extra preprocessing.
  if [ -n "${VLT_OBJCACHE:-}" ]; then
    echo "\$(VK_GLOBAL_OBJS): OBJCACHE := ${VLT_OBJCACHE}"
  fi
  for file in $long; do
    echo "${file%.cpp}.o: OPT_FAST := ${bench_opt}"
    if [ "$bench_opt" = "$design_opt" ]; then
      continue
    elif [ "$bench_opt" = "$slow_opt" ]; then
      echo "${file%.cpp}.o: VK_PCH_I_FAST := \$(VK_PCH_I_SLOW)"
      echo "${file%.cpp}.o: \$(VK_PCH_H).slow.gch"
    else
      echo "${file%.cpp}.o: VK_PCH_I_FAST := -include V${top}__pch.h"
    fi
  done
  # hierarchy blocks and the bench's objects side by side, on one job server
  echo ".PHONY: vlt_all vlt_blocks vlt_objects"
  echo "vlt_all: vlt_blocks vlt_objects"
  echo "vlt_blocks:"
  echo "	\$(if \$(VM_HIER_LIBS),+\$(MAKE) -f V${top}.mk OPT_FAST=${block_opt} OPT_SLOW=-O0 OPT_GLOBAL=-O2 \$(VM_HIER_LIBS))"
  echo "vlt_objects: \$(VK_USER_OBJS) \$(VK_GLOBAL_OBJS) \$(VK_OBJS)"
} > V"${top}"_levels.mk

for file in $long; do
  echo "vlt_compile.sh: $file at ${bench_opt}"
done
# Under a make job server the compile jobs take its tokens instead of a count of their own.
parallel=(-j "$jobs")
case " ${MAKEFLAGS:-} " in
  *" --jobserver-auth="*) parallel=() ;;
esac
make -f V"${top}"_levels.mk "${parallel[@]}" vlt_all
make -f V"${top}"_levels.mk "$top"

#!/bin/sh
# Times every module that split.py wrote, SYN_STA_JOBS at a time, from the
# build folder, and gathers the reports in module order into timing.txt
set -eu

list=modules/modules.txt
[ -s "$list" ] || { echo "sta FAILED: $list missing" >&2; exit 1; }
rm -rf sta
mkdir sta

# shellcheck disable=SC2016
cut -d' ' -f1 "$list" | xargs -P "${SYN_STA_JOBS:-2}" -I{} sh -c '
  if ! SYN_MODULE=$1 /usr/bin/time -v -o sta/$1.time sta -no_init -no_splash -exit "$SYN_ROOT/syn/top/timing.tcl" >sta/$1.out 2>&1; then
    echo "sta FAILED: $1, see sta/$1.out" >&2
    exit 1
  fi' sta {}

for module in $(cut -d' ' -f1 "$list"); do
  cat "sta/$module.out"
done >timing.txt

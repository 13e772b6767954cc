#!/usr/bin/env bash
# Usage: tools/synth_slice.sh TOP OUT_DIR SDC LIB_DIR FILE_LIST...
# Expands the file lists, synthesizes TOP and fails when the clock is missed.
set -euo pipefail
top=$1
out_dir=$2
sdc=$3
lib_dir=$4
shift 4

expand() {
  local list=$1
  while read -r word rest; do
    case "$word" in
      ''|'//'*|'#'*) ;;
      -f) expand "$rest" ;;
      *) echo "$word" ;;
    esac
  done < "$list"
}

sources=()
for list in "$@"; do
  while read -r file; do sources+=("$file"); done < <(expand "$list")
done

mkdir -p "$out_dir"
gatesyn tools/synth_slice.tcl "$top" "$out_dir" "$sdc" "$lib_dir" "${sources[@]}" \
  > "$out_dir/$top.log" 2>&1 || { tail -n 40 "$out_dir/$top.log"; exit 1; }
grep -E "^SLICE|FLOW-040" "$out_dir/$top.log"

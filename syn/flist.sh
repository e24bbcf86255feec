#!/usr/bin/env bash
# Prints the source files of a .f file list (with nested -F lists) as absolute paths, one
# per line, in order: the file list the OpenROAD flow takes as VERILOG_FILES.
set -eu
expand() {
  local f=$1 dir
  dir=$(cd "$(dirname "$f")" && pwd)
  while read -r line; do
    line=${line%%#*}
    [ -z "${line// /}" ] && continue
    case $line in
      -F\ *) expand "$dir/${line#-F }" ;;
      *) echo "$dir/$line" ;;
    esac
  done <"$f"
}
expand "$1"

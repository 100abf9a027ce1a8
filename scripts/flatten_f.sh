#!/usr/bin/env bash
# Flatten nested file lists
set -euo pipefail

expand() {
  local list=$1
  while read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    line=${line%%//*}
    [ -z "${line// }" ] && continue
    case $line in
      -f\ *) expand "${line#-f }" ;;
      +incdir+*) ;;
      *) echo "$line" ;;
    esac
  done < "$list"
}

expand "$1"

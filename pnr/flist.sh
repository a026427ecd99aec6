#!/usr/bin/env bash
# =============================================================================
# flist.sh : source list of a file list, one absolute path a line
# =============================================================================
# usage: pnr/flist.sh rtl/arn_switch.f
set -euo pipefail

expand() {
  local list=$1
  local dir
  dir=$(cd "$(dirname "$list")" && pwd)
  while read -r first second _; do
    case $first in
      "" | "#"* | //*) ;;
      -F) expand "$dir/$second" ;;
      +incdir*) ;;
      *) echo "$dir/$first" ;;
    esac
  done < "$list"
}

expand "$1"

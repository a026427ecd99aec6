#!/usr/bin/env bash
# =============================================================================
# objcache.sh : compiler cache with stable precompiled header checksums
# =============================================================================
# usage: scripts/objcache.sh COMPILER ARGS...
# GCC writes different bytes each time it compiles the same precompiled
# header, and the compiler cache hashes those bytes into every object that
# includes it. A header compiled again, rather than taken from the cache,
# would then miss on every object of the model. After each header compile
# this writes HEADER.gch.sum from the flags and the preprocessed header, and
# the cache (CCACHE_PCH_EXTSUM) hashes that file instead of the header.
set -euo pipefail

ccache "$@"

# -----------------------------------------------------------------------------
# Checksum of a precompiled header
# -----------------------------------------------------------------------------
output=
header=0
args=()
while [ $# -gt 0 ]; do
  case $1 in
    -o)        output=$2; shift 2; continue ;;
    c++-header) header=1 ;;
    -MMD | -MD) shift; continue ;;
  esac
  args+=("$1")
  shift
done
[ "$header" = 1 ] && [ "${output%.gch}" != "$output" ] || exit 0

{
  printf '%s\n' "${args[@]}"
  "${args[@]}" -E -P -o -
} | sha256sum | cut -d' ' -f1 >"$output.sum.tmp"
mv "$output.sum.tmp" "$output.sum"

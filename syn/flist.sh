#!/usr/bin/env bash
# Expands a Verilator-style file list (.f) into absolute source paths, one a line, following
# nested "-f" lists. Paths in a list are relative to the repository root given as $1.
# Usage: syn/flist.sh <repository root> <list.f>
set -euo pipefail
root=$1
expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    case "$line" in
      "") ;;
      -f\ *) expand "$root/${line#-f }" ;;
      -*) echo "flist.sh: unsupported option in $1: $line" >&2; exit 1 ;;
      *) echo "$root/$line" ;;
    esac
  done <"$1"
}
expand "$2"

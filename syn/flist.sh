#!/usr/bin/env bash
# Expands a Verilator-style file list (with nested -f) into one absolute path per line.
set -euo pipefail
expand() {
  local line
  while read -r line; do
    [[ -z $line || $line == \#* || $line == //* ]] && continue
    if [[ $line == -f\ * ]]; then
      expand < "${line#-f }"
    else
      realpath "$line"
    fi
  done
}
expand < "$1"

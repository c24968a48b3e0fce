#!/usr/bin/env bash
# Prints the source files of a .f list, following nested -f lists.
set -euo pipefail

expand() {
  if [[ ! -f "$1" ]]; then
    echo "expand_filelist.sh: missing file list $1" >&2
    exit 1
  fi
  while read -r first second || [[ -n "$first" ]]; do
    case "$first" in
      ""|"#"*|"//"*) ;;
      -f) expand "$second" ;;
      *) echo "$first" ;;
    esac
  done < "$1"
}

expand "$1"

#!/usr/bin/env bash
# Print the sources named by a file list, with nested -f lists expanded.
set -euo pipefail

expand() {
  local word rest
  while read -r word rest || [ -n "$word" ]; do
    case "$word" in
      '' | //*) ;;
      -f) expand "$rest" ;;
      -* | +*)
        echo "flist.sh: option $word in $1 is not handled" >&2
        exit 1
        ;;
      *) echo "$ROOT/$word" ;;
    esac
  done <"$1"
}

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"
expand "$1"

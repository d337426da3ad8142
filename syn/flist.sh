#!/usr/bin/env bash
# Expands a file list into absolute source paths or "-D NAME" defines.
# usage, from the repository root: syn/flist.sh files|defines LIST.f
set -euo pipefail

mode=$1
root=$(pwd)

expand() {
  local list=$1 word
  [[ -f $list ]] || { echo "error: file list $list missing" >&2; exit 1; }
  while read -r word rest || [[ -n $word ]]; do
    case $word in
      '' | '//'*) ;;
      -f) expand "$rest" ;;
      +define+*)
        local defines=${word#+define+}
        if [[ $mode == defines ]]; then
          for define in ${defines//+/ }; do
            echo "-D $define"
          done
        fi
        ;;
      +* | -*) echo "error: $list: option $word not handled" >&2; exit 1 ;;
      *)
        [[ -f $word ]] || { echo "error: $word (from $list) missing" >&2; exit 1; }
        if [[ $mode == files ]]; then
          echo "$root/$word"
        fi
        ;;
    esac
  done < "$list"
}

expand "$2"

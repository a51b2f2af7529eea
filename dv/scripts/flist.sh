#!/usr/bin/env bash
# Print the sources and include folders of file lists, one a line, with nested lists expanded.
# Paths in a list count from the current folder (-f), or from the list's own folder (-F).
set -eu
expand() {
  local list=$1 base=$2 want= word
  [ -f "$list" ] || { echo "flist.sh: no file list $list" >&2; exit 1; }
  for word in $(sed -e 's,//.*,,' -e 's,#.*,,' "$list"); do
    case $want in
      f) want= ; expand "$(place "$base" "$word")" ""; continue ;;
      F) want= ; word=$(place "$base" "$word"); expand "$word" "$(dirname "$word")"; continue ;;
      I) want= ; echo "+incdir+$(place "$base" "$word")"; continue ;;
    esac
    case $word in
      -f) want=f ;;
      -F) want=F ;;
      -I) want=I ;;
      -I*) echo "+incdir+$(place "$base" "${word#-I}")" ;;
      +incdir+*) echo "+incdir+$(place "$base" "${word#+incdir+}")" ;;
      -* | +*) echo "$word" ;;
      *) place "$base" "$word" ;;
    esac
  done
}
place() {
  case $2 in
    /*) echo "$2" ;;
    *) echo "${1:+$1/}$2" ;;
  esac
}
for list in "$@"; do expand "$list" ""; done

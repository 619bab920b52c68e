#!/bin/sh
# expand a file list into source paths, following nested -f lists
expand() {
  while read -r word rest; do
    case "$word" in
      -f) expand "$(echo "$rest" | sed "s|\${HWK_ROOT}|$HWK_ROOT|")" ;;
      +incdir+* | "" | //* | \#*) ;;
      *) echo "$word" | sed "s|\${HWK_ROOT}|$HWK_ROOT|" ;;
    esac
  done < "$1"
}

expand "$1"

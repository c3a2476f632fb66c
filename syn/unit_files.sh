#!/usr/bin/env bash
# prints the sources a module depends on: the packages, its own file and the files of every module below it
set -euo pipefail

top=$1
list=${2:-rtl/kc_alpm.f}

declare -A file_of
while read -r file; do
  for module in $(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$file"); do
    file_of[$module]=$file
  done
done < "$list"

grep '_pkg\.sv$' "$list"

declare -A seen
queue=("$top")
while ((${#queue[@]} > 0)); do
  module=${queue[0]}
  queue=("${queue[@]:1}")
  if [[ -n ${seen[$module]:-} || -z ${file_of[$module]:-} ]]; then
    continue
  fi
  seen[$module]=1
  echo "${file_of[$module]}"
  for child in $(sed -n 's/^[[:space:]]*\(kc_[A-Za-z0-9_]\+\)[[:space:]]*\(#[[:space:]]*(\|u_[A-Za-z0-9_]*[[:space:]]*(\).*/\1/p' \
    "${file_of[$module]}"); do
    queue+=("$child")
  done
done

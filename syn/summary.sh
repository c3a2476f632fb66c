#!/usr/bin/env bash
set -euo pipefail

stat=$1
shift

awk '
  /[Cc]hip area/ {
    area = $NF
  }
  {
    name = ""
    count = ""
    for (i = 1; i <= NF; i++) {
      if ($i ~ /_ASAP7_75t_[RLS]L?$/ || $i ~ /^fake(ram|regfile)/) {
        name = $i
      } else if (count == "" && $i ~ /^[0-9]+$/) {
        count = $i
      }
    }
    if (name == "" || count == "" || seen[name]++) {
      next
    }
    cells += count
    if (name ~ /^fake/) {
      macros += count
    } else if (name ~ /DFF|DHL|DLL|SDF/) {
      flops += count
    }
  }
  END {
    printf "cells %d, flops %d, macros %d, area %s um2\n", cells, flops, macros, area
  }
' "$stat"

for report in "$@"; do
  grep -h -E "^failing endpoints|^worst slack|^tns" "$report" | paste -sd ' ' -
  awk '
    /^worst paths in full/ { section = "worst" }
    /^worst register to register path/ { section = "register to register" }
    section != "" && /^Startpoint:/ && !(section in start) { start[section] = $2 }
    section != "" && /^Endpoint:/ && !(section in end) { end[section] = $2 }
    section != "" && /slack \(/ && !(section in slack) { slack[section] = $1 }
    END {
      if ("worst" in start) {
        print "worst path: " start["worst"] " -> " end["worst"] ", slack " slack["worst"]
      }
      if ("register to register" in start) {
        print "worst register to register path: " start["register to register"] " -> " \
          end["register to register"] ", slack " slack["register to register"]
      }
    }
  ' "$report"
done

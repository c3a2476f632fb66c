#!/usr/bin/env bash
set -euo pipefail

# the first argument can name several stat reports, of a top and the separate netlists of its children
stats=$1
shift

# shellcheck disable=SC2086
awk '
  function add_file() {
    area += file_area
    cells += file_cells
    flops += file_flops
    macros += file_macros
  }
  FNR == 1 {
    add_file()
    file_area = 0
    file_cells = 0
    file_flops = 0
    file_macros = 0
    delete seen
  }

  # a netlist kept in hierarchy is counted from its totals, which include the submodules
  /=== design hierarchy ===/ {
    file_cells = 0
    file_flops = 0
    file_macros = 0
    delete seen
  }
  /[Cc]hip area/ {
    file_area = $NF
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
    file_cells += count
    if (name ~ /^fake/) {
      file_macros += count
    } else if (name ~ /DFF|DHL|DLL|SDF/) {
      file_flops += count
    }
  }
  END {
    add_file()
    printf "cells %d, flops %d, macros %d, area %.0f um2\n", cells, flops, macros, area
  }
' $stats

for report in "$@"; do
  grep -h -E "^failing endpoints|^worst slack|^tns" "$report" | paste -sd ' ' -
  awk '
    /^worst paths in full/ { section = "worst" }
    /^worst register to register path/ { section = "register to register" }
    section != "" && /^Startpoint:/ && !(section in start) { start[section] = $2 }
    section != "" && /^Endpoint:/ && !(section in end) { end[section] = $2 }
    section != "" && /data arrival time/ && !(section in arrival) { arrival[section] = $1 }

    # cells on the path, the launching flop included
    section != "" && !(section in arrival) && /\/[A-Z0-9]+ \([A-Za-z0-9_]+\)$/ { depth[section]++ }

    section != "" && /slack \(/ && !(section in slack) { slack[section] = $1 }
    END {
      if ("worst" in start) {
        print "worst path: " start["worst"] " -> " end["worst"] ", " depth["worst"] + 0 " cells, arrival " \
          arrival["worst"] ", slack " slack["worst"]
      }
      if ("register to register" in start) {
        print "worst register to register path: " start["register to register"] " -> " \
          end["register to register"] ", " depth["register to register"] + 0 " cells, arrival " \
          arrival["register to register"] ", slack " slack["register to register"]
      }
    }
  ' "$report"
done

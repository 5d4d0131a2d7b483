#!/bin/sh
# usage: check_reports.sh REPORT_FOLDER
# Prints the sign-off figures of one routed unit and fails when a figure is
# missing, a line is not understood or a target is missed.
folder=$1
report=$folder/signoff.rpt
test -f "$report" || { echo "missing report $report"; exit 1; }

awk -v clock_period=3000 '
  # reads a report of entry lines, each followed by detail lines, into found
  # and returns the number of entries
  function read_report(file, entry, detail, found,    count, status, line) {
    count = 0
    status = (getline line < file)
    if (status < 0) { print "missing report " file; exit 1 }
    while (status > 0) {
      if (line ~ entry) found[++count] = line
      else if (line !~ detail && line != "") { print "unparsed line in " file ": " line; bad = 1 }
      status = (getline line < file)
    }
    return count
  }

  /^design [A-Za-z0-9_]+$/ { design = $2; next }
  /^die [0-9.]+ [0-9.]+$/ { die = $2 " x " $3; next }
  /^cells [0-9]+$/ { cells = $2; next }
  /^macros [0-9]+$/ { macros = $2; next }
  /^nets [0-9]+$/ { nets = $2; next }
  /^routed nets [0-9]+$/ { routed = $3; next }
  /^wiring faults [0-9]+$/ { wiring = $3; next }
  /^drc report [^ ]+$/ { drc_file = $3; next }
  /^(setup|hold) [A-Z]+ wns -?[0-9.]+ tns -?[0-9.]+$/ { wns[$1 " " $2] = $4; tns[$1 " " $2] = $6; next }
  /^clock [^ ]+ period [0-9.]+$/ { period[$2] = $4; clocks++; next }
  /^constraint check (clean|gaps)$/ { constraint_check = $3; next }
  /^constraint report [^ ]+$/ { constraint_file = $3; next }
  { print "unparsed line: " $0; bad = 1 }

  END {
    if (design == "") { print "missing section: design"; bad = 1 }
    if (die == "") { print "missing section: die"; bad = 1 }
    if (cells == "") { print "missing section: cells"; bad = 1 }
    if (macros == "") { print "missing section: macros"; bad = 1 }
    if (nets == "") { print "missing section: nets"; bad = 1 }
    if (routed == "") { print "missing section: routed nets"; bad = 1 }
    if (wiring == "") { print "missing section: wiring faults"; bad = 1 }
    if (drc_file == "") { print "missing section: drc report"; bad = 1 }
    if (clocks == 0) { print "missing section: clock"; bad = 1 }
    if (constraint_check == "") { print "missing section: constraint check"; bad = 1 }
    if (constraint_file == "") { print "missing section: constraint report"; bad = 1 }
    if (bad) exit 1

    # the router writes one "violation type" line for each violation, and the
    # constraint check one "Warning: There ..." line for each kind of gap
    drc = read_report(drc_file, "^violation type:", "^[ \t]", violations)
    gaps = read_report(constraint_file, "^Warning: There (is|are) [0-9]+ ", "^  [^ ]", gap)

    printf "unit %s\n", design
    printf "die %s um\n", die
    printf "cells %d\nmacros %d\nrouted nets %d of %d\nwiring faults %d\ndrc violations %d\n", \
      cells, macros, routed, nets, wiring, drc
    if (routed != nets) { print "FAIL: " nets - routed " nets unrouted"; bad = 1 }
    if (wiring != 0) { print "FAIL: open or dangling wires"; bad = 1 }
    if (drc != 0) { print "FAIL: router DRC violations"; bad = 1 }
    for (name in period) {
      printf "clock %s period %s ps\n", name, period[name]
      if (period[name] != clock_period) { print "FAIL: clock " name " period is not " clock_period " ps"; bad = 1 }
    }
    printf "constraint gaps %d\n", gaps
    for (entry = 1; entry <= gaps; entry++) print gap[entry]
    if (constraint_check != "clean" || gaps != 0) { print "FAIL: gaps in the constraints"; bad = 1 }
    split("setup WC,hold WC,setup BC,hold BC", kinds, ",")
    for (kind = 1; kind <= 4; kind++) {
      name = kinds[kind]
      if (!(name in wns)) { print "missing section: " name; bad = 1; continue }
      printf "%s wns %s ps tns %s ps\n", name, wns[name], tns[name]
      # A slack that rounds to -0.0 is still negative, and one of 1e30 or
      # more is the sign of the tool that no path is timed.
      if (wns[name] ~ /^-/) { print "FAIL: negative " name " slack"; bad = 1 }
      if (wns[name] + 0 >= 1e30) { print "FAIL: no timed path for " name; bad = 1 }
    }
    exit bad
  }
' "$report"

#!/bin/sh
# usage: check_reports.sh REPORT_FOLDER
# Prints the sign-off figures of one routed unit and fails when a figure is
# missing, a line is not understood or a target is missed.
folder=$1
report=$folder/signoff.rpt
test -f "$report" || { echo "missing report $report"; exit 1; }

awk '
  /^design [A-Za-z0-9_]+$/ { design = $2; next }
  /^die [0-9.]+ [0-9.]+$/ { die = $2 " x " $3; next }
  /^cells [0-9]+$/ { cells = $2; next }
  /^macros [0-9]+$/ { macros = $2; next }
  /^nets [0-9]+$/ { nets = $2; next }
  /^routed nets [0-9]+$/ { routed = $3; next }
  /^drc report [^ ]+$/ { drc_file = $3; next }
  /^(setup|hold) [A-Z]+ wns -?[0-9.]+ tns -?[0-9.]+$/ { wns[$1 " " $2] = $4; tns[$1 " " $2] = $6; next }
  { print "unparsed line: " $0; bad = 1 }

  END {
    if (design == "") { print "missing section: design"; bad = 1 }
    if (die == "") { print "missing section: die"; bad = 1 }
    if (cells == "") { print "missing section: cells"; bad = 1 }
    if (macros == "") { print "missing section: macros"; bad = 1 }
    if (nets == "") { print "missing section: nets"; bad = 1 }
    if (routed == "") { print "missing section: routed nets"; bad = 1 }
    if (drc_file == "") { print "missing section: drc report"; bad = 1 }
    if (bad) exit 1

    # the router writes one "violation type" line for each violation
    drc = 0
    status = (getline line < drc_file)
    if (status < 0) { print "missing report " drc_file; exit 1 }
    while (status > 0) {
      if (line ~ /^violation type:/) drc++
      else if (line !~ /^[ \t]/ && line != "") { print "unparsed line in " drc_file ": " line; bad = 1 }
      status = (getline line < drc_file)
    }

    printf "unit %s\n", design
    printf "die %s um\n", die
    printf "cells %d\nmacros %d\nrouted nets %d of %d\ndrc violations %d\n", cells, macros, routed, nets, drc
    if (routed != nets) { print "FAIL: " nets - routed " nets unrouted"; bad = 1 }
    if (drc != 0) { print "FAIL: router DRC violations"; bad = 1 }
    split("setup WC,hold WC,setup BC,hold BC", kinds, ",")
    for (kind = 1; kind <= 4; kind++) {
      name = kinds[kind]
      if (!(name in wns)) { print "missing section: " name; bad = 1; continue }
      printf "%s wns %s ps tns %s ps\n", name, wns[name], tns[name]
      if (wns[name] < 0) { print "FAIL: negative " name " slack"; bad = 1 }
    }
    exit bad
  }
' "$report"

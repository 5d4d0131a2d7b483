# faults of the routed metal (opens, dead ends, rings and joints) by the
# router's own check, for the layout's sign-off report
proc wiring_faults {} {
  return [check_wiring]
}

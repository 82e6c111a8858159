# LAYOUT CHECK FIGURES
# The stock report gives the worst path over all corners, so each corner's setup
# and hold checks are reported on their own, with the routing state of every
# signal net.
set check_report $::env(REPORTS_DIR)/6_layout_check.rpt
file delete $check_report

proc append_line {file line} {
  set channel [open $file a]
  puts $channel $line
  close $channel
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    append_line $check_report "corner $corner $check"
    report_checks -path_delay $delay -corner $corner -format end >> $check_report
  }
}

# A net with two or more pins and no wire counts as unrouted
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
append_line $check_report "signal nets $signal_nets"
append_line $check_report "unrouted nets $unrouted_nets"
append_line $check_report "connected [design_is_routed]"

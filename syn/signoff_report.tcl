# run by the flow after its final report, with the extracted parasitics loaded; the flow sources it
# inside a procedure, so the report name is kept in a global
set ::signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $::signoff_file w]
close $report

proc signoff_puts {text} {
  set report [open $::signoff_file a]
  puts $report $text
  close $report
}

# slack per corner
foreach corner $::env(CORNERS) {
  signoff_puts "corner $corner setup"
  report_checks -path_delay max -scenes $corner -format slack_only >> $::signoff_file
  signoff_puts "corner $corner hold"
  report_checks -path_delay min -scenes $corner -format slack_only >> $::signoff_file
}

# worst paths per corner
foreach corner $::env(CORNERS) {
  signoff_puts "paths $corner setup"
  report_checks -path_delay max -scenes $corner -group_path_count 10 -format end >> $::signoff_file
  signoff_puts "paths $corner hold"
  report_checks -path_delay min -scenes $corner -group_path_count 10 -format end >> $::signoff_file
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [lsearch -exact {SIGNAL CLOCK RESET} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    signoff_puts "unrouted [$net getName]"
  }
}
signoff_puts "unrouted nets $unrouted"

# cells without fill, tap and other physical-only masters
set physical [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
signoff_puts "cells $cells"
signoff_puts "macros $macros"

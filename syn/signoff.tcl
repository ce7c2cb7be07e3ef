# ============================================================================
# signoff.tcl : sign-off figures of a routed unit
# ============================================================================

# Runs after the final report, on the extracted parasitics. Every section is
# written even when it is empty, so the report check can tell a missing
# figure from a clean one. The flow sources this file inside a procedure,
# so its variables are local.
set signoff_file [file join $::env(REPORTS_DIR) signoff.rpt]
set signoff_channel [open $signoff_file w]
close $signoff_channel

proc signoff_puts {path text} {
  set channel [open $path a]
  puts $channel $text
  close $channel
}

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
foreach {check delay} {setup max hold min} {
  foreach corner $::env(CORNERS) {
    signoff_puts $signoff_file "==== section $check $corner"
    report_checks -path_delay $delay -corner $corner -format slack_only >> $signoff_file
  }
}

# ----------------------------------------------------------------------------
# Area and cells
# ----------------------------------------------------------------------------
signoff_puts $signoff_file "==== section area"
report_design_area >> $signoff_file

set signoff_block [ord::get_db_block]
set signoff_cells 0
set signoff_physical 0
foreach inst [$signoff_block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] ni {CORE CORE_TIEHIGH CORE_TIELOW BLOCK}} {
    incr signoff_physical
  } else {
    incr signoff_cells
  }
}
signoff_puts $signoff_file "==== section cells"
signoff_puts $signoff_file "cells $signoff_cells"
signoff_puts $signoff_file "physical $signoff_physical"

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted. The first
# twenty are named.
signoff_puts $signoff_file "==== section nets"
set signoff_nets 0
set signoff_unrouted 0
foreach net [$signoff_block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signoff_nets
  if {[$net getWire] eq "NULL"} {
    incr signoff_unrouted
    if {$signoff_unrouted <= 20} {
      signoff_puts $signoff_file "unrouted net [$net getName]"
    }
  }
}
signoff_puts $signoff_file "nets $signoff_nets"
signoff_puts $signoff_file "unrouted $signoff_unrouted"
signoff_puts $signoff_file "==== section end"

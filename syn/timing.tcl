# Pre-placement size and slow-corner timing of one synthesized top
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset port drives every control flop through one unbuffered net until
# placement, so we leave it out of this report only. The SDC keeps it timed.
set_false_path -from [get_ports rst_n]

set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  incr cells
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}

set report [open $::env(REPORTS_DIR)/abt_synth.rpt w]
puts $report "top $::env(DESIGN_NAME)"
puts $report "corner $::env(CORNER)"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area [sta::format_area [rsz::design_area] 1]"
puts $report "worst_slack [sta::format_time [sta::worst_slack_cmd max] 1]"
close $report

report_checks -path_delay max -group_path_count 1 -format full \
  > $::env(REPORTS_DIR)/abt_worst_path.rpt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -format end > $::env(REPORTS_DIR)/abt_endpoints.rpt
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -format full > $::env(REPORTS_DIR)/abt_paths.rpt

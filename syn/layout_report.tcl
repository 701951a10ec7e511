source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# The flow extracts one process corner, and its final report gives the
# worst slack over both corners together, so each corner is read back here.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} { error "no extracted parasitics $spef" }
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $spef
}

# PARASITICS
# read_spef is silent on a file cut short, so every driver of a net with two
# or more pins must be annotated. The listing also names pins on no net,
# which are skipped.
set listing $::env(REPORTS_DIR)/layout_unannotated.rpt
report_parasitic_annotation -report_unannotated > $listing
set block [ord::get_db_block]
set unannotated 0
set file [open $listing]
foreach line [split [read $file] "\n"] {
  set name [string trim $line]
  if {$name eq "" || [string match "Found *" $name]} continue
  set term [$block findITerm $name]
  if {$term eq "NULL"} { set term [$block findBTerm $name] }
  if {$term eq "NULL"} { incr unannotated; continue }
  set net [$term getNet]
  if {$net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] >= 2} { incr unannotated }
}
close $file

# CONSTRAINTS
# An unclocked register or an endpoint without a constraint would drop its
# paths from the slack below without a warning.
set timing_clean [check_setup -verbose]
check_setup -verbose > $::env(REPORTS_DIR)/layout_check_setup.rpt

# AREA
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST}} continue
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr nets
  if {[$net getWire] eq "NULL"} { incr unrouted }
}

# WORST SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [lindex [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack] 0]
    if {$worst eq ""} { error "no constrained $check path at $corner" }
    set slack($corner,$check) [expr {[$worst slack] * 1e9}]
    set ends($corner,$check) "[get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]"
  }
  report_checks -path_delay max -corner $corner -group_path_count 5 -fields {fanout cap slew} \
    > $::env(REPORTS_DIR)/layout_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 -fields {fanout cap slew} \
    > $::env(REPORTS_DIR)/layout_hold_$corner.rpt
}

puts "LAYOUT cells $cells"
puts "LAYOUT macros $macros"
puts [format "LAYOUT area %.1f %.1f %.1f" [expr {$cell_area + $macro_area}] $cell_area $core_area]
puts [format "LAYOUT utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts "LAYOUT nets $nets"
puts "LAYOUT unrouted $unrouted"
puts "LAYOUT unannotated $unannotated"
puts "LAYOUT timing_checks_clean $timing_clean"
foreach corner $::env(CORNERS) {
  foreach check {setup hold} {
    puts [format "LAYOUT %s %s %.3f %s" $check $corner $slack($corner,$check) $ends($corner,$check)]
  }
}

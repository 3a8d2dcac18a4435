# Sign-off timing of a finished layout at each corner

source $::env(SCRIPTS_DIR)/load.tcl

# Time with the repository's constraints, so that a layout made before a change of the
# constraints alone can be signed off again
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/coa_signoff.sdc
load_design 6_final.odb coa_signoff.sdc
set_propagated_clock [all_clocks]

# Use the extracted parasitics of the routed layout
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
    error "corners: $spef is missing"
}
read_spef $spef

# Report setup and hold worst slack and total negative slack per corner, in ps
set report [open $::env(REPORTS_DIR)/coa_corners.rpt w]
foreach corner $::env(CORNERS) {
    set scene [sta::find_scene $corner]
    foreach {check min_max} {setup max hold min} {
        set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
        set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
        puts $report [format "corner %s %s wns %.2f tns %.2f" $corner $check $worst $total]
    }
}

# Count signal nets with more than one pin and no routed wire
set signal 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    incr signal
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $report [format "nets signal %d unrouted %d" $signal $unrouted]
close $report
puts "corners: written $::env(REPORTS_DIR)/coa_corners.rpt"

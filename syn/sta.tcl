# Coari-TOE static timing at the slow corner

set top $::env(TOP)
fconfigure stdout -buffering line
set out $::env(OUT)

# Read the platform views
foreach lef $::env(LEFS) {
    read_lef $lef
}
foreach lib [concat $::env(CELL_LIBS) $::env(MACRO_LIBS)] {
    read_liberty $lib
}

# Read the netlist, or for a joined top the buffered netlists of its units and the wiring
set units {}
if {[info exists ::env(UNIT_NETLISTS)]} {
    set units $::env(UNIT_NETLISTS)
}
foreach netlist [concat $units [list $out/netlist.v]] {
    puts "timing: $top, reading $netlist"
    read_verilog $netlist
}
link_design $top

# Take the clock and port constraints of the layout
read_sdc $::env(SDC)
puts "timing: $top, clock period [get_property [get_clocks clk] period] ps"

# Count standard cells, flops and macros
proc count_cells {} {
    set count [dict create cells 0 flops 0 macros 0]
    foreach inst [[ord::get_db_block] getInsts] {
        set master [$inst getMaster]
        if {[$master isBlock]} {
            dict incr count macros
        } else {
            dict incr count cells
            if {[regexp {^(ASYNC_)?DFF} [$master getName]]} {
                dict incr count flops
            }
        }
    }
    return $count
}

set synthesized [count_cells]
puts "timing: $top, [dict get $synthesized cells] cells, unbuffered worst slack [format %.1f [sta::worst_slack -max]] ps"

# Repair fanout, slew and capacitance before placement, except in a joined top, whose units come
# buffered. The synthesis buffers are kept, because rebuilding every tree made the timing step of
# the session table run past 15 minutes.
if {[llength $units] == 0} {
    puts "timing: $top, buffering fanout, slew and capacitance"
    set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
    buffer_ports -inputs -outputs
    repair_design -pre_placement
    write_verilog $out/buffered.v
}
set buffered [count_cells]
set slack [sta::worst_slack -max]
puts "timing: $top, [dict get $buffered cells] cells, buffered worst slack [format %.1f $slack] ps"

# Keep the worst paths and the design rule violations
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $out/paths.txt
set worst_path [find_timing_paths -path_delay max -group_path_count 1]

set endpoint [get_full_name [get_property $worst_path endpoint]]
set startpoint [get_full_name [get_property $worst_path startpoint]]

# Time the synchronous reset on its own, through the buffer tree that repair built. A new path
# search frees the paths of the last one, so the worst path is read out first.
set reset_path [find_timing_paths -from [get_ports rst] -path_delay max -group_path_count 1]
if {[llength $reset_path] == 0} {
    error "timing: $top, no path from rst was timed"
}
set reset_slack [get_property $reset_path slack]
set reset_endpoint [get_full_name [get_property $reset_path endpoint]]
report_checks -from [get_ports rst] -path_delay max -fields {fanout cap slew} -digits 1 > $out/reset_path.txt
puts "timing: $top, reset worst slack [format %.1f $reset_slack] ps at $reset_endpoint"

# Write the unit report
set report [open $out/report.txt w]
puts $report "unit $top"
puts $report "cells [dict get $synthesized cells]"
puts $report "buffered_cells [dict get $buffered cells]"
puts $report "flops [dict get $buffered flops]"
puts $report "macros [dict get $buffered macros]"
puts $report "period [get_property [get_clocks clk] period]"
puts $report "slack [format %.1f $slack]"
puts $report "tns [format %.1f [sta::total_negative_slack -max]]"
puts $report "reset_slack [format %.1f $reset_slack]"
puts $report "reset_endpoint $reset_endpoint"
puts $report "startpoint $startpoint"
puts $report "endpoint $endpoint"
close $report
puts "timing: $top, report written to $out/report.txt"

# Structural checks after elaboration

# Take the top from the first argument, the engine by default
set top coa_toe
if {$argc > 0} {
    set top [lindex $argv 0]
}

yosys hierarchy -check -top $top
yosys proc
yosys opt_expr
yosys opt_clean

# Fail on any latch
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Fail on undriven nets, multiple drivers and combinational loops
yosys check -assert -noinit
puts "elab: no latch, no loop, no undriven or multiply driven net"

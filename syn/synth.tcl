# Coari-TOE synthesis script

yosys -import

set top $::env(TOP)
set out $::env(OUT)
set cell_libs $::env(CELL_LIBS)
set macro_libs $::env(MACRO_LIBS)

# Skip the cells the platform keeps out of synthesis
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
    lappend dont_use -dont_use $pattern
}
set liberty {}
foreach lib $cell_libs {
    lappend liberty -liberty $lib
}

# Read the cells and macros as black boxes and the design with the build parameters
foreach lib [concat $cell_libs $macro_libs] {
    read_liberty -lib $lib
}
set params {}
foreach param $::env(PARAMS) {
    lappend params -G $param
}

# Keep the units listed in BLACKBOX as instances of black boxes, for the joined timing of the top
set blackboxes {}
if {[info exists ::env(BLACKBOX)]} {
    foreach unit $::env(BLACKBOX) {
        lappend blackboxes --blackboxed-module $unit
    }
}
puts "synth: reading $top"
read_slang --keep-hierarchy --top $top -I../rtl {*}$params {*}$blackboxes {*}$::env(SOURCES)
hierarchy -check -top $top

# Size mapped logic for a buffer driving a flop-input load
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.9"
close $constraints

# Write the wiring between the units alone, without the instance parameters that OpenSTA cannot read.
# Flops and gates of the top itself are mapped like those of a unit.
if {[llength $blackboxes] > 0} {
    set units {}
    foreach unit $::env(BLACKBOX) {
        lappend units t:$unit
    }
    yosys proc
    tee -q -o $out/instances.il dump {*}$units
    set dump [open $out/instances.il]
    foreach name [lsort -unique [regexp -all -inline -line {^\s*parameter \\(\S+)} [read $dump]]] {
        if {![string match "*parameter*" $name]} {
            setparam -unset $name {*}$units
        }
    }
    close $dump
    opt_clean -purge
    techmap
    opt -fast
    dfflibmap {*}$liberty {*}$dont_use
    abc -D 3103 -constr $out/abc.constr {*}$liberty {*}$dont_use
    opt_clean -purge
    hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
    setundef -zero
    check -assert
    tee -q -o $out/cells.txt stat {*}$liberty
    write_verilog -noattr -noexpr $out/netlist.v
    puts "synth: wiring of $top written to $out/netlist.v"
    exit
}

# Hide the top-level net names of the whole engine, so that flattened nets keep the names of
# the unit that drives them
if {$top eq "coa_toe"} {
    yosys rename -hide $top/w:* $top/x:* %d
}

# Flatten below the top. Skip resource sharing, because its SAT search ran for over 15 minutes on
# the timer wheel and a shared operator puts a mux in front of the arithmetic.
puts "synth: generic synthesis"
synth -flatten -noshare -top $top
opt_clean -purge

# Map flops and logic to the slow-corner RVT cells
puts "synth: mapping to ASAP7"
dfflibmap {*}$liberty {*}$dont_use
abc -D 3103 -constr $out/abc.constr {*}$liberty {*}$dont_use
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
splitnets
opt_clean -purge
check -assert

# Name every cell after a net it touches, so that cells keep their unit prefix in a flattened top
autoname

# Report cells and write the netlist
tee -q -o $out/cells.txt stat {*}$liberty
write_verilog -noattr -noexpr $out/netlist.v
puts "synth: netlist written to $out/netlist.v"

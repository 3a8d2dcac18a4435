[tasks]
bounds
bounds_small
cover

[options]
bounds: mode prove
bounds: depth 2
bounds_small: mode prove
bounds_small: depth 2
cover: mode cover
cover: depth 40
timeout 600

[engines]
smtbmc yices

[script]
bounds: read_slang --top coa_timer_wheel_formal -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
bounds_small: read_slang --top coa_timer_wheel_formal -G TICK_GAP=16 -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
cover: read_slang --top coa_timer_wheel_formal -G TICK_GAP=10 -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
hierarchy -top coa_timer_wheel_formal
proc
cutpoint coa_timer_tick/w:tick_reg
prep -top coa_timer_wheel_formal

[files]
rtl
dv/formal/coa_timer_wheel_formal.sv

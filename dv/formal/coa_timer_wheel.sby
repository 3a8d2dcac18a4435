[tasks]
early
late
cover

[options]
early: mode bmc
early: depth 40
late: mode bmc
late: depth 22
late: skip 20
late: expect fail
cover: mode cover
cover: depth 24
timeout 600

[engines]
early: abc bmc3
late: smtbmc yices
cover: smtbmc yices

[script]
early: read_slang --top coa_timer_wheel_formal -G CHECK_LATE=0 -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
late: read_slang --top coa_timer_wheel_formal -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
cover: read_slang --top coa_timer_wheel_formal -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
hierarchy -top coa_timer_wheel_formal
proc
cutpoint a:src=*coa_timer_rtt.v*
prep -top coa_timer_wheel_formal

[files]
rtl
dv/formal/coa_timer_wheel_formal.sv

[tasks]
timer
small

[options]
mode bmc
timer: depth 30
small: depth 80
timeout 1200

[engines]
timer: smtbmc yices
small: abc bmc3

[script]
timer: read_slang --top coa_timer_wheel_formal -G SEND_IN_TIME_WAIT=1 -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
small: read_slang --top coa_timer_wheel_formal -G TICK_GAP=16 -G SEND_IN_TIME_WAIT=1 -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
hierarchy -top coa_timer_wheel_formal
proc
cutpoint coa_timer_tick/w:tick_reg
timer: chformal -remove -assert c:lemma_* c:lemma_timer %d
small: chformal -remove -assert c:lemma_*
prep -top coa_timer_wheel_formal

[files]
rtl
dv/formal/coa_timer_wheel_formal.sv

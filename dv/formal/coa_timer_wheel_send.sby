[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top coa_timer_wheel_formal -G SEND_IN_TIME_WAIT=1 -I rtl rtl/coa_ram_sp.v rtl/coa_timer_*.v coa_timer_wheel_formal.sv
hierarchy -top coa_timer_wheel_formal
proc
cutpoint coa_timer_tick/w:tick_reg
prep -top coa_timer_wheel_formal

[files]
rtl
dv/formal/coa_timer_wheel_formal.sv

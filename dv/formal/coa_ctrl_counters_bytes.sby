[tasks]
--pycode-begin--
for session in range(2):
    for counter in (5, 11):
        output(f"word_{session}_{counter}")
--pycode-end--

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
--pycode-begin--
for session in range(2):
    for counter in (5, 11):
        watch = session * 16 + counter
        output(f"word_{session}_{counter}: read_slang --top coa_ctrl_counters_formal -G WATCH={watch} -G SUM_WIDTH=4 -I rtl rtl/coa_fifo.v rtl/coa_ram_1r1w.v rtl/coa_ctrl_counters*.v coa_fifo_formal.sv coa_ctrl_counters_formal.sv")
--pycode-end--
prep -top coa_ctrl_counters_formal

[files]
rtl
dv/formal/coa_fifo_formal.sv
dv/formal/coa_ctrl_counters_formal.sv

[tasks]
depth2
depth4

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc yices

[script]
depth2: read_slang --top coa_fifo_formal -G DEPTH=2 -I rtl rtl/coa_fifo.v coa_fifo_formal.sv
depth4: read_slang --top coa_fifo_formal -G DEPTH=4 -I rtl rtl/coa_fifo.v coa_fifo_formal.sv
prep -top coa_fifo_formal

[files]
rtl
dv/formal/coa_fifo_formal.sv

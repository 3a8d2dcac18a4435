[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top coa_rx_fifo_formal -I rtl fakeregfile_128x64.v rtl/coa_ram_1r1w.v rtl/coa_rx_fifo.v coa_rx_fifo_formal.sv
hierarchy -top coa_rx_fifo_formal
proc
cutpoint a:src=*coa_ram_1r1w.v* a:src=*fakeregfile_128x64.v*
prep -top coa_rx_fifo_formal

[files]
rtl
dv/models/fakeregfile_128x64.v
dv/formal/coa_rx_fifo_formal.sv

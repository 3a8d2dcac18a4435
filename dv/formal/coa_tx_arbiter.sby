[options]
mode prove
depth 20
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top coa_tx_arbiter_formal -I rtl rtl/coa_tx_*.v coa_tx_arbiter_formal.sv
prep -top coa_tx_arbiter_formal

[files]
rtl
dv/formal/coa_tx_arbiter_formal.sv

[options]
mode prove
depth 20
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top coa_tx_arbiter_formal -I . coa_tx_ctrl_frame.v coa_tx_arbiter.v coa_tx_arbiter_formal.sv
prep -top coa_tx_arbiter_formal

[files]
rtl/coa_tx_ctrl_frame.v
rtl/coa_tx_arbiter.v
rtl/coa_defs.vh
rtl/coa_widths.vh
dv/formal/coa_tx_arbiter_formal.sv

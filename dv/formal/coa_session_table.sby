[options]
mode prove
depth 2
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top coa_session_table_formal -I . coa_session_table.v coa_session_table_formal.sv
prep -top coa_session_table_formal

[files]
rtl/coa_session_table.v
rtl/coa_defs.vh
rtl/coa_widths.vh
dv/formal/coa_session_table_formal.sv

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top coa_session_table_formal -I rtl rtl/coa_session_table.v coa_session_table_formal.sv
prep -top coa_session_table_formal

[files]
rtl
dv/formal/coa_session_table_formal.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top coa_risk_rate_formal -I rtl rtl/coa_ram_1r1w.v rtl/coa_risk_rate.v coa_risk_rate_formal.sv
prep -top coa_risk_rate_formal

[files]
rtl
dv/formal/coa_risk_rate_formal.sv

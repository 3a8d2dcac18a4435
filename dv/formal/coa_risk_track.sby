[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 30
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top coa_risk_track_formal -I rtl rtl/coa_risk_track.v rtl/coa_risk_track_records.v coa_risk_track_formal.sv
prep -top coa_risk_track_formal

[files]
rtl
dv/formal/coa_risk_track_formal.sv

[tasks]
values
bounds
cover
cover_bounds

[options]
values: mode prove
values: depth 3
bounds: mode prove
cover: mode cover
cover: depth 12
cover_bounds: mode cover
cover_bounds: depth 56
timeout 600

[engines]
values: smtbmc bitwuzla
bounds: abc pdr
cover: smtbmc bitwuzla
cover_bounds: smtbmc yices

[script]
values: read_slang --top coa_risk_exposure_formal -I rtl rtl/coa_ram_1r1w.v rtl/coa_risk_exposure.v coa_risk_exposure_formal.sv
bounds: read_slang --top coa_risk_exposure_formal -G RATES=1 -G UNDO_WAIT=4 -G ADJUST_WAIT=16 -I rtl rtl/coa_ram_1r1w.v rtl/coa_risk_exposure.v coa_risk_exposure_formal.sv
cover_bounds: read_slang --top coa_risk_exposure_formal -G RATES=1 -G UNDO_WAIT=4 -G ADJUST_WAIT=16 -I rtl rtl/coa_ram_1r1w.v rtl/coa_risk_exposure.v coa_risk_exposure_formal.sv
cover: read_slang --top coa_risk_exposure_formal -I rtl rtl/coa_ram_1r1w.v rtl/coa_risk_exposure.v coa_risk_exposure_formal.sv
prep -top coa_risk_exposure_formal

[files]
rtl
dv/formal/coa_risk_exposure_formal.sv

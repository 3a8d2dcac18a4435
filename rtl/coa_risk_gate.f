// Risk gate RTL sources
coa_ram_sp.v
coa_ram_1r1w.v
coa_risk_tables.v
coa_risk_fields.v
coa_risk_check_multiply.v
coa_risk_check.v
coa_risk_exposure.v
coa_risk_rate.v
coa_risk_track_records.v
coa_risk_track.v
coa_risk_regs_counters.v
coa_risk_regs.v
coa_risk_gate.v

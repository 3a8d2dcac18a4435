// Large build: 64 sessions, 32 templates, 256 instruments
-GSESSION_WIDTH=6
-GTEMPLATE_WIDTH=5
-GINSTRUMENT_WIDTH=8
-F coa_risk_gate.f

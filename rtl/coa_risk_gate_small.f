// Small build: 4 sessions, 8 templates, 16 instruments
-GSESSION_WIDTH=2
-GTEMPLATE_WIDTH=3
-GINSTRUMENT_WIDTH=4
-F coa_risk_gate.f

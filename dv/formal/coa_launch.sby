[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24
timeout 600
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top coa_launch_formal -I rtl rtl/coa_csum.v rtl/coa_launch*.v coa_launch_formal.sv
hierarchy -top coa_launch_formal
proc
cutpoint a:src=*coa_csum.v* a:src=*coa_launch_fields.v* a:src=*coa_launch_results.v*
prep -top coa_launch_formal

[files]
rtl
dv/formal/coa_launch_formal.sv

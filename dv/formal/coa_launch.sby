[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --top coa_launch_formal -I . coa_csum.v coa_launch_fields.v coa_launch_results.v coa_launch_reader.v coa_launch.v coa_launch_formal.sv
hierarchy -top coa_launch_formal
proc
cutpoint a:src=*coa_csum.v* a:src=*coa_launch_fields.v* a:src=*coa_launch_results.v*
prep -top coa_launch_formal

[files]
rtl/coa_csum.v
rtl/coa_launch_fields.v
rtl/coa_launch_results.v
rtl/coa_launch_reader.v
rtl/coa_launch.v
rtl/coa_defs.vh
rtl/coa_widths.vh
dv/formal/coa_launch_formal.sv

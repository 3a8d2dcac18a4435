// Coari-TOE widths used in port lists

`ifndef COA_WIDTHS_VH
`define COA_WIDTHS_VH
`define COA_DESC_WIDTH 35
`endif

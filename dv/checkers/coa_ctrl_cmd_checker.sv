// Control command checker

module coa_ctrl_cmd_checker (
    input wire clk,
    input wire rst,
    input wire command_start,
    input wire busy,
    input wire init_valid,
    input wire m_hdr_wr_valid
);

    // Commands start only when idle
    assert property (@(posedge clk) disable iff (rst) command_start |-> !busy)
    else $error("coa_ctrl_cmd: command started while busy");

    // Table and header writes of an open only inside its command
    assert property (@(posedge clk) disable iff (rst) init_valid |-> busy)
    else $error("coa_ctrl_cmd: session initialized outside a command");
    assert property (@(posedge clk) disable iff (rst) m_hdr_wr_valid |-> busy)
    else $error("coa_ctrl_cmd: header template written outside a command");

endmodule

bind coa_ctrl_cmd coa_ctrl_cmd_checker u_coa_ctrl_cmd_checker (
    .clk           (clk),
    .rst           (rst),
    .command_start (command_start),
    .busy          (busy),
    .init_valid    (init_valid),
    .m_hdr_wr_valid(m_hdr_wr_valid)
);

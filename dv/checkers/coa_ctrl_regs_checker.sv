// Control registers checker

module coa_ctrl_regs_checker (
    input wire clk,
    input wire rst,
    input wire counter_valid,
    input wire counter_done,
    input wire status_request,
    input wire status_take,
    input wire tpl_valid,
    input wire ring_valid,
    input wire command_start,
    input wire busy
);

    // Requests held until answered
    assert property (@(posedge clk) disable iff (rst)
        counter_valid && !counter_done |=> counter_valid)
    else $error("coa_ctrl_regs: counter request dropped before its answer");
    assert property (@(posedge clk) disable iff (rst)
        status_request && !status_take |=> status_request)
    else $error("coa_ctrl_regs: status request dropped before the table port");

    // One unit request at a time
    assert property (@(posedge clk) disable iff (rst)
        $onehot0({counter_valid, status_request, tpl_valid, ring_valid}))
    else $error("coa_ctrl_regs: two unit requests at once");

    // A command is written only when the previous one is done
    assert property (@(posedge clk) disable iff (rst) command_start |-> !busy)
    else $error("coa_ctrl_regs: command written while busy");

endmodule

bind coa_ctrl_regs coa_ctrl_regs_checker u_coa_ctrl_regs_checker (
    .clk           (clk),
    .rst           (rst),
    .counter_valid (counter_valid),
    .counter_done  (counter_done),
    .status_request(status_request),
    .status_take   (status_take),
    .tpl_valid     (tpl_valid),
    .ring_valid    (ring_valid),
    .command_start (command_start),
    .busy          (busy)
);

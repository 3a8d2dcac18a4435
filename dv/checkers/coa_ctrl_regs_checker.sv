// Control registers checker

module coa_ctrl_regs_checker (
    input wire clk,
    input wire rst,
    input wire m_counter_valid,
    input wire m_counter_done,
    input wire m_status_request,
    input wire m_status_take,
    input wire m_tpl_valid,
    input wire m_ring_valid,
    input wire command_start,
    input wire busy
);

    // Requests held until answered
    assert property (@(posedge clk) disable iff (rst)
        m_counter_valid && !m_counter_done |=> m_counter_valid)
    else $error("coa_ctrl_regs: counter request dropped before its answer");
    assert property (@(posedge clk) disable iff (rst)
        m_status_request && !m_status_take |=> m_status_request)
    else $error("coa_ctrl_regs: status request dropped before the table port");

    // One unit request at a time
    assert property (@(posedge clk) disable iff (rst)
        $onehot0({m_counter_valid, m_status_request, m_tpl_valid, m_ring_valid}))
    else $error("coa_ctrl_regs: two unit requests at once");

    // A command is written only when the previous one is done
    assert property (@(posedge clk) disable iff (rst) command_start |-> !busy)
    else $error("coa_ctrl_regs: command written while busy");

endmodule

bind coa_ctrl_regs coa_ctrl_regs_checker u_coa_ctrl_regs_checker (
    .clk             (clk),
    .rst             (rst),
    .m_counter_valid (m_counter_valid),
    .m_counter_done  (m_counter_done),
    .m_status_request(m_status_request),
    .m_status_take   (m_status_take),
    .m_tpl_valid     (m_tpl_valid),
    .m_ring_valid    (m_ring_valid),
    .command_start   (command_start),
    .busy            (busy)
);

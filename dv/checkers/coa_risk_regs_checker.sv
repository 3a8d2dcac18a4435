// Risk gate control registers checker

module coa_risk_regs_checker (
    input wire        clk,
    input wire        rst,
    input wire [19:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_arvalid,
    input wire        s_axil_wready,
    input wire        s_axil_arready,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        m_tables_valid,
    input wire        m_tables_ready,
    input wire        m_exposure_valid,
    input wire        m_exposure_ready,
    input wire        m_rate_valid,
    input wire        m_rate_ready,
    input wire [ 1:0] request_select,
    input wire [10:0] request_index,
    input wire [ 2:0] request_word,
    input wire [63:0] request_wdata,
    input wire        request_write
);

    localparam [17:0] ADJUST_COMMAND_WORD = 18'h00013;

    wire request_valid = m_tables_valid || m_exposure_valid || m_rate_valid;
    wire request_ready = (m_tables_valid && m_tables_ready) ||
        (m_exposure_valid && m_exposure_ready) || (m_rate_valid && m_rate_ready);

    // Readies low in reset and in the first cycle after it
    readies_low_in_reset :
    assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
    readies_low_after_reset :
    assert property (@(posedge clk) rst |=> !s_axil_awready && !s_axil_wready && !s_axil_arready);

    // Write address and data accepted together, one transfer at a time
    write_readies_together :
    assert property (@(posedge clk) disable iff (rst) s_axil_awready == s_axil_wready);
    one_transfer :
    assert property (@(posedge clk) disable iff (rst)
        $onehot0({s_axil_awready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, request_valid}));

    // Unit requests raised only in the cycle after a handshake, and an adjustment always raised then
    request_after_handshake :
    assert property (@(posedge clk) disable iff (rst)
        $rose(request_valid) |-> $past(s_axil_awvalid && s_axil_awready) ||
        $past(s_axil_arvalid && s_axil_arready));
    adjust_after_handshake :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_awvalid && s_axil_awready && s_axil_awaddr[19:2] == ADJUST_COMMAND_WORD &&
        &s_axil_wstrb |=> m_exposure_valid);

    // Responses held until taken
    write_response_held :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
    read_response_held :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) &&
        $stable(s_axil_rresp));

    // Unit requests one at a time, held with their payload until taken
    one_request :
    assert property (@(posedge clk) disable iff (rst)
        $onehot0({m_tables_valid, m_exposure_valid, m_rate_valid}));
    request_held :
    assert property (@(posedge clk) disable iff (rst)
        request_valid && !request_ready |=> $stable(
        {m_tables_valid, m_exposure_valid, m_rate_valid}
    ) && $stable(
        {request_select, request_index, request_word, request_wdata, request_write}
    ));

endmodule

bind coa_risk_regs coa_risk_regs_checker u_coa_risk_regs_checker (
    .clk             (clk),
    .rst             (rst),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wstrb    (s_axil_wstrb),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_arready  (s_axil_arready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .m_tables_valid  (m_tables_valid),
    .m_tables_ready  (m_tables_ready),
    .m_exposure_valid(m_exposure_valid),
    .m_exposure_ready(m_exposure_ready),
    .m_rate_valid    (m_rate_valid),
    .m_rate_ready    (m_rate_ready),
    .request_select  (m_tables_select),
    .request_index   (m_tables_index),
    .request_word    (m_tables_word),
    .request_wdata   (m_tables_wdata),
    .request_write   (m_tables_write)
);

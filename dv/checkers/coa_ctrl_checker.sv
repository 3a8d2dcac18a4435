// Control checker

module coa_ctrl_checker #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5,
    parameter RING_WIDTH     = 13
) (
    input wire                                    clk,
    input wire                                    rst,
    input wire [                            20:0] s_axil_awaddr,
    input wire                                    s_axil_awvalid,
    input wire                                    s_axil_awready,
    input wire [                            31:0] s_axil_wdata,
    input wire [                             3:0] s_axil_wstrb,
    input wire                                    s_axil_wvalid,
    input wire                                    s_axil_wready,
    input wire [                             1:0] s_axil_bresp,
    input wire                                    s_axil_bvalid,
    input wire                                    s_axil_bready,
    input wire [                            20:0] s_axil_araddr,
    input wire                                    s_axil_arvalid,
    input wire                                    s_axil_arready,
    input wire [                            31:0] s_axil_rdata,
    input wire [                             1:0] s_axil_rresp,
    input wire                                    s_axil_rvalid,
    input wire                                    s_axil_rready,
    input wire                                    init_valid,
    input wire [               SESSION_WIDTH-1:0] init_session,
    input wire                                    state_wr_valid,
    input wire [               SESSION_WIDTH-1:0] state_wr_session,
    input wire [                             3:0] state_wr_state,
    input wire                                    reset_valid,
    input wire [               SESSION_WIDTH-1:0] reset_session,
    input wire                                    cam_wr_valid,
    input wire [               SESSION_WIDTH-1:0] cam_wr_session,
    input wire                                    cam_wr_enable,
    input wire                                    m_hdr_wr_valid,
    input wire                                    m_hdr_wr_ready,
    input wire [               SESSION_WIDTH+3:0] m_hdr_wr_addr,
    input wire [                            31:0] m_hdr_wr_data,
    input wire                                    m_tpl_valid,
    input wire                                    m_tpl_ready,
    input wire                                    m_tpl_write,
    input wire                                    m_tpl_desc,
    input wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] m_tpl_addr,
    input wire [                            31:0] m_tpl_wdata,
    input wire                                    m_ring_valid,
    input wire                                    m_ring_ready,
    input wire [    SESSION_WIDTH+RING_WIDTH-3:0] m_ring_addr,
    input wire                                    m_fin_req_valid,
    input wire                                    m_fin_req_ready,
    input wire [               SESSION_WIDTH-1:0] m_fin_req_session,
    input wire                                    req_valid,
    input wire [               SESSION_WIDTH-1:0] req_session,
    input wire [                             2:0] req_type,
    input wire                                    busy
);

    `include "coa_defs.vh"

    localparam [1:0] RESP_EXOKAY = 2'b01;
    localparam [1:0] RESP_DECERR = 2'b11;

    // Ready low in reset and in the first cycle after it
    property ready_low_after_reset;
        @(posedge clk) rst |=> !s_axil_awready && !s_axil_wready && !s_axil_arready;
    endproperty
    assert property (ready_low_after_reset)
    else $error("coa_ctrl: AXI4-Lite ready high in reset or the cycle after it");

    // Master holds address and data until accepted
    assert property (@(posedge clk) disable iff (rst)
        s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
    else $error("coa_ctrl: AW changed before its handshake");
    assert property (@(posedge clk) disable iff (rst)
        s_axil_wvalid && !s_axil_wready |=>
            s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb))
    else $error("coa_ctrl: W changed before its handshake");
    assert property (@(posedge clk) disable iff (rst)
        s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
    else $error("coa_ctrl: AR changed before its handshake");

    // Responses held until taken
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
    else $error("coa_ctrl: B response dropped before bready");
    assert property (@(posedge clk) disable iff (rst)
        s_axil_rvalid && !s_axil_rready |=>
            s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
    else $error("coa_ctrl: R response dropped before rready");
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid |-> s_axil_bresp != RESP_EXOKAY && s_axil_bresp != RESP_DECERR)
    else $error("coa_ctrl: B response code other than OKAY or SLVERR");
    assert property (@(posedge clk) disable iff (rst)
        s_axil_rvalid |-> s_axil_rresp != RESP_EXOKAY && s_axil_rresp != RESP_DECERR)
    else $error("coa_ctrl: R response code other than OKAY or SLVERR");

    // One transaction at a time
    assert property (@(posedge clk) disable iff (rst)
        !(s_axil_arready && (s_axil_awready || s_axil_wready)))
    else $error("coa_ctrl: read and write accepted together");
    assert property (@(posedge clk) disable iff (rst) !(s_axil_bvalid && s_axil_rvalid))
    else $error("coa_ctrl: read and write responses together");
    assert property (@(posedge clk) disable iff (rst) s_axil_awready == s_axil_wready)
    else $error("coa_ctrl: AW and W accepted apart");

    // Unit requests held until accepted
    assert property (@(posedge clk) disable iff (rst)
        m_hdr_wr_valid && !m_hdr_wr_ready |=>
            m_hdr_wr_valid && $stable(m_hdr_wr_addr) && $stable(m_hdr_wr_data))
    else $error("coa_ctrl: header write dropped before ready");
    assert property (@(posedge clk) disable iff (rst)
        m_tpl_valid && !m_tpl_ready |=>
            m_tpl_valid && $stable(m_tpl_addr) && $stable(m_tpl_write) && $stable(m_tpl_desc) &&
            $stable(m_tpl_wdata))
    else $error("coa_ctrl: template request dropped before ready");
    assert property (@(posedge clk) disable iff (rst)
        m_ring_valid && !m_ring_ready |=> m_ring_valid && $stable(m_ring_addr))
    else $error("coa_ctrl: ring request dropped before ready");
    assert property (@(posedge clk) disable iff (rst) !(m_tpl_valid && m_ring_valid))
    else $error("coa_ctrl: template and ring requests together");

    // FIN request held until taken or cancelled by a session reset
    assert property (@(posedge clk) disable iff (rst)
        m_fin_req_valid && !m_fin_req_ready |=>
            (m_fin_req_valid && $stable(m_fin_req_session)) ||
            (reset_valid && reset_session == $past(m_fin_req_session)))
    else $error("coa_ctrl: FIN request dropped without a session reset");

    // RST request in the cycle after its session reset
    assert property (@(posedge clk) disable iff (rst)
        req_valid && req_type == REQUEST_RST |->
            $past(reset_valid) && $past(reset_session) == req_session)
    else $error("coa_ctrl: RST request without a session reset before it");

    // FIN request after the state write that sends it
    assert property (@(posedge clk) disable iff (rst)
        req_valid && req_type == REQUEST_FIN |->
            $past(state_wr_valid) && $past(state_wr_session) == req_session &&
            ($past(state_wr_state) == STATE_FIN_WAIT_1 || $past(state_wr_state) == STATE_LAST_ACK))
    else $error("coa_ctrl: FIN request without its state change");

    // Never a state write beside the init of the same session
    assert property (@(posedge clk) disable iff (rst)
        !(state_wr_valid && init_valid && state_wr_session == init_session))
    else $error("coa_ctrl: state write and init of one session in one cycle");

    // Session reset comes with its CLOSED state write
    assert property (@(posedge clk) disable iff (rst)
        reset_valid |->
            state_wr_valid && state_wr_state == STATE_CLOSED && reset_session == state_wr_session)
    else $error("coa_ctrl: session reset without its CLOSED state write");

    // Lookup key disabled only when a session closes
    assert property (@(posedge clk) disable iff (rst)
        cam_wr_valid && !cam_wr_enable |->
            state_wr_valid && state_wr_state == STATE_CLOSED && cam_wr_session == state_wr_session)
    else $error("coa_ctrl: lookup key disabled without a close");

    // Open writes happen only while busy
    assert property (@(posedge clk) disable iff (rst)
        init_valid || m_hdr_wr_valid || (cam_wr_valid && cam_wr_enable) |-> busy)
    else $error("coa_ctrl: open write while not busy");

endmodule

bind coa_ctrl coa_ctrl_checker #(
    .SESSION_WIDTH (SESSION_WIDTH),
    .TEMPLATE_WIDTH(TEMPLATE_WIDTH),
    .RING_WIDTH    (RING_WIDTH)
) u_coa_ctrl_checker (
    .clk              (clk),
    .rst              (rst),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .init_valid       (init_valid),
    .init_session     (init_session),
    .state_wr_valid   (state_wr_valid),
    .state_wr_session (state_wr_session),
    .state_wr_state   (state_wr_state),
    .reset_valid      (reset_valid),
    .reset_session    (reset_session),
    .cam_wr_valid     (cam_wr_valid),
    .cam_wr_session   (cam_wr_session),
    .cam_wr_enable    (cam_wr_enable),
    .m_hdr_wr_valid   (m_hdr_wr_valid),
    .m_hdr_wr_ready   (m_hdr_wr_ready),
    .m_hdr_wr_addr    (m_hdr_wr_addr),
    .m_hdr_wr_data    (m_hdr_wr_data),
    .m_tpl_valid      (m_tpl_valid),
    .m_tpl_ready      (m_tpl_ready),
    .m_tpl_write      (m_tpl_write),
    .m_tpl_desc       (m_tpl_desc),
    .m_tpl_addr       (m_tpl_addr),
    .m_tpl_wdata      (m_tpl_wdata),
    .m_ring_valid     (m_ring_valid),
    .m_ring_ready     (m_ring_ready),
    .m_ring_addr      (m_ring_addr),
    .m_fin_req_valid  (m_fin_req_valid),
    .m_fin_req_ready  (m_fin_req_ready),
    .m_fin_req_session(m_fin_req_session),
    .req_valid        (req_valid),
    .req_session      (req_session),
    .req_type         (req_type),
    .busy             (busy)
);

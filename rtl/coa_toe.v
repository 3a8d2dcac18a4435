// Coari-TOE top level

module coa_toe #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5,
    parameter RING_WIDTH     = 13
) (
    input wire clk,
    input wire rst,

    // MAC transmit
    output wire [31:0] m_axis_tx_tdata,
    output wire [ 3:0] m_axis_tx_tkeep,
    output wire        m_axis_tx_tvalid,
    input  wire        m_axis_tx_tready,
    output wire        m_axis_tx_tlast,
    output wire        m_axis_tx_tuser,

    // MAC receive
    input  wire [31:0] s_axis_rx_tdata,
    input  wire [ 3:0] s_axis_rx_tkeep,
    input  wire        s_axis_rx_tvalid,
    output wire        s_axis_rx_tready,
    input  wire        s_axis_rx_tlast,
    input  wire        s_axis_rx_tuser,

    // Trigger
    input  wire                      s_trig_valid,
    output wire                      s_trig_ready,
    input  wire [ SESSION_WIDTH-1:0] s_trig_session,
    input  wire [TEMPLATE_WIDTH-1:0] s_trig_template,

    // Late field
    input wire        s_field_valid,
    input wire [ 8:0] s_field_offset,
    input wire [31:0] s_field_data,

    // Decision
    input wire s_decision_commit,
    input wire s_decision_abort,

    // Order result
    output wire                     m_result_valid,
    output wire [              3:0] m_result_code,
    output wire [SESSION_WIDTH-1:0] m_result_session,
    output wire [             31:0] m_result_seq,
    output wire [              8:0] m_result_length,

    // Host receive
    output wire [             31:0] m_axis_host_tdata,
    output wire [              3:0] m_axis_host_tkeep,
    output wire                     m_axis_host_tvalid,
    input  wire                     m_axis_host_tready,
    output wire                     m_axis_host_tlast,
    output wire [SESSION_WIDTH-1:0] m_axis_host_tdest,

    // Configuration
    input  wire [20:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [20:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // Interrupt
    output wire irq
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam SLOT_W = SESSION_WIDTH + TEMPLATE_WIDTH;
    localparam HDR_ADDR_W = SESSION_WIDTH + 4;
    localparam MSG_ADDR_W = SLOT_W + 6;

    // Session table read ports
    wire [           SW-1:0] launch_st_session;
    wire [              3:0] launch_st_state;
    wire                     launch_st_closing;
    wire [             13:0] launch_st_credit;
    wire [             10:0] launch_st_eff_mss;
    wire [             31:0] launch_st_snd_nxt;
    wire [             31:0] launch_st_rcv_nxt;
    wire                     launch_st_ws_ok;
    wire [             15:0] launch_st_rcv_wnd;
    wire [             15:0] launch_st_syn_wnd;
    wire [             15:0] launch_st_ip_sum;
    wire [             15:0] launch_st_tcp_sum;
    wire [           SW-1:0] arb_st_session;
    wire [             31:0] arb_st_snd_una;
    wire [             31:0] arb_st_snd_nxt;
    wire [             31:0] arb_st_rcv_nxt;
    wire [             10:0] arb_st_loc_mss;
    wire [              3:0] arb_st_rcv_scale;
    wire                     arb_st_ws_ok;
    wire [             15:0] arb_st_rcv_wnd;
    wire [             15:0] arb_st_syn_wnd;
    wire [             15:0] arb_st_ip_sum;
    wire [             15:0] arb_st_tcp_sum;
    wire [           SW-1:0] rx_st_session;
    wire [              3:0] rx_st_state;
    wire [             31:0] rx_st_snd_una;
    wire [             31:0] rx_st_snd_nxt;
    wire [             31:0] rx_st_snd_wnd;
    wire [             31:0] rx_st_wl1;
    wire [             31:0] rx_st_wl2;
    wire [             31:0] rx_st_rcv_nxt;
    wire [              1:0] rx_st_dup_count;
    wire [             10:0] rx_st_loc_mss;
    wire                     rx_st_ws_ok;
    wire [              3:0] rx_st_peer_scale;
    wire [              3:0] rx_st_rcv_scale;
    wire [             15:0] rx_st_rcv_wnd;
    wire [             15:0] rx_st_syn_wnd;
    wire                     rx_st_fin_sent;
    wire [           SW-1:0] ctrl_st_session;
    wire [              3:0] ctrl_st_state;
    wire                     ctrl_st_closing;
    wire [             31:0] ctrl_st_snd_una;
    wire [             31:0] ctrl_st_snd_nxt;
    wire [             31:0] ctrl_st_re;
    wire [             31:0] ctrl_st_rcv_nxt;
    wire                     ctrl_st_ws_ok;
    wire [              3:0] ctrl_st_peer_scale;
    wire [             10:0] ctrl_st_eff_mss;
    wire [             13:0] ctrl_st_credit;
    wire [           SW-1:0] rtx_st_session;
    wire [              3:0] rtx_st_state;
    wire [             31:0] rtx_st_snd_una;
    wire [             31:0] rtx_st_snd_nxt;
    wire                     rtx_st_fin_sent;
    wire [             10:0] rtx_st_eff_mss;
    wire [             31:0] rtx_st_rcv_nxt;
    wire [             15:0] rtx_st_rcv_wnd;
    wire [             15:0] rtx_st_syn_wnd;
    wire                     rtx_st_ws_ok;
    wire [             15:0] rtx_st_ip_sum;
    wire [             15:0] rtx_st_tcp_sum;
    wire [           SW-1:0] tmr_st_session;
    wire [              3:0] tmr_st_state;
    wire [             31:0] tmr_st_snd_una;
    wire [             31:0] tmr_st_snd_nxt;
    wire [             13:0] tmr_st_credit;
    wire [             10:0] tmr_st_eff_mss;
    wire                     tmr_st_fin_sent;
    wire [             31:0] rtx_st_snd_wnd;
    wire                     tmr_st_wnd_zero;

    // SND.NXT writes from launch
    wire                     nxt_wr_valid;
    wire [           SW-1:0] nxt_wr_session;
    wire [             31:0] nxt_wr_value;
    wire                     nxt_wr_fin;

    // Parser writes
    wire                     rx_wr_valid;
    wire [           SW-1:0] rx_wr_session;
    wire                     rx_wr_una_en;
    wire [             31:0] rx_wr_una;
    wire                     rx_wr_wnd_en;
    wire [             31:0] rx_wr_wnd;
    wire [             31:0] rx_wr_wl1;
    wire [             31:0] rx_wr_wl2;
    wire                     rx_wr_re_en;
    wire [             31:0] rx_wr_re;
    wire                     rx_wr_rcv_nxt_en;
    wire [             31:0] rx_wr_rcv_nxt;
    wire                     rx_wr_dup_en;
    wire [              1:0] rx_wr_dup;
    wire                     rx_wr_opt_en;
    wire [             10:0] rx_wr_eff_mss;
    wire [              3:0] rx_wr_peer_scale;
    wire                     rx_wr_ws_ok;

    // Control writes
    wire                     init_valid;
    wire [           SW-1:0] init_session;
    wire [             31:0] init_isn;
    wire [             10:0] init_loc_mss;
    wire [              3:0] init_rcv_scale;
    wire [             15:0] init_rcv_wnd;
    wire [             15:0] init_syn_wnd;
    wire [             15:0] init_ip_sum;
    wire [             15:0] init_tcp_sum;
    wire                     state_wr_valid;
    wire [           SW-1:0] state_wr_session;
    wire [              3:0] state_wr_state;
    wire                     state_wr_closing;

    // Template store, launch side
    wire                     desc_rd_en;
    wire [       SLOT_W-1:0] desc_rd_addr;
    wire [   DESC_WIDTH-1:0] desc_rd_data;
    wire                     desc_rd_valid;
    wire                     hdr_rd_en;
    wire [   HDR_ADDR_W-1:0] hdr_rd_addr;
    wire [             31:0] hdr_rd_data;
    wire                     msg_rd_en;
    wire [   MSG_ADDR_W-1:0] msg_rd_addr;
    wire [             31:0] msg_rd_data;
    wire [              1:0] use_valid;
    wire [     2*SLOT_W-1:0] use_addr;

    // Template store, arbiter and control side
    wire                     arb_hdr_rd_en;
    wire [   HDR_ADDR_W-1:0] arb_hdr_rd_addr;
    wire                     arb_hdr_rd_grant;
    wire [             31:0] arb_hdr_rd_data;
    wire                     hdr_wr_valid;
    wire                     hdr_wr_ready;
    wire [   HDR_ADDR_W-1:0] hdr_wr_addr;
    wire [             31:0] hdr_wr_data;
    wire                     tpl_host_valid;
    wire                     tpl_host_ready;
    wire                     tpl_host_write;
    wire                     tpl_host_desc;
    wire [   MSG_ADDR_W-1:0] tpl_host_addr;
    wire [             31:0] tpl_host_wdata;
    wire                     tpl_host_rsp_valid;
    wire [             31:0] tpl_host_rsp_data;
    wire                     tpl_host_rsp_error;

    // Order stream
    wire [             31:0] order_tdata;
    wire [              3:0] order_tkeep;
    wire                     order_tvalid;
    wire                     order_tready;
    wire                     order_tlast;
    wire                     order_tuser;
    wire                     order_wait;
    wire                     order_checked;

    // Retransmit stream
    wire [             31:0] rtx_tdata;
    wire [              3:0] rtx_tkeep;
    wire                     rtx_tvalid;
    wire                     rtx_tready;
    wire                     rtx_tlast;
    wire                     rtx_tuser;

    // Ring tap
    wire                     tap_valid;
    wire [           SW-1:0] tap_session;
    wire [             31:0] tap_seq;
    wire [             31:0] tap_data;
    wire [              3:0] tap_keep;
    wire                     tap_first;
    wire                     tap_last;
    wire                     tap_commit;

    // Ring host read
    wire                     ring_host_valid;
    wire                     ring_host_ready;
    wire [SW+RING_WIDTH-3:0] ring_host_addr;
    wire                     ring_host_rsp_valid;
    wire [             31:0] ring_host_rsp_data;

    // Launch and control
    wire                     fin_req_valid;
    wire                     fin_req_ready;
    wire [           SW-1:0] fin_req_session;
    wire                     fin_done_valid;
    wire [           SW-1:0] fin_done_session;
    wire                     reset_valid;
    wire [           SW-1:0] reset_session;
    wire [              1:0] inflight_valid;
    wire [         2*SW-1:0] inflight_session;
    wire                     field_drop;
    wire                     decision_drop;

    // Control frame requests
    wire                     ctl_req_valid;
    wire [           SW-1:0] ctl_req_session;
    wire [              2:0] ctl_req_type;
    wire                     rx_req_valid;
    wire [           SW-1:0] rx_req_session;
    wire [              2:0] rx_req_type;
    wire                     rx_req_seq_valid;
    wire [             31:0] rx_req_seq;
    wire [     SESSIONS-1:0] bg_pending;

    // Segment reports from the parser
    wire                     seg_valid;
    wire [           SW-1:0] seg_session;
    wire                     seg_una_en;
    wire [             31:0] seg_una;
    wire                     seg_dup;
    wire                     seg_dup_third;
    wire                     seg_ack_delay;
    wire                     seg_ack_full;
    wire [             31:0] seg_rcv_nxt;
    wire [             10:0] seg_delivered;
    wire                     seg_fin;

    // Held template writes
    wire                     hold_valid;
    wire [       SLOT_W-1:0] hold_addr;

    // Retransmit builder header reads
    wire                     rtx_hdr_rd_en;
    wire [   HDR_ADDR_W-1:0] rtx_hdr_rd_addr;
    wire                     rtx_hdr_rd_grant;
    wire [             31:0] rtx_hdr_rd_data;

    // Acknowledgments carried by sent frames
    wire                     launch_ack_valid;
    wire [           SW-1:0] launch_ack_session;
    wire [             31:0] launch_ack_value;
    wire                     arb_ack_valid;
    wire [           SW-1:0] arb_ack_session;
    wire [             31:0] arb_ack_value;
    wire                     rtx_ack_valid;
    wire [           SW-1:0] rtx_ack_session;
    wire [             31:0] rtx_ack_value;

    // Retransmission events
    wire                     rto_valid;
    wire [           SW-1:0] rto_session;
    wire                     rtx_sent_valid;
    wire [           SW-1:0] rtx_sent_session;
    wire                     rtx_fast_valid;
    wire [           SW-1:0] rtx_fast_session;
    wire                     rtx_offer_valid;
    wire [           SW-1:0] rtx_offer_session;
    wire                     rtx_req_valid;
    wire [           SW-1:0] rtx_req_session;
    wire [              2:0] rtx_req_type;

    // Timer requests and expiries
    wire                     tmr_req_valid;
    wire [           SW-1:0] tmr_req_session;
    wire [              2:0] tmr_req_type;
    wire                     expire_valid;
    wire [           SW-1:0] expire_session;
    wire [              1:0] expire_code;
    wire [             31:0] time_now;

    // Timer configuration
    wire [             15:0] cfg_tick_increment;
    wire [             15:0] cfg_tick_modulus;
    wire [             19:0] cfg_rto_min;
    wire [             19:0] cfg_rto_max;
    wire [             19:0] cfg_rto_initial;
    wire [              7:0] cfg_retry_limit;
    wire [             15:0] cfg_delack_time;
    wire [             31:0] cfg_keepalive_idle;
    wire [             31:0] cfg_keepalive_interval;
    wire [              7:0] cfg_keepalive_count;
    wire [             31:0] cfg_time_wait;

    // Parser and control
    wire                     cam_wr_valid;
    wire [           SW-1:0] cam_wr_session;
    wire                     cam_wr_enable;
    wire [             31:0] cam_wr_remote_ip;
    wire [             15:0] cam_wr_remote_port;
    wire [             15:0] cam_wr_local_port;
    wire                     ev_valid;
    wire [           SW-1:0] ev_session;
    wire [              2:0] ev_code;
    wire                     drop_valid;
    wire [              3:0] drop_reason;
    wire                     drop_session_valid;
    wire [           SW-1:0] drop_session;

    // Global configuration
    wire [             47:0] cfg_local_mac;
    wire [             31:0] cfg_local_ip;
    wire [             10:0] cfg_bg_cap;

    // Order results, also counted by control
    wire                     result_valid;
    wire [              3:0] result_code;
    wire [           SW-1:0] result_session;
    wire [             31:0] result_seq;
    wire [              8:0] result_length;
    wire                     result_order_forced;

    assign m_result_valid   = result_valid;
    assign m_result_code    = result_code;
    assign m_result_session = result_session;
    assign m_result_seq     = result_seq;
    assign m_result_length  = result_length;

    coa_session_table #(
        .SESSION_WIDTH(SESSION_WIDTH),
        .RING_WIDTH   (RING_WIDTH)
    ) u_session_table (
        .clk               (clk),
        .rst               (rst),
        .launch_rd_session (launch_st_session),
        .launch_rd_state   (launch_st_state),
        .launch_rd_closing (launch_st_closing),
        .launch_rd_credit  (launch_st_credit),
        .launch_rd_eff_mss (launch_st_eff_mss),
        .launch_rd_snd_nxt (launch_st_snd_nxt),
        .launch_rd_rcv_nxt (launch_st_rcv_nxt),
        .launch_rd_ws_ok   (launch_st_ws_ok),
        .launch_rd_rcv_wnd (launch_st_rcv_wnd),
        .launch_rd_syn_wnd (launch_st_syn_wnd),
        .launch_rd_ip_sum  (launch_st_ip_sum),
        .launch_rd_tcp_sum (launch_st_tcp_sum),
        .arb_rd_session    (arb_st_session),
        .arb_rd_snd_una    (arb_st_snd_una),
        .arb_rd_snd_nxt    (arb_st_snd_nxt),
        .arb_rd_rcv_nxt    (arb_st_rcv_nxt),
        .arb_rd_loc_mss    (arb_st_loc_mss),
        .arb_rd_rcv_scale  (arb_st_rcv_scale),
        .arb_rd_ws_ok      (arb_st_ws_ok),
        .arb_rd_rcv_wnd    (arb_st_rcv_wnd),
        .arb_rd_syn_wnd    (arb_st_syn_wnd),
        .arb_rd_ip_sum     (arb_st_ip_sum),
        .arb_rd_tcp_sum    (arb_st_tcp_sum),
        .rx_rd_session     (rx_st_session),
        .rx_rd_state       (rx_st_state),
        .rx_rd_snd_una     (rx_st_snd_una),
        .rx_rd_snd_nxt     (rx_st_snd_nxt),
        .rx_rd_snd_wnd     (rx_st_snd_wnd),
        .rx_rd_wl1         (rx_st_wl1),
        .rx_rd_wl2         (rx_st_wl2),
        .rx_rd_rcv_nxt     (rx_st_rcv_nxt),
        .rx_rd_dup_count   (rx_st_dup_count),
        .rx_rd_loc_mss     (rx_st_loc_mss),
        .rx_rd_ws_ok       (rx_st_ws_ok),
        .rx_rd_peer_scale  (rx_st_peer_scale),
        .rx_rd_rcv_scale   (rx_st_rcv_scale),
        .rx_rd_rcv_wnd     (rx_st_rcv_wnd),
        .rx_rd_syn_wnd     (rx_st_syn_wnd),
        .rx_rd_fin_sent    (rx_st_fin_sent),
        .ctrl_rd_session   (ctrl_st_session),
        .ctrl_rd_state     (ctrl_st_state),
        .ctrl_rd_closing   (ctrl_st_closing),
        .ctrl_rd_snd_una   (ctrl_st_snd_una),
        .ctrl_rd_snd_nxt   (ctrl_st_snd_nxt),
        .ctrl_rd_re        (ctrl_st_re),
        .ctrl_rd_rcv_nxt   (ctrl_st_rcv_nxt),
        .ctrl_rd_ws_ok     (ctrl_st_ws_ok),
        .ctrl_rd_peer_scale(ctrl_st_peer_scale),
        .ctrl_rd_eff_mss   (ctrl_st_eff_mss),
        .ctrl_rd_credit    (ctrl_st_credit),
        .rtx_rd_session    (rtx_st_session),
        .rtx_rd_state      (rtx_st_state),
        .rtx_rd_snd_una    (rtx_st_snd_una),
        .rtx_rd_snd_nxt    (rtx_st_snd_nxt),
        .rtx_rd_snd_wnd    (rtx_st_snd_wnd),
        .rtx_rd_fin_sent   (rtx_st_fin_sent),
        .rtx_rd_eff_mss    (rtx_st_eff_mss),
        .rtx_rd_rcv_nxt    (rtx_st_rcv_nxt),
        .rtx_rd_rcv_wnd    (rtx_st_rcv_wnd),
        .rtx_rd_syn_wnd    (rtx_st_syn_wnd),
        .rtx_rd_ws_ok      (rtx_st_ws_ok),
        .rtx_rd_ip_sum     (rtx_st_ip_sum),
        .rtx_rd_tcp_sum    (rtx_st_tcp_sum),
        .tmr_rd_session    (tmr_st_session),
        .tmr_rd_state      (tmr_st_state),
        .tmr_rd_snd_una    (tmr_st_snd_una),
        .tmr_rd_snd_nxt    (tmr_st_snd_nxt),
        .tmr_rd_credit     (tmr_st_credit),
        .tmr_rd_eff_mss    (tmr_st_eff_mss),
        .tmr_rd_fin_sent   (tmr_st_fin_sent),
        .tmr_rd_wnd_zero   (tmr_st_wnd_zero),
        .nxt_wr_valid      (nxt_wr_valid),
        .nxt_wr_session    (nxt_wr_session),
        .nxt_wr_value      (nxt_wr_value),
        .nxt_wr_fin        (nxt_wr_fin),
        .rx_wr_valid       (rx_wr_valid),
        .rx_wr_session     (rx_wr_session),
        .rx_wr_una_en      (rx_wr_una_en),
        .rx_wr_una         (rx_wr_una),
        .rx_wr_wnd_en      (rx_wr_wnd_en),
        .rx_wr_wnd         (rx_wr_wnd),
        .rx_wr_wl1         (rx_wr_wl1),
        .rx_wr_wl2         (rx_wr_wl2),
        .rx_wr_re_en       (rx_wr_re_en),
        .rx_wr_re          (rx_wr_re),
        .rx_wr_rcv_nxt_en  (rx_wr_rcv_nxt_en),
        .rx_wr_rcv_nxt     (rx_wr_rcv_nxt),
        .rx_wr_dup_en      (rx_wr_dup_en),
        .rx_wr_dup         (rx_wr_dup),
        .rx_wr_opt_en      (rx_wr_opt_en),
        .rx_wr_eff_mss     (rx_wr_eff_mss),
        .rx_wr_peer_scale  (rx_wr_peer_scale),
        .rx_wr_ws_ok       (rx_wr_ws_ok),
        .init_valid        (init_valid),
        .init_session      (init_session),
        .init_isn          (init_isn),
        .init_loc_mss      (init_loc_mss),
        .init_rcv_scale    (init_rcv_scale),
        .init_rcv_wnd      (init_rcv_wnd),
        .init_syn_wnd      (init_syn_wnd),
        .init_ip_sum       (init_ip_sum),
        .init_tcp_sum      (init_tcp_sum),
        .state_wr_valid    (state_wr_valid),
        .state_wr_session  (state_wr_session),
        .state_wr_state    (state_wr_state),
        .state_wr_closing  (state_wr_closing)
    );

    coa_template_store #(
        .SESSION_WIDTH (SESSION_WIDTH),
        .TEMPLATE_WIDTH(TEMPLATE_WIDTH)
    ) u_template_store (
        .clk               (clk),
        .rst               (rst),
        .desc_rd_en        (desc_rd_en),
        .desc_rd_addr      (desc_rd_addr),
        .desc_rd_data      (desc_rd_data),
        .desc_rd_valid     (desc_rd_valid),
        .hdr_rd_en         (hdr_rd_en),
        .hdr_rd_addr       (hdr_rd_addr),
        .hdr_rd_data       (hdr_rd_data),
        .msg_rd_en         (msg_rd_en),
        .msg_rd_addr       (msg_rd_addr),
        .msg_rd_data       (msg_rd_data),
        .use_valid         (use_valid),
        .use_addr          (use_addr),
        .s_arb_rd_en       (arb_hdr_rd_en),
        .s_arb_rd_addr     (arb_hdr_rd_addr),
        .s_arb_rd_grant    (arb_hdr_rd_grant),
        .s_arb_rd_data     (arb_hdr_rd_data),
        .s_rtx_hdr_rd_en   (rtx_hdr_rd_en),
        .s_rtx_hdr_rd_addr (rtx_hdr_rd_addr),
        .s_rtx_hdr_rd_grant(rtx_hdr_rd_grant),
        .s_rtx_hdr_rd_data (rtx_hdr_rd_data),
        .hold_valid        (hold_valid),
        .hold_addr         (hold_addr),
        .s_hdr_wr_valid    (hdr_wr_valid),
        .s_hdr_wr_ready    (hdr_wr_ready),
        .s_hdr_wr_addr     (hdr_wr_addr),
        .s_hdr_wr_data     (hdr_wr_data),
        .s_host_valid      (tpl_host_valid),
        .s_host_ready      (tpl_host_ready),
        .s_host_write      (tpl_host_write),
        .s_host_desc       (tpl_host_desc),
        .s_host_addr       (tpl_host_addr),
        .s_host_wdata      (tpl_host_wdata),
        .s_host_rsp_valid  (tpl_host_rsp_valid),
        .s_host_rsp_data   (tpl_host_rsp_data),
        .s_host_rsp_error  (tpl_host_rsp_error)
    );

    coa_launch #(
        .SESSION_WIDTH (SESSION_WIDTH),
        .TEMPLATE_WIDTH(TEMPLATE_WIDTH),
        .RING_WIDTH    (RING_WIDTH)
    ) u_launch (
        .clk                  (clk),
        .rst                  (rst),
        .s_trig_valid         (s_trig_valid),
        .s_trig_ready         (s_trig_ready),
        .s_trig_session       (s_trig_session),
        .s_trig_template      (s_trig_template),
        .s_field_valid        (s_field_valid),
        .s_field_offset       (s_field_offset),
        .s_field_data         (s_field_data),
        .s_decision_commit    (s_decision_commit),
        .s_decision_abort     (s_decision_abort),
        .m_result_valid       (result_valid),
        .m_result_code        (result_code),
        .m_result_session     (result_session),
        .m_result_seq         (result_seq),
        .m_result_length      (result_length),
        .m_result_order_forced(result_order_forced),
        .m_order_tdata        (order_tdata),
        .m_order_tkeep        (order_tkeep),
        .m_order_tvalid       (order_tvalid),
        .m_order_tready       (order_tready),
        .m_order_tlast        (order_tlast),
        .m_order_tuser        (order_tuser),
        .order_wait           (order_wait),
        .order_checked        (order_checked),
        .desc_rd_en           (desc_rd_en),
        .desc_rd_addr         (desc_rd_addr),
        .desc_rd_data         (desc_rd_data),
        .desc_rd_valid        (desc_rd_valid),
        .hdr_rd_en            (hdr_rd_en),
        .hdr_rd_addr          (hdr_rd_addr),
        .hdr_rd_data          (hdr_rd_data),
        .msg_rd_en            (msg_rd_en),
        .msg_rd_addr          (msg_rd_addr),
        .msg_rd_data          (msg_rd_data),
        .use_valid            (use_valid),
        .use_addr             (use_addr),
        .hold_valid           (hold_valid),
        .hold_addr            (hold_addr),
        .ack_sent_valid       (launch_ack_valid),
        .ack_sent_session     (launch_ack_session),
        .ack_sent_value       (launch_ack_value),
        .st_rd_session        (launch_st_session),
        .st_state             (launch_st_state),
        .st_closing           (launch_st_closing),
        .st_credit            (launch_st_credit),
        .st_eff_mss           (launch_st_eff_mss),
        .st_snd_nxt           (launch_st_snd_nxt),
        .st_rcv_nxt           (launch_st_rcv_nxt),
        .st_ws_ok             (launch_st_ws_ok),
        .st_rcv_wnd           (launch_st_rcv_wnd),
        .st_syn_wnd           (launch_st_syn_wnd),
        .st_ip_sum            (launch_st_ip_sum),
        .st_tcp_sum           (launch_st_tcp_sum),
        .nxt_wr_valid         (nxt_wr_valid),
        .nxt_wr_session       (nxt_wr_session),
        .nxt_wr_value         (nxt_wr_value),
        .nxt_wr_fin           (nxt_wr_fin),
        .tap_valid            (tap_valid),
        .tap_session          (tap_session),
        .tap_seq              (tap_seq),
        .tap_data             (tap_data),
        .tap_keep             (tap_keep),
        .tap_first            (tap_first),
        .tap_last             (tap_last),
        .tap_commit           (tap_commit),
        .s_fin_req_valid      (fin_req_valid),
        .s_fin_req_ready      (fin_req_ready),
        .s_fin_req_session    (fin_req_session),
        .fin_done_valid       (fin_done_valid),
        .fin_done_session     (fin_done_session),
        .reset_valid          (reset_valid),
        .reset_session        (reset_session),
        .inflight_valid       (inflight_valid),
        .inflight_session     (inflight_session),
        .field_drop           (field_drop),
        .decision_drop        (decision_drop)
    );

    coa_rtx #(
        .SESSION_WIDTH(SESSION_WIDTH),
        .RING_WIDTH   (RING_WIDTH)
    ) u_rtx (
        .clk             (clk),
        .rst             (rst),
        .tap_valid       (tap_valid),
        .tap_session     (tap_session),
        .tap_seq         (tap_seq),
        .tap_data        (tap_data),
        .tap_keep        (tap_keep),
        .tap_first       (tap_first),
        .tap_last        (tap_last),
        .tap_commit      (tap_commit),
        .s_host_valid    (ring_host_valid),
        .s_host_ready    (ring_host_ready),
        .s_host_addr     (ring_host_addr),
        .s_host_rsp_valid(ring_host_rsp_valid),
        .s_host_rsp_data (ring_host_rsp_data),
        .st_rd_session   (rtx_st_session),
        .st_state        (rtx_st_state),
        .st_snd_una      (rtx_st_snd_una),
        .st_snd_nxt      (rtx_st_snd_nxt),
        .st_fin_sent     (rtx_st_fin_sent),
        .st_eff_mss      (rtx_st_eff_mss),
        .st_rcv_nxt      (rtx_st_rcv_nxt),
        .st_rcv_wnd      (rtx_st_rcv_wnd),
        .st_syn_wnd      (rtx_st_syn_wnd),
        .st_ws_ok        (rtx_st_ws_ok),
        .st_ip_sum       (rtx_st_ip_sum),
        .st_tcp_sum      (rtx_st_tcp_sum),
        .st_snd_wnd      (rtx_st_snd_wnd),
        .rto_valid       (rto_valid),
        .rto_session     (rto_session),
        .seg_valid       (seg_valid),
        .seg_session     (seg_session),
        .seg_una_en      (seg_una_en),
        .seg_una         (seg_una),
        .seg_dup_third   (seg_dup_third),
        .init_valid      (init_valid),
        .init_session    (init_session),
        .init_isn        (init_isn),
        .reset_valid     (reset_valid),
        .reset_session   (reset_session),
        .state_wr_valid  (state_wr_valid),
        .state_wr_session(state_wr_session),
        .state_wr_state  (state_wr_state),
        .cfg_bg_cap      (cfg_bg_cap),
        .m_hdr_rd_en     (rtx_hdr_rd_en),
        .m_hdr_rd_addr   (rtx_hdr_rd_addr),
        .m_hdr_rd_grant  (rtx_hdr_rd_grant),
        .m_hdr_rd_data   (rtx_hdr_rd_data),
        .m_rtx_tdata     (rtx_tdata),
        .m_rtx_tkeep     (rtx_tkeep),
        .m_rtx_tvalid    (rtx_tvalid),
        .m_rtx_tready    (rtx_tready),
        .m_rtx_tlast     (rtx_tlast),
        .m_rtx_tuser     (rtx_tuser),
        .req_valid       (rtx_req_valid),
        .req_session     (rtx_req_session),
        .req_type        (rtx_req_type),
        .sent_valid      (rtx_sent_valid),
        .sent_session    (rtx_sent_session),
        .fast_valid      (rtx_fast_valid),
        .fast_session    (rtx_fast_session),
        .ack_sent_valid  (rtx_ack_valid),
        .ack_sent_session(rtx_ack_session),
        .ack_sent_value  (rtx_ack_value),
        .offer_valid     (rtx_offer_valid),
        .offer_session   (rtx_offer_session)
    );

    coa_timer_wheel #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_timer_wheel (
        .clk                   (clk),
        .rst                   (rst),
        .cfg_tick_increment    (cfg_tick_increment),
        .cfg_tick_modulus      (cfg_tick_modulus),
        .cfg_rto_min           (cfg_rto_min),
        .cfg_rto_max           (cfg_rto_max),
        .cfg_rto_initial       (cfg_rto_initial),
        .cfg_retry_limit       (cfg_retry_limit),
        .cfg_delack_time       (cfg_delack_time),
        .cfg_keepalive_idle    (cfg_keepalive_idle),
        .cfg_keepalive_interval(cfg_keepalive_interval),
        .cfg_keepalive_count   (cfg_keepalive_count),
        .cfg_time_wait         (cfg_time_wait),
        .time_now              (time_now),
        .st_rd_session         (tmr_st_session),
        .st_state              (tmr_st_state),
        .st_snd_una            (tmr_st_snd_una),
        .st_snd_nxt            (tmr_st_snd_nxt),
        .st_credit             (tmr_st_credit),
        .st_eff_mss            (tmr_st_eff_mss),
        .st_fin_sent           (tmr_st_fin_sent),
        .st_wnd_zero           (tmr_st_wnd_zero),
        .init_valid            (init_valid),
        .init_session          (init_session),
        .state_wr_valid        (state_wr_valid),
        .state_wr_session      (state_wr_session),
        .state_wr_state        (state_wr_state),
        .nxt_wr_valid          (nxt_wr_valid),
        .nxt_wr_session        (nxt_wr_session),
        .nxt_wr_value          (nxt_wr_value),
        .seg_valid             (seg_valid),
        .seg_session           (seg_session),
        .seg_una_en            (seg_una_en),
        .seg_una               (seg_una),
        .seg_ack_delay         (seg_ack_delay),
        .seg_ack_full          (seg_ack_full),
        .seg_rcv_nxt           (seg_rcv_nxt),
        .seg_fin               (seg_fin),
        .rtx_sent_valid        (rtx_sent_valid),
        .rtx_sent_session      (rtx_sent_session),
        .launch_ack_valid      (launch_ack_valid),
        .launch_ack_session    (launch_ack_session),
        .launch_ack_value      (launch_ack_value),
        .arb_ack_valid         (arb_ack_valid),
        .arb_ack_session       (arb_ack_session),
        .arb_ack_value         (arb_ack_value),
        .rtx_ack_valid         (rtx_ack_valid),
        .rtx_ack_session       (rtx_ack_session),
        .rtx_ack_value         (rtx_ack_value),
        .result_valid          (result_valid),
        .result_code           (result_code),
        .result_session        (result_session),
        .rto_valid             (rto_valid),
        .rto_session           (rto_session),
        .req_valid             (tmr_req_valid),
        .req_session           (tmr_req_session),
        .req_type              (tmr_req_type),
        .expire_valid          (expire_valid),
        .expire_session        (expire_session),
        .expire_code           (expire_code)
    );

    coa_tx_arbiter #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_tx_arbiter (
        .clk             (clk),
        .rst             (rst),
        .s_order_tdata   (order_tdata),
        .s_order_tkeep   (order_tkeep),
        .s_order_tvalid  (order_tvalid),
        .s_order_tready  (order_tready),
        .s_order_tlast   (order_tlast),
        .s_order_tuser   (order_tuser),
        .order_wait      (order_wait),
        .order_checked   (order_checked),
        .s_rtx_tdata     (rtx_tdata),
        .s_rtx_tkeep     (rtx_tkeep),
        .s_rtx_tvalid    (rtx_tvalid),
        .s_rtx_tready    (rtx_tready),
        .s_rtx_tlast     (rtx_tlast),
        .s_rtx_tuser     (rtx_tuser),
        .m_axis_tx_tdata (m_axis_tx_tdata),
        .m_axis_tx_tkeep (m_axis_tx_tkeep),
        .m_axis_tx_tvalid(m_axis_tx_tvalid),
        .m_axis_tx_tready(m_axis_tx_tready),
        .m_axis_tx_tlast (m_axis_tx_tlast),
        .m_axis_tx_tuser (m_axis_tx_tuser),
        .ctl_req_valid   (ctl_req_valid),
        .ctl_req_session (ctl_req_session),
        .ctl_req_type    (ctl_req_type),
        .rx_req_valid    (rx_req_valid),
        .rx_req_session  (rx_req_session),
        .rx_req_type     (rx_req_type),
        .rx_req_seq_valid(rx_req_seq_valid),
        .rx_req_seq      (rx_req_seq),
        .tmr_req_valid   (tmr_req_valid),
        .tmr_req_session (tmr_req_session),
        .tmr_req_type    (tmr_req_type),
        .rtx_req_valid   (rtx_req_valid),
        .rtx_req_session (rtx_req_session),
        .rtx_req_type    (rtx_req_type),
        .reset_valid     (reset_valid),
        .reset_session   (reset_session),
        .pending         (bg_pending),
        .ack_sent_valid  (arb_ack_valid),
        .ack_sent_session(arb_ack_session),
        .ack_sent_value  (arb_ack_value),
        .st_rd_session   (arb_st_session),
        .st_snd_una      (arb_st_snd_una),
        .st_snd_nxt      (arb_st_snd_nxt),
        .st_rcv_nxt      (arb_st_rcv_nxt),
        .st_loc_mss      (arb_st_loc_mss),
        .st_rcv_scale    (arb_st_rcv_scale),
        .st_ws_ok        (arb_st_ws_ok),
        .st_rcv_wnd      (arb_st_rcv_wnd),
        .st_syn_wnd      (arb_st_syn_wnd),
        .st_ip_sum       (arb_st_ip_sum),
        .st_tcp_sum      (arb_st_tcp_sum),
        .nxt_wr_valid    (nxt_wr_valid),
        .nxt_wr_session  (nxt_wr_session),
        .nxt_wr_value    (nxt_wr_value),
        .m_hdr_rd_en     (arb_hdr_rd_en),
        .m_hdr_rd_addr   (arb_hdr_rd_addr),
        .m_hdr_rd_grant  (arb_hdr_rd_grant),
        .m_hdr_rd_data   (arb_hdr_rd_data),
        .cfg_bg_cap      (cfg_bg_cap)
    );

    coa_rx_parser #(
        .SESSION_WIDTH(SESSION_WIDTH),
        .RING_WIDTH   (RING_WIDTH)
    ) u_rx_parser (
        .clk               (clk),
        .rst               (rst),
        .s_axis_rx_tdata   (s_axis_rx_tdata),
        .s_axis_rx_tkeep   (s_axis_rx_tkeep),
        .s_axis_rx_tvalid  (s_axis_rx_tvalid),
        .s_axis_rx_tready  (s_axis_rx_tready),
        .s_axis_rx_tlast   (s_axis_rx_tlast),
        .s_axis_rx_tuser   (s_axis_rx_tuser),
        .m_axis_host_tdata (m_axis_host_tdata),
        .m_axis_host_tkeep (m_axis_host_tkeep),
        .m_axis_host_tvalid(m_axis_host_tvalid),
        .m_axis_host_tready(m_axis_host_tready),
        .m_axis_host_tlast (m_axis_host_tlast),
        .m_axis_host_tdest (m_axis_host_tdest),
        .cfg_local_mac     (cfg_local_mac),
        .cfg_local_ip      (cfg_local_ip),
        .cam_wr_valid      (cam_wr_valid),
        .cam_wr_session    (cam_wr_session),
        .cam_wr_enable     (cam_wr_enable),
        .cam_wr_remote_ip  (cam_wr_remote_ip),
        .cam_wr_remote_port(cam_wr_remote_port),
        .cam_wr_local_port (cam_wr_local_port),
        .st_rd_session     (rx_st_session),
        .st_state          (rx_st_state),
        .st_snd_una        (rx_st_snd_una),
        .st_snd_nxt        (rx_st_snd_nxt),
        .st_snd_wnd        (rx_st_snd_wnd),
        .st_wl1            (rx_st_wl1),
        .st_wl2            (rx_st_wl2),
        .st_rcv_nxt        (rx_st_rcv_nxt),
        .st_dup_count      (rx_st_dup_count),
        .st_loc_mss        (rx_st_loc_mss),
        .st_ws_ok          (rx_st_ws_ok),
        .st_peer_scale     (rx_st_peer_scale),
        .st_rcv_scale      (rx_st_rcv_scale),
        .st_rcv_wnd        (rx_st_rcv_wnd),
        .st_syn_wnd        (rx_st_syn_wnd),
        .st_fin_sent       (rx_st_fin_sent),
        .rx_wr_valid       (rx_wr_valid),
        .rx_wr_session     (rx_wr_session),
        .rx_wr_una_en      (rx_wr_una_en),
        .rx_wr_una         (rx_wr_una),
        .rx_wr_wnd_en      (rx_wr_wnd_en),
        .rx_wr_wnd         (rx_wr_wnd),
        .rx_wr_wl1         (rx_wr_wl1),
        .rx_wr_wl2         (rx_wr_wl2),
        .rx_wr_re_en       (rx_wr_re_en),
        .rx_wr_re          (rx_wr_re),
        .rx_wr_rcv_nxt_en  (rx_wr_rcv_nxt_en),
        .rx_wr_rcv_nxt     (rx_wr_rcv_nxt),
        .rx_wr_dup_en      (rx_wr_dup_en),
        .rx_wr_dup         (rx_wr_dup),
        .rx_wr_opt_en      (rx_wr_opt_en),
        .rx_wr_eff_mss     (rx_wr_eff_mss),
        .rx_wr_peer_scale  (rx_wr_peer_scale),
        .rx_wr_ws_ok       (rx_wr_ws_ok),
        .nxt_wr_valid      (nxt_wr_valid),
        .nxt_wr_session    (nxt_wr_session),
        .nxt_wr_value      (nxt_wr_value),
        .nxt_wr_fin        (nxt_wr_fin),
        .seg_valid         (seg_valid),
        .seg_session       (seg_session),
        .seg_una_en        (seg_una_en),
        .seg_una           (seg_una),
        .seg_dup           (seg_dup),
        .seg_dup_third     (seg_dup_third),
        .seg_ack_delay     (seg_ack_delay),
        .seg_ack_full      (seg_ack_full),
        .seg_rcv_nxt       (seg_rcv_nxt),
        .seg_delivered     (seg_delivered),
        .seg_fin           (seg_fin),
        .ev_valid          (ev_valid),
        .ev_session        (ev_session),
        .ev_code           (ev_code),
        .req_valid         (rx_req_valid),
        .req_session       (rx_req_session),
        .req_type          (rx_req_type),
        .req_seq_valid     (rx_req_seq_valid),
        .req_seq           (rx_req_seq),
        .drop_valid        (drop_valid),
        .drop_reason       (drop_reason),
        .drop_session_valid(drop_session_valid),
        .drop_session      (drop_session)
    );

    coa_ctrl #(
        .SESSION_WIDTH (SESSION_WIDTH),
        .TEMPLATE_WIDTH(TEMPLATE_WIDTH),
        .RING_WIDTH    (RING_WIDTH)
    ) u_ctrl (
        .clk                   (clk),
        .rst                   (rst),
        .s_axil_awaddr         (s_axil_awaddr),
        .s_axil_awvalid        (s_axil_awvalid),
        .s_axil_awready        (s_axil_awready),
        .s_axil_wdata          (s_axil_wdata),
        .s_axil_wstrb          (s_axil_wstrb),
        .s_axil_wvalid         (s_axil_wvalid),
        .s_axil_wready         (s_axil_wready),
        .s_axil_bresp          (s_axil_bresp),
        .s_axil_bvalid         (s_axil_bvalid),
        .s_axil_bready         (s_axil_bready),
        .s_axil_araddr         (s_axil_araddr),
        .s_axil_arvalid        (s_axil_arvalid),
        .s_axil_arready        (s_axil_arready),
        .s_axil_rdata          (s_axil_rdata),
        .s_axil_rresp          (s_axil_rresp),
        .s_axil_rvalid         (s_axil_rvalid),
        .s_axil_rready         (s_axil_rready),
        .irq                   (irq),
        .cfg_local_mac         (cfg_local_mac),
        .cfg_local_ip          (cfg_local_ip),
        .cfg_bg_cap            (cfg_bg_cap),
        .cfg_tick_increment    (cfg_tick_increment),
        .cfg_tick_modulus      (cfg_tick_modulus),
        .cfg_rto_min           (cfg_rto_min),
        .cfg_rto_max           (cfg_rto_max),
        .cfg_rto_initial       (cfg_rto_initial),
        .cfg_retry_limit       (cfg_retry_limit),
        .cfg_delack_time       (cfg_delack_time),
        .cfg_keepalive_idle    (cfg_keepalive_idle),
        .cfg_keepalive_interval(cfg_keepalive_interval),
        .cfg_keepalive_count   (cfg_keepalive_count),
        .cfg_time_wait         (cfg_time_wait),
        .time_now              (time_now),
        .expire_valid          (expire_valid),
        .expire_session        (expire_session),
        .expire_code           (expire_code),
        .rto_valid             (rto_valid),
        .rto_session           (rto_session),
        .rtx_sent_valid        (rtx_sent_valid),
        .rtx_sent_session      (rtx_sent_session),
        .rtx_fast_valid        (rtx_fast_valid),
        .rtx_fast_session      (rtx_fast_session),
        .rtx_offer_valid       (rtx_offer_valid),
        .rtx_offer_session     (rtx_offer_session),
        .seg_valid             (seg_valid),
        .seg_session           (seg_session),
        .seg_dup               (seg_dup),
        .seg_delivered         (seg_delivered),
        .result_length         (result_length),
        .result_order_forced   (result_order_forced),
        .st_rd_session         (ctrl_st_session),
        .st_state              (ctrl_st_state),
        .st_closing            (ctrl_st_closing),
        .st_snd_una            (ctrl_st_snd_una),
        .st_snd_nxt            (ctrl_st_snd_nxt),
        .st_re                 (ctrl_st_re),
        .st_rcv_nxt            (ctrl_st_rcv_nxt),
        .st_ws_ok              (ctrl_st_ws_ok),
        .st_peer_scale         (ctrl_st_peer_scale),
        .st_eff_mss            (ctrl_st_eff_mss),
        .st_credit             (ctrl_st_credit),
        .init_valid            (init_valid),
        .init_session          (init_session),
        .init_isn              (init_isn),
        .init_loc_mss          (init_loc_mss),
        .init_rcv_scale        (init_rcv_scale),
        .init_rcv_wnd          (init_rcv_wnd),
        .init_syn_wnd          (init_syn_wnd),
        .init_ip_sum           (init_ip_sum),
        .init_tcp_sum          (init_tcp_sum),
        .state_wr_valid        (state_wr_valid),
        .state_wr_session      (state_wr_session),
        .state_wr_state        (state_wr_state),
        .state_wr_closing      (state_wr_closing),
        .cam_wr_valid          (cam_wr_valid),
        .cam_wr_session        (cam_wr_session),
        .cam_wr_enable         (cam_wr_enable),
        .cam_wr_remote_ip      (cam_wr_remote_ip),
        .cam_wr_remote_port    (cam_wr_remote_port),
        .cam_wr_local_port     (cam_wr_local_port),
        .ev_valid              (ev_valid),
        .ev_session            (ev_session),
        .ev_code               (ev_code),
        .drop_valid            (drop_valid),
        .drop_reason           (drop_reason),
        .drop_session_valid    (drop_session_valid),
        .drop_session          (drop_session),
        .m_fin_req_valid       (fin_req_valid),
        .m_fin_req_ready       (fin_req_ready),
        .m_fin_req_session     (fin_req_session),
        .fin_done_valid        (fin_done_valid),
        .fin_done_session      (fin_done_session),
        .reset_valid           (reset_valid),
        .reset_session         (reset_session),
        .inflight_valid        (inflight_valid),
        .inflight_session      (inflight_session),
        .field_drop            (field_drop),
        .decision_drop         (decision_drop),
        .result_valid          (result_valid),
        .result_code           (result_code),
        .result_session        (result_session),
        .req_valid             (ctl_req_valid),
        .req_session           (ctl_req_session),
        .req_type              (ctl_req_type),
        .bg_pending            (bg_pending),
        .m_hdr_wr_valid        (hdr_wr_valid),
        .m_hdr_wr_ready        (hdr_wr_ready),
        .m_hdr_wr_addr         (hdr_wr_addr),
        .m_hdr_wr_data         (hdr_wr_data),
        .m_tpl_valid           (tpl_host_valid),
        .m_tpl_ready           (tpl_host_ready),
        .m_tpl_write           (tpl_host_write),
        .m_tpl_desc            (tpl_host_desc),
        .m_tpl_addr            (tpl_host_addr),
        .m_tpl_wdata           (tpl_host_wdata),
        .m_tpl_rsp_valid       (tpl_host_rsp_valid),
        .m_tpl_rsp_data        (tpl_host_rsp_data),
        .m_tpl_rsp_error       (tpl_host_rsp_error),
        .m_ring_valid          (ring_host_valid),
        .m_ring_ready          (ring_host_ready),
        .m_ring_addr           (ring_host_addr),
        .m_ring_rsp_valid      (ring_host_rsp_valid),
        .m_ring_rsp_data       (ring_host_rsp_data)
    );

endmodule

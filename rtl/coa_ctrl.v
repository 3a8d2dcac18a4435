// Coari-TOE control

module coa_ctrl #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5,
    parameter RING_WIDTH     = 13
) (
    input wire clk,
    input wire rst,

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
    output wire irq,

    // Global configuration
    output wire [47:0] cfg_local_mac,
    output wire [31:0] cfg_local_ip,
    output wire [10:0] cfg_bg_cap,

    // Timer configuration
    output wire [15:0] cfg_tick_increment,
    output wire [15:0] cfg_tick_modulus,
    output wire [19:0] cfg_rto_min,
    output wire [19:0] cfg_rto_max,
    output wire [19:0] cfg_rto_initial,
    output wire [ 7:0] cfg_retry_limit,
    output wire [15:0] cfg_delack_time,
    output wire [31:0] cfg_keepalive_idle,
    output wire [31:0] cfg_keepalive_interval,
    output wire [ 7:0] cfg_keepalive_count,
    output wire [31:0] cfg_time_wait,
    input  wire [31:0] time_now,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [              3:0] st_state,
    input  wire                     st_closing,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             31:0] st_re,
    input  wire [             31:0] st_rcv_nxt,
    input  wire                     st_ws_ok,
    input  wire [              3:0] st_peer_scale,
    input  wire [             10:0] st_eff_mss,
    input  wire [             13:0] st_credit,
    output wire                     init_valid,
    output wire [SESSION_WIDTH-1:0] init_session,
    output wire [             31:0] init_isn,
    output wire [             10:0] init_loc_mss,
    output wire [              3:0] init_rcv_scale,
    output wire [             15:0] init_rcv_wnd,
    output wire [             15:0] init_syn_wnd,
    output wire [             15:0] init_ip_sum,
    output wire [             15:0] init_tcp_sum,
    output wire                     state_wr_valid,
    output wire [SESSION_WIDTH-1:0] state_wr_session,
    output wire [              3:0] state_wr_state,
    output wire                     state_wr_closing,

    // Receive lookup key
    output wire                     cam_wr_valid,
    output wire [SESSION_WIDTH-1:0] cam_wr_session,
    output wire                     cam_wr_enable,
    output wire [             31:0] cam_wr_remote_ip,
    output wire [             15:0] cam_wr_remote_port,
    output wire [             15:0] cam_wr_local_port,

    // Parser events, segments and drops
    input wire                     ev_valid,
    input wire [SESSION_WIDTH-1:0] ev_session,
    input wire [              2:0] ev_code,
    input wire                     drop_valid,
    input wire [              3:0] drop_reason,
    input wire                     drop_session_valid,
    input wire [SESSION_WIDTH-1:0] drop_session,
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_dup,
    input wire [             10:0] seg_delivered,

    // Launch
    output wire                       m_fin_req_valid,
    input  wire                       m_fin_req_ready,
    output wire [  SESSION_WIDTH-1:0] m_fin_req_session,
    input  wire                       fin_done_valid,
    input  wire [  SESSION_WIDTH-1:0] fin_done_session,
    output wire                       reset_valid,
    output wire [  SESSION_WIDTH-1:0] reset_session,
    input  wire [                1:0] inflight_valid,
    input  wire [2*SESSION_WIDTH-1:0] inflight_session,
    input  wire                       field_drop,
    input  wire                       decision_drop,
    input  wire                       result_valid,
    input  wire [                3:0] result_code,
    input  wire [  SESSION_WIDTH-1:0] result_session,
    input  wire [                8:0] result_length,
    input  wire                       result_order_forced,

    // Retransmission and timers
    input wire                     rtx_sent_valid,
    input wire [SESSION_WIDTH-1:0] rtx_sent_session,
    input wire                     rtx_fast_valid,
    input wire [SESSION_WIDTH-1:0] rtx_fast_session,
    input wire                     rtx_offer_valid,
    input wire [SESSION_WIDTH-1:0] rtx_offer_session,
    input wire                     rto_valid,
    input wire [SESSION_WIDTH-1:0] rto_session,
    input wire                     expire_valid,
    input wire [SESSION_WIDTH-1:0] expire_session,
    input wire [              1:0] expire_code,

    // Control frame requests
    output wire                          req_valid,
    output wire [     SESSION_WIDTH-1:0] req_session,
    output wire [                   2:0] req_type,
    input  wire [(1<<SESSION_WIDTH)-1:0] bg_pending,

    // Header template writes
    output wire                     m_hdr_wr_valid,
    input  wire                     m_hdr_wr_ready,
    output wire [SESSION_WIDTH+3:0] m_hdr_wr_addr,
    output wire [             31:0] m_hdr_wr_data,

    // Template store host access
    output wire                                    m_tpl_valid,
    input  wire                                    m_tpl_ready,
    output wire                                    m_tpl_write,
    output wire                                    m_tpl_desc,
    output wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] m_tpl_addr,
    output wire [                            31:0] m_tpl_wdata,
    input  wire                                    m_tpl_rsp_valid,
    input  wire [                            31:0] m_tpl_rsp_data,
    input  wire                                    m_tpl_rsp_error,

    // Ring host access
    output wire                                m_ring_valid,
    input  wire                                m_ring_ready,
    output wire [SESSION_WIDTH+RING_WIDTH-3:0] m_ring_addr,
    input  wire                                m_ring_rsp_valid,
    input  wire [                        31:0] m_ring_rsp_data
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;

    // Between registers and commands
    wire command_start;
    wire [3:0] command_code;
    wire [5:0] command_session;
    wire busy;
    wire [3:0] command_result;
    wire status_request;
    wire [SW-1:0] status_session;
    wire status_take;
    wire [3:0] present_state;
    wire present_closing;
    wire [5:0] error_enable;
    wire [4:0] event_enable;
    wire [47:0] open_remote_mac;
    wire [31:0] open_remote_ip;
    wire [15:0] open_remote_port;
    wire [15:0] open_local_port;
    wire [10:0] open_mss;
    wire [29:0] open_window;
    wire [3:0] open_scale;
    wire [31:0] open_isn;

    // Between registers and counters
    wire counter_valid;
    wire counter_write;
    wire [20:2] counter_addr;
    wire [5:0] counter_wdata;
    wire counter_done;
    wire [31:0] counter_rdata;

    // Session events
    wire note_valid;
    wire [SW-1:0] note_session;
    wire [4:0] note_events;
    wire [3:0] note_last_error;

    coa_ctrl_regs #(
        .SESSION_WIDTH (SESSION_WIDTH),
        .TEMPLATE_WIDTH(TEMPLATE_WIDTH),
        .RING_WIDTH    (RING_WIDTH)
    ) u_regs (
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
        .error_enable          (error_enable),
        .event_enable          (event_enable),
        .open_remote_mac       (open_remote_mac),
        .open_remote_ip        (open_remote_ip),
        .open_remote_port      (open_remote_port),
        .open_local_port       (open_local_port),
        .open_mss              (open_mss),
        .open_window           (open_window),
        .open_scale            (open_scale),
        .open_isn              (open_isn),
        .command_start         (command_start),
        .command_code          (command_code),
        .command_session       (command_session),
        .busy                  (busy),
        .command_result        (command_result),
        .m_status_request      (status_request),
        .m_status_session      (status_session),
        .m_status_take         (status_take),
        .present_state         (present_state),
        .present_closing       (present_closing),
        .st_snd_una            (st_snd_una),
        .st_snd_nxt            (st_snd_nxt),
        .st_re                 (st_re),
        .st_rcv_nxt            (st_rcv_nxt),
        .st_ws_ok              (st_ws_ok),
        .st_peer_scale         (st_peer_scale),
        .st_eff_mss            (st_eff_mss),
        .st_credit             (st_credit),
        .m_counter_valid       (counter_valid),
        .m_counter_write       (counter_write),
        .m_counter_addr        (counter_addr),
        .m_counter_wdata       (counter_wdata),
        .m_counter_done        (counter_done),
        .m_counter_rdata       (counter_rdata),
        .m_tpl_valid           (m_tpl_valid),
        .m_tpl_ready           (m_tpl_ready),
        .m_tpl_write           (m_tpl_write),
        .m_tpl_desc            (m_tpl_desc),
        .m_tpl_addr            (m_tpl_addr),
        .m_tpl_wdata           (m_tpl_wdata),
        .m_tpl_rsp_valid       (m_tpl_rsp_valid),
        .m_tpl_rsp_data        (m_tpl_rsp_data),
        .m_tpl_rsp_error       (m_tpl_rsp_error),
        .m_ring_valid          (m_ring_valid),
        .m_ring_ready          (m_ring_ready),
        .m_ring_addr           (m_ring_addr),
        .m_ring_rsp_valid      (m_ring_rsp_valid),
        .m_ring_rsp_data       (m_ring_rsp_data)
    );

    coa_ctrl_cmd #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_cmd (
        .clk              (clk),
        .rst              (rst),
        .command_start    (command_start),
        .command_code     (command_code),
        .command_session  (command_session),
        .busy             (busy),
        .command_result   (command_result),
        .local_mac        (cfg_local_mac),
        .local_ip         (cfg_local_ip),
        .open_remote_mac  (open_remote_mac),
        .open_remote_ip   (open_remote_ip),
        .open_remote_port (open_remote_port),
        .open_local_port  (open_local_port),
        .open_mss         (open_mss),
        .open_window      (open_window),
        .open_scale       (open_scale),
        .open_isn         (open_isn),
        .s_status_request (status_request),
        .s_status_session (status_session),
        .s_status_take    (status_take),
        .present_state    (present_state),
        .present_closing  (present_closing),
        .st_rd_session    (st_rd_session),
        .st_rd_state      (st_state),
        .st_rd_closing    (st_closing),
        .init_valid       (init_valid),
        .init_session     (init_session),
        .init_isn         (init_isn),
        .init_loc_mss     (init_loc_mss),
        .init_rcv_scale   (init_rcv_scale),
        .init_rcv_wnd     (init_rcv_wnd),
        .init_syn_wnd     (init_syn_wnd),
        .init_ip_sum      (init_ip_sum),
        .init_tcp_sum     (init_tcp_sum),
        .state_wr_valid   (state_wr_valid),
        .state_wr_session (state_wr_session),
        .state_wr_state   (state_wr_state),
        .state_wr_closing (state_wr_closing),
        .cam_wr_valid     (cam_wr_valid),
        .cam_wr_session   (cam_wr_session),
        .cam_wr_enable    (cam_wr_enable),
        .ev_valid         (ev_valid),
        .ev_session       (ev_session),
        .ev_code          (ev_code),
        .expire_valid     (expire_valid),
        .expire_session   (expire_session),
        .expire_code      (expire_code),
        .m_fin_req_valid  (m_fin_req_valid),
        .m_fin_req_ready  (m_fin_req_ready),
        .m_fin_req_session(m_fin_req_session),
        .fin_done_valid   (fin_done_valid),
        .fin_done_session (fin_done_session),
        .reset_valid      (reset_valid),
        .reset_session    (reset_session),
        .inflight_valid   (inflight_valid),
        .inflight_session (inflight_session),
        .rtx_offer_valid  (rtx_offer_valid),
        .rtx_offer_session(rtx_offer_session),
        .req_valid        (req_valid),
        .req_session      (req_session),
        .req_type         (req_type),
        .bg_pending       (bg_pending),
        .m_hdr_wr_valid   (m_hdr_wr_valid),
        .m_hdr_wr_ready   (m_hdr_wr_ready),
        .m_hdr_wr_addr    (m_hdr_wr_addr),
        .m_hdr_wr_data    (m_hdr_wr_data),
        .note_valid       (note_valid),
        .note_session     (note_session),
        .note_events      (note_events),
        .note_last_error  (note_last_error)
    );

    coa_ctrl_counters #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_counters (
        .clk                (clk),
        .rst                (rst),
        .result_valid       (result_valid),
        .result_code        (result_code),
        .result_session     (result_session),
        .result_length      (result_length),
        .result_order_forced(result_order_forced),
        .field_drop         (field_drop),
        .decision_drop      (decision_drop),
        .seg_valid          (seg_valid),
        .seg_session        (seg_session),
        .seg_dup            (seg_dup),
        .seg_delivered      (seg_delivered),
        .drop_valid         (drop_valid),
        .drop_reason        (drop_reason),
        .drop_session_valid (drop_session_valid),
        .drop_session       (drop_session),
        .rtx_sent_valid     (rtx_sent_valid),
        .rtx_sent_session   (rtx_sent_session),
        .rtx_fast_valid     (rtx_fast_valid),
        .rtx_fast_session   (rtx_fast_session),
        .rto_valid          (rto_valid),
        .rto_session        (rto_session),
        .expire_valid       (expire_valid),
        .expire_session     (expire_session),
        .expire_code        (expire_code),
        .note_valid         (note_valid),
        .note_session       (note_session),
        .note_events        (note_events),
        .note_last_error    (note_last_error),
        .error_enable       (error_enable),
        .event_enable       (event_enable),
        .s_host_valid       (counter_valid),
        .s_host_write       (counter_write),
        .s_host_addr        (counter_addr),
        .s_host_wdata       (counter_wdata),
        .s_host_done        (counter_done),
        .s_host_rdata       (counter_rdata),
        .irq                (irq)
    );

    assign cam_wr_remote_ip   = open_remote_ip;
    assign cam_wr_remote_port = open_remote_port;
    assign cam_wr_local_port  = open_local_port;

endmodule

// Session table checker

module coa_session_table_checker #(
    parameter SESSION_WIDTH = 6,
    parameter RING_WIDTH    = 13
) (
    clk,
    rst,
    nxt_wr_valid,
    nxt_wr_session,
    rx_wr_valid,
    rx_wr_session,
    rx_wr_re_en,
    init_valid,
    init_session,
    rtx_rd_session,
    rtx_rd_state,
    rtx_rd_snd_una,
    rtx_rd_snd_nxt,
    rtx_rd_fin_sent,
    rtx_rd_eff_mss,
    rtx_rd_rcv_nxt,
    rtx_rd_rcv_wnd,
    rtx_rd_syn_wnd,
    rtx_rd_ws_ok,
    rtx_rd_ip_sum,
    rtx_rd_tcp_sum,
    tmr_rd_session,
    tmr_rd_state,
    tmr_rd_snd_una,
    tmr_rd_snd_nxt,
    tmr_rd_credit,
    tmr_rd_eff_mss,
    tmr_rd_fin_sent,
    entries
);

    `include "coa_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [31:0] RING_BYTES = 32'd1 << RING_WIDTH;

    input wire clk;
    input wire rst;
    input wire nxt_wr_valid;
    input wire [SESSION_WIDTH-1:0] nxt_wr_session;
    input wire rx_wr_valid;
    input wire [SESSION_WIDTH-1:0] rx_wr_session;
    input wire rx_wr_re_en;
    input wire init_valid;
    input wire [SESSION_WIDTH-1:0] init_session;
    input wire [SESSION_WIDTH-1:0] rtx_rd_session;
    input wire [3:0] rtx_rd_state;
    input wire [31:0] rtx_rd_snd_una;
    input wire [31:0] rtx_rd_snd_nxt;
    input wire rtx_rd_fin_sent;
    input wire [10:0] rtx_rd_eff_mss;
    input wire [31:0] rtx_rd_rcv_nxt;
    input wire [15:0] rtx_rd_rcv_wnd;
    input wire [15:0] rtx_rd_syn_wnd;
    input wire rtx_rd_ws_ok;
    input wire [15:0] rtx_rd_ip_sum;
    input wire [15:0] rtx_rd_tcp_sum;
    input wire [SESSION_WIDTH-1:0] tmr_rd_session;
    input wire [3:0] tmr_rd_state;
    input wire [31:0] tmr_rd_snd_una;
    input wire [31:0] tmr_rd_snd_nxt;
    input wire [13:0] tmr_rd_credit;
    input wire [10:0] tmr_rd_eff_mss;
    input wire tmr_rd_fin_sent;
    input wire [ENTRY_WIDTH-1:0] entries[0:SESSIONS-1];

    wire [ENTRY_WIDTH-1:0] rtx_entry = entries[rtx_rd_session];
    wire [ENTRY_WIDTH-1:0] tmr_entry = entries[tmr_rd_session];

    reg [SESSIONS-1:0] written_reg;
    reg [SESSIONS-1:0] opened_reg;

    // Track sessions whose RE and SND.NXT have been written since reset
    always @(posedge clk) begin
        if (rst) begin
            written_reg <= {SESSIONS{1'b0}};
            opened_reg  <= {SESSIONS{1'b0}};
        end else begin
            if (init_valid) begin
                written_reg[init_session] <= 1'b1;
                opened_reg[init_session]  <= 1'b1;
            end
            if (nxt_wr_valid) begin
                written_reg[nxt_wr_session] <= 1'b1;
            end
            if (rx_wr_valid && rx_wr_re_en) begin
                written_reg[rx_wr_session] <= 1'b1;
            end
        end
    end

    // Control opens only a session that no other writer touches
    init_alone_nxt :
    assert property (@(posedge clk) disable iff (rst)
        init_valid && nxt_wr_valid |-> init_session != nxt_wr_session);
    init_alone_rx :
    assert property (@(posedge clk) disable iff (rst)
        init_valid && rx_wr_valid |-> init_session != rx_wr_session);

    // Show the addressed entry's fields on the narrow ports
    rtx_fields_match :
    assert property (@(posedge clk) disable iff (rst)
        {rtx_rd_state, rtx_rd_snd_una, rtx_rd_snd_nxt, rtx_rd_fin_sent, rtx_rd_eff_mss,
         rtx_rd_rcv_nxt, rtx_rd_rcv_wnd, rtx_rd_syn_wnd, rtx_rd_ws_ok, rtx_rd_ip_sum,
         rtx_rd_tcp_sum} == {rtx_entry[ENTRY_STATE+:ENTRY_STATE_W], rtx_entry[ENTRY_SND_UNA+:32],
         rtx_entry[ENTRY_SND_NXT+:32], rtx_entry[ENTRY_FIN_SENT], rtx_entry[ENTRY_EFF_MSS+:ENTRY_MSS_W],
         rtx_entry[ENTRY_RCV_NXT+:32], rtx_entry[ENTRY_RCV_WND+:16], rtx_entry[ENTRY_SYN_WND+:16],
         rtx_entry[ENTRY_WS_OK], rtx_entry[ENTRY_IP_SUM+:16], rtx_entry[ENTRY_TCP_SUM+:16]});
    tmr_fields_match :
    assert property (@(posedge clk) disable iff (rst)
        {tmr_rd_state, tmr_rd_snd_una, tmr_rd_snd_nxt, tmr_rd_credit, tmr_rd_eff_mss,
         tmr_rd_fin_sent} == {tmr_entry[ENTRY_STATE+:ENTRY_STATE_W], tmr_entry[ENTRY_SND_UNA+:32],
         tmr_entry[ENTRY_SND_NXT+:32], tmr_entry[ENTRY_CREDIT+:ENTRY_CREDIT_W],
         tmr_entry[ENTRY_EFF_MSS+:ENTRY_MSS_W], tmr_entry[ENTRY_FIN_SENT]});

    genvar s;
    generate
        for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
            wire [31:0] re = entries[s][ENTRY_RE+:32];
            wire [31:0] snd_nxt = entries[s][ENTRY_SND_NXT+:32];
            wire [ENTRY_CREDIT_W-1:0] credit = entries[s][ENTRY_CREDIT+:ENTRY_CREDIT_W];
            wire [31:0] gap = re - snd_nxt;
            wire [31:0] snd_una = entries[s][ENTRY_SND_UNA+:32];
            wire [31:0] sent = snd_nxt - snd_una;
            wire [31:0] window = re - snd_una;

            credit_in_ring :
            assert property (@(posedge clk) disable iff (rst)
                written_reg[s] |-> {{(32 - ENTRY_CREDIT_W) {1'b0}}, credit} <= RING_BYTES);
            re_not_behind :
            assert property (@(posedge clk) disable iff (rst) written_reg[s] |-> !gap[31]);
            // Hold SND.UNA <= SND.NXT <= SND.UNA + SND.WND, with SND.WND = RE - SND.UNA
            una_not_ahead :
            assert property (@(posedge clk) disable iff (rst) opened_reg[s] |-> !sent[31]);
            nxt_in_window :
            assert property (@(posedge clk) disable iff (rst) opened_reg[s] |-> sent <= window);
            credit_is_gap :
            assert property (@(posedge clk) disable iff (rst)
                written_reg[s] |-> gap == {{(32 - ENTRY_CREDIT_W) {1'b0}}, credit});
        end
    endgenerate

endmodule

bind coa_session_table coa_session_table_checker #(
    .SESSION_WIDTH(SESSION_WIDTH),
    .RING_WIDTH   (RING_WIDTH)
) u_checker (
    .clk            (clk),
    .rst            (rst),
    .nxt_wr_valid   (nxt_wr_valid),
    .nxt_wr_session (nxt_wr_session),
    .rx_wr_valid    (rx_wr_valid),
    .rx_wr_session  (rx_wr_session),
    .rx_wr_re_en    (rx_wr_re_en),
    .init_valid     (init_valid),
    .init_session   (init_session),
    .rtx_rd_session (rtx_rd_session),
    .rtx_rd_state   (rtx_rd_state),
    .rtx_rd_snd_una (rtx_rd_snd_una),
    .rtx_rd_snd_nxt (rtx_rd_snd_nxt),
    .rtx_rd_fin_sent(rtx_rd_fin_sent),
    .rtx_rd_eff_mss (rtx_rd_eff_mss),
    .rtx_rd_rcv_nxt (rtx_rd_rcv_nxt),
    .rtx_rd_rcv_wnd (rtx_rd_rcv_wnd),
    .rtx_rd_syn_wnd (rtx_rd_syn_wnd),
    .rtx_rd_ws_ok   (rtx_rd_ws_ok),
    .rtx_rd_ip_sum  (rtx_rd_ip_sum),
    .rtx_rd_tcp_sum (rtx_rd_tcp_sum),
    .tmr_rd_session (tmr_rd_session),
    .tmr_rd_state   (tmr_rd_state),
    .tmr_rd_snd_una (tmr_rd_snd_una),
    .tmr_rd_snd_nxt (tmr_rd_snd_nxt),
    .tmr_rd_credit  (tmr_rd_credit),
    .tmr_rd_eff_mss (tmr_rd_eff_mss),
    .tmr_rd_fin_sent(tmr_rd_fin_sent),
    .entries        (entries)
);

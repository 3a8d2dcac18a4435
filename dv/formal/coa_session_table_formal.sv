// Session table proof harness

module coa_session_table_formal #(
    parameter SESSION_WIDTH = 1,
    parameter RING_WIDTH    = 12
) (
    input wire clk,
    input wire rst,

    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,
    input wire                     nxt_wr_fin,

    input wire                     rx_wr_valid,
    input wire [SESSION_WIDTH-1:0] rx_wr_session,
    input wire                     rx_wr_una_en,
    input wire [             31:0] rx_wr_una,
    input wire                     rx_wr_wnd_en,
    input wire [             31:0] rx_wr_wnd,
    input wire [             31:0] rx_wr_wl1,
    input wire [             31:0] rx_wr_wl2,
    input wire                     rx_wr_re_en,
    input wire [             31:0] rx_wr_re,
    input wire                     rx_wr_rcv_nxt_en,
    input wire [             31:0] rx_wr_rcv_nxt,
    input wire                     rx_wr_dup_en,
    input wire [              1:0] rx_wr_dup,
    input wire                     rx_wr_opt_en,
    input wire [             10:0] rx_wr_eff_mss,
    input wire [              3:0] rx_wr_peer_scale,
    input wire                     rx_wr_ws_ok,

    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire [             31:0] init_isn,
    input wire [             10:0] init_loc_mss,
    input wire [              3:0] init_rcv_scale,
    input wire [             15:0] init_rcv_wnd,
    input wire [             15:0] init_syn_wnd,
    input wire [             15:0] init_ip_sum,
    input wire [             15:0] init_tcp_sum,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     state_wr_closing,

    input wire [SESSION_WIDTH-1:0] launch_rd_session,
    input wire [SESSION_WIDTH-1:0] arb_rd_session,
    input wire [SESSION_WIDTH-1:0] ctrl_rd_session,
    input wire [SESSION_WIDTH-1:0] tmr_rd_session
);

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [31:0] RING_BYTES = 32'd1 << RING_WIDTH;

    // Read ports that the contract assumptions use
    wire [31:0] rx_entry_una;
    wire [31:0] rx_entry_nxt;
    wire [31:0] nxt_entry_una;
    wire [31:0] nxt_entry_nxt;

    coa_session_table #(
        .SESSION_WIDTH(SESSION_WIDTH),
        .RING_WIDTH   (RING_WIDTH)
    ) dut (
        .clk               (clk),
        .rst               (rst),
        .launch_rd_session (launch_rd_session),
        .launch_rd_state   (),
        .launch_rd_closing (),
        .launch_rd_credit  (),
        .launch_rd_eff_mss (),
        .launch_rd_snd_nxt (),
        .launch_rd_rcv_nxt (),
        .launch_rd_ws_ok   (),
        .launch_rd_rcv_wnd (),
        .launch_rd_syn_wnd (),
        .launch_rd_ip_sum  (),
        .launch_rd_tcp_sum (),
        .arb_rd_session    (arb_rd_session),
        .arb_rd_snd_una    (),
        .arb_rd_snd_nxt    (),
        .arb_rd_rcv_nxt    (),
        .arb_rd_loc_mss    (),
        .arb_rd_rcv_scale  (),
        .arb_rd_ws_ok      (),
        .arb_rd_rcv_wnd    (),
        .arb_rd_syn_wnd    (),
        .arb_rd_ip_sum     (),
        .arb_rd_tcp_sum    (),
        .rx_rd_session     (rx_wr_session),
        .rx_rd_state       (),
        .rx_rd_snd_una     (rx_entry_una),
        .rx_rd_snd_nxt     (rx_entry_nxt),
        .rx_rd_snd_wnd     (),
        .rx_rd_wl1         (),
        .rx_rd_wl2         (),
        .rx_rd_rcv_nxt     (),
        .rx_rd_dup_count   (),
        .rx_rd_loc_mss     (),
        .rx_rd_ws_ok       (),
        .rx_rd_peer_scale  (),
        .rx_rd_rcv_scale   (),
        .rx_rd_rcv_wnd     (),
        .rx_rd_syn_wnd     (),
        .rx_rd_fin_sent    (),
        .ctrl_rd_session   (ctrl_rd_session),
        .ctrl_rd_state     (),
        .ctrl_rd_closing   (),
        .ctrl_rd_snd_una   (),
        .ctrl_rd_snd_nxt   (),
        .ctrl_rd_re        (),
        .ctrl_rd_rcv_nxt   (),
        .ctrl_rd_ws_ok     (),
        .ctrl_rd_peer_scale(),
        .ctrl_rd_eff_mss   (),
        .ctrl_rd_credit    (),
        .rtx_rd_session    (nxt_wr_session),
        .rtx_rd_state      (),
        .rtx_rd_snd_una    (nxt_entry_una),
        .rtx_rd_snd_nxt    (nxt_entry_nxt),
        .rtx_rd_snd_wnd    (),
        .rtx_rd_fin_sent   (),
        .rtx_rd_eff_mss    (),
        .rtx_rd_rcv_nxt    (),
        .rtx_rd_rcv_wnd    (),
        .rtx_rd_syn_wnd    (),
        .rtx_rd_ws_ok      (),
        .rtx_rd_ip_sum     (),
        .rtx_rd_tcp_sum    (),
        .tmr_rd_session    (tmr_rd_session),
        .tmr_rd_state      (),
        .tmr_rd_snd_una    (),
        .tmr_rd_snd_nxt    (),
        .tmr_rd_credit     (),
        .tmr_rd_eff_mss    (),
        .tmr_rd_fin_sent   (),
        .tmr_rd_wnd_zero   (),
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

    // Start in reset
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    // Track opened sessions
    reg [SESSIONS-1:0] opened_reg;
    always @(posedge clk) begin
        if (rst) opened_reg <= {SESSIONS{1'b0}};
        else if (init_valid) opened_reg[init_session] <= 1'b1;
    end

    // Contract of the writers
    wire [31:0] una_after = rx_wr_una_en ? rx_wr_una : rx_entry_una;
    wire [31:0] una_step = rx_wr_una - rx_entry_una;
    wire [31:0] una_room = rx_entry_nxt - rx_entry_una;
    wire [31:0] re_reach = rx_wr_re - una_after;
    wire [31:0] nxt_step = nxt_wr_value - nxt_entry_nxt;
    wire [31:0] nxt_reach = nxt_wr_value - nxt_entry_una;

    always @(*) begin
        if (!rst) begin
            // Let each writer touch opened sessions only, and control alone at open
            assume (!nxt_wr_valid || opened_reg[nxt_wr_session]);
            assume (!rx_wr_valid || opened_reg[rx_wr_session]);
            assume (!(init_valid && nxt_wr_valid && init_session == nxt_wr_session));
            assume (!(init_valid && rx_wr_valid && init_session == rx_wr_session));

            // Keep a new SND.UNA between the old one and SND.NXT
            assume (!(rx_wr_valid && rx_wr_una_en) || una_step <= una_room);

            // Keep RE within the ring from the new SND.UNA
            assume (!(rx_wr_valid && rx_wr_re_en) || re_reach <= RING_BYTES);

            // Move SND.NXT forward, never past the ring from SND.UNA
            assume (!nxt_wr_valid || (!nxt_step[31] && nxt_reach <= RING_BYTES));
        end
    end

    // Check every opened session
    genvar s;
    generate
        for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
            wire [31:0] snd_una = dut.snd_una_table[s];
            wire [31:0] snd_nxt = dut.snd_nxt_table[s];
            wire [31:0] re = dut.re_table[s];
            wire [13:0] credit = dut.credit_table[s];
            wire [31:0] sent = snd_nxt - snd_una;
            wire [31:0] window = re - snd_una;
            wire [31:0] gap = re - snd_nxt;
            wire live = !rst && opened_reg[s];

            una_not_ahead :
            assert property (@(posedge clk) !live || !sent[31]);
            nxt_in_window :
            assert property (@(posedge clk) !live || sent <= window);
            window_in_ring :
            assert property (@(posedge clk) !live || window <= RING_BYTES);
            credit_is_gap :
            assert property (@(posedge clk) !live || gap == {18'd0, credit});
        end
    endgenerate

endmodule

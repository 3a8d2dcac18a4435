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
    tmr_rd_session,
    tmr_rd_snd_una,
    tmr_rd_snd_nxt,
    tmr_rd_credit,
    tmr_rd_wnd_zero,
    rtx_rd_snd_wnd,
    snd_una_table,
    snd_nxt_table,
    re_table,
    snd_wnd_table,
    credit_table,
    nxt_wr_value,
    rx_wr_una_en,
    rx_wr_una,
    rx_wr_re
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
    input wire [SESSION_WIDTH-1:0] tmr_rd_session;
    input wire [31:0] tmr_rd_snd_una;
    input wire [31:0] tmr_rd_snd_nxt;
    input wire [13:0] tmr_rd_credit;
    input wire tmr_rd_wnd_zero;
    input wire [31:0] rtx_rd_snd_wnd;
    input wire [31:0] snd_una_table[0:SESSIONS-1];
    input wire [31:0] snd_nxt_table[0:SESSIONS-1];
    input wire [31:0] re_table[0:SESSIONS-1];
    input wire [31:0] snd_wnd_table[0:SESSIONS-1];
    input wire [ENTRY_CREDIT_W-1:0] credit_table[0:SESSIONS-1];
    input wire [31:0] nxt_wr_value;
    input wire rx_wr_una_en;
    input wire [31:0] rx_wr_una;
    input wire [31:0] rx_wr_re;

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

    // Show the addressed session on the window ports
    rtx_window_match :
    assert property (@(posedge clk) disable iff (rst)
        rtx_rd_snd_wnd == snd_wnd_table[rtx_rd_session]);
    tmr_window_zero :
    assert property (@(posedge clk) disable iff (rst)
        tmr_rd_wnd_zero == (snd_wnd_table[tmr_rd_session] == 32'd0));
    tmr_sequence_match :
    assert property (@(posedge clk) disable iff (rst)
        {tmr_rd_snd_una, tmr_rd_snd_nxt, tmr_rd_credit} == {snd_una_table[tmr_rd_session],
         snd_nxt_table[tmr_rd_session], credit_table[tmr_rd_session]});

    genvar s;
    generate
        for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
            wire [31:0] re = re_table[s];
            wire [31:0] snd_nxt = snd_nxt_table[s];
            wire [ENTRY_CREDIT_W-1:0] credit = credit_table[s];
            wire [31:0] gap = re - snd_nxt;
            wire [31:0] snd_una = snd_una_table[s];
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

    // Formal proof properties

    // Check the write contract that the proof assumes
    wire [31:0] una_after = rx_wr_una_en ? rx_wr_una : snd_una_table[rx_wr_session];
    wire [31:0] una_step = rx_wr_una - snd_una_table[rx_wr_session];
    wire [31:0] una_room = snd_nxt_table[rx_wr_session] - snd_una_table[rx_wr_session];
    wire [31:0] re_reach = rx_wr_re - una_after;
    wire [31:0] nxt_step = nxt_wr_value - snd_nxt_table[nxt_wr_session];
    wire [31:0] nxt_reach = nxt_wr_value - snd_una_table[nxt_wr_session];

    contract_rx_opened :
    assert property (@(posedge clk) disable iff (rst) rx_wr_valid |-> opened_reg[rx_wr_session]);
    contract_nxt_opened :
    assert property (@(posedge clk) disable iff (rst) nxt_wr_valid |-> opened_reg[nxt_wr_session]);
    contract_una_step :
    assert property (@(posedge clk) disable iff (rst)
        rx_wr_valid && rx_wr_una_en |-> una_step <= una_room);
    contract_re_reach :
    assert property (@(posedge clk) disable iff (rst)
        rx_wr_valid && rx_wr_re_en |-> re_reach <= RING_BYTES);
    contract_nxt_step :
    assert property (@(posedge clk) disable iff (rst)
        nxt_wr_valid |-> $signed(nxt_step) >= 0 && nxt_reach <= RING_BYTES);

    // Keep the engine's window within the ring
    generate
        for (s = 0; s < SESSIONS; s = s + 1) begin : g_formal_session
            wire [31:0] window = re_table[s] - snd_una_table[s];
            window_in_ring :
            assert property (@(posedge clk) disable iff (rst) opened_reg[s] |-> window <= RING_BYTES);
        end
    endgenerate

    // End of formal proof properties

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
    .tmr_rd_session (tmr_rd_session),
    .tmr_rd_snd_una (tmr_rd_snd_una),
    .tmr_rd_snd_nxt (tmr_rd_snd_nxt),
    .tmr_rd_credit  (tmr_rd_credit),
    .tmr_rd_wnd_zero(tmr_rd_wnd_zero),
    .rtx_rd_snd_wnd (rtx_rd_snd_wnd),
    .snd_una_table  (snd_una_table),
    .snd_nxt_table  (snd_nxt_table),
    .re_table       (re_table),
    .snd_wnd_table  (snd_wnd_table),
    .credit_table   (credit_table),
    .nxt_wr_value   (nxt_wr_value),
    .rx_wr_una_en   (rx_wr_una_en),
    .rx_wr_una      (rx_wr_una),
    .rx_wr_re       (rx_wr_re)
);

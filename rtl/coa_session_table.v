// Session table

module coa_session_table #(
    parameter SESSION_WIDTH = 6,
    /* verilator lint_off UNUSEDPARAM */
    // The ring width bounds the credit, which only the bound checker tests
    parameter RING_WIDTH    = 13
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst,

    // Launch fields
    input  wire [SESSION_WIDTH-1:0] launch_rd_session,
    output wire [              3:0] launch_rd_state,
    output wire                     launch_rd_closing,
    output wire [             13:0] launch_rd_credit,
    output wire [             10:0] launch_rd_eff_mss,
    output wire [             31:0] launch_rd_snd_nxt,
    output wire [             31:0] launch_rd_rcv_nxt,
    output wire                     launch_rd_ws_ok,
    output wire [             15:0] launch_rd_rcv_wnd,
    output wire [             15:0] launch_rd_syn_wnd,
    output wire [             15:0] launch_rd_ip_sum,
    output wire [             15:0] launch_rd_tcp_sum,

    // Arbiter fields
    input  wire [SESSION_WIDTH-1:0] arb_rd_session,
    output wire [             31:0] arb_rd_snd_una,
    output wire [             31:0] arb_rd_snd_nxt,
    output wire [             31:0] arb_rd_rcv_nxt,
    output wire [             10:0] arb_rd_loc_mss,
    output wire [              3:0] arb_rd_rcv_scale,
    output wire                     arb_rd_ws_ok,
    output wire [             15:0] arb_rd_rcv_wnd,
    output wire [             15:0] arb_rd_syn_wnd,
    output wire [             15:0] arb_rd_ip_sum,
    output wire [             15:0] arb_rd_tcp_sum,

    // Parser fields
    input  wire [SESSION_WIDTH-1:0] rx_rd_session,
    output wire [              3:0] rx_rd_state,
    output wire [             31:0] rx_rd_snd_una,
    output wire [             31:0] rx_rd_snd_nxt,
    output wire [             31:0] rx_rd_snd_wnd,
    output wire [             31:0] rx_rd_wl1,
    output wire [             31:0] rx_rd_wl2,
    output wire [             31:0] rx_rd_rcv_nxt,
    output wire [              1:0] rx_rd_dup_count,
    output wire [             10:0] rx_rd_loc_mss,
    output wire                     rx_rd_ws_ok,
    output wire [              3:0] rx_rd_peer_scale,
    output wire [              3:0] rx_rd_rcv_scale,
    output wire [             15:0] rx_rd_rcv_wnd,
    output wire [             15:0] rx_rd_syn_wnd,
    output wire                     rx_rd_fin_sent,

    // Control fields
    input  wire [SESSION_WIDTH-1:0] ctrl_rd_session,
    output wire [              3:0] ctrl_rd_state,
    output wire                     ctrl_rd_closing,
    output wire [             31:0] ctrl_rd_snd_una,
    output wire [             31:0] ctrl_rd_snd_nxt,
    output wire [             31:0] ctrl_rd_re,
    output wire [             31:0] ctrl_rd_rcv_nxt,
    output wire                     ctrl_rd_ws_ok,
    output wire [              3:0] ctrl_rd_peer_scale,
    output wire [             10:0] ctrl_rd_eff_mss,
    output wire [             13:0] ctrl_rd_credit,

    // Retransmit builder fields
    input  wire [SESSION_WIDTH-1:0] rtx_rd_session,
    output wire [              3:0] rtx_rd_state,
    output wire [             31:0] rtx_rd_snd_una,
    output wire [             31:0] rtx_rd_snd_nxt,
    output wire [             31:0] rtx_rd_snd_wnd,
    output wire                     rtx_rd_fin_sent,
    output wire [             10:0] rtx_rd_eff_mss,
    output wire [             31:0] rtx_rd_rcv_nxt,
    output wire [             15:0] rtx_rd_rcv_wnd,
    output wire [             15:0] rtx_rd_syn_wnd,
    output wire                     rtx_rd_ws_ok,
    output wire [             15:0] rtx_rd_ip_sum,
    output wire [             15:0] rtx_rd_tcp_sum,

    // Timer wheel fields
    input  wire [SESSION_WIDTH-1:0] tmr_rd_session,
    output wire [              3:0] tmr_rd_state,
    output wire [             31:0] tmr_rd_snd_una,
    output wire [             31:0] tmr_rd_snd_nxt,
    output wire [             13:0] tmr_rd_credit,
    output wire [             10:0] tmr_rd_eff_mss,
    output wire                     tmr_rd_fin_sent,
    output wire                     tmr_rd_wnd_zero,

    // SND.NXT writes
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,
    input wire                     nxt_wr_fin,

    // Parser writes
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

    // Control writes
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
    input wire                     state_wr_closing
);

    `include "coa_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam CREDIT_W = ENTRY_CREDIT_W;

    // Fields of every session
    wire [31:0] snd_una_table[0:SESSIONS-1];
    wire [31:0] snd_nxt_table[0:SESSIONS-1];
    wire [31:0] re_table[0:SESSIONS-1];
    wire [31:0] snd_wnd_table[0:SESSIONS-1];
    wire [31:0] wl1_table[0:SESSIONS-1];
    wire [31:0] wl2_table[0:SESSIONS-1];
    wire [31:0] rcv_nxt_table[0:SESSIONS-1];
    wire [CREDIT_W-1:0] credit_table[0:SESSIONS-1];
    wire [ENTRY_DUP_COUNT_W-1:0] dup_count_table[0:SESSIONS-1];
    wire [ENTRY_MSS_W-1:0] eff_mss_table[0:SESSIONS-1];
    wire [ENTRY_MSS_W-1:0] loc_mss_table[0:SESSIONS-1];
    wire [ENTRY_SCALE_W-1:0] peer_scale_table[0:SESSIONS-1];
    wire [ENTRY_SCALE_W-1:0] rcv_scale_table[0:SESSIONS-1];
    wire [SESSIONS-1:0] ws_ok_table;
    wire [SESSIONS-1:0] fin_sent_table;
    wire [15:0] rcv_wnd_table[0:SESSIONS-1];
    wire [15:0] syn_wnd_table[0:SESSIONS-1];
    wire [15:0] ip_sum_table[0:SESSIONS-1];
    wire [15:0] tcp_sum_table[0:SESSIONS-1];
    wire [ENTRY_STATE_W-1:0] state_table[0:SESSIONS-1];
    wire [SESSIONS-1:0] closing_table;
    wire [SESSIONS-1:0] wnd_zero_table;

    // Share the open-time increment
    wire [31:0] init_next = init_isn + 32'd1;

    genvar s;
    generate
        for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
            localparam [SESSION_WIDTH-1:0] INDEX = s;

            reg [31:0] snd_una_reg;
            reg [31:0] snd_nxt_reg;
            reg [31:0] re_reg;
            reg [31:0] snd_wnd_reg;
            reg [31:0] wl1_reg;
            reg [31:0] wl2_reg;
            reg [31:0] rcv_nxt_reg;
            reg [CREDIT_W-1:0] credit_reg;
            reg [ENTRY_DUP_COUNT_W-1:0] dup_count_reg;
            reg [ENTRY_MSS_W-1:0] eff_mss_reg;
            reg [ENTRY_MSS_W-1:0] loc_mss_reg;
            reg [ENTRY_SCALE_W-1:0] peer_scale_reg;
            reg [ENTRY_SCALE_W-1:0] rcv_scale_reg;
            reg ws_ok_reg;
            reg fin_sent_reg;
            reg [15:0] rcv_wnd_reg;
            reg [15:0] syn_wnd_reg;
            reg [15:0] ip_sum_reg;
            reg [15:0] tcp_sum_reg;
            reg [ENTRY_STATE_W-1:0] state_reg;
            reg closing_reg;

            // Decode writes to this entry
            wire nxt_hit = nxt_wr_valid && (nxt_wr_session == INDEX);
            wire rx_hit = rx_wr_valid && (rx_wr_session == INDEX);
            wire re_hit = rx_hit && rx_wr_re_en;
            wire init_hit = init_valid && (init_session == INDEX);
            wire state_hit = state_wr_valid && (state_wr_session == INDEX);

            // Combine same-cycle RE and SND.NXT writes
            wire [31:0] nxt_new = nxt_hit ? nxt_wr_value : snd_nxt_reg;
            wire [31:0] re_new = re_hit ? rx_wr_re : re_reg;
            /* verilator lint_off UNUSEDSIGNAL */
            // Bits above the credit width are zero whenever the parser keeps RE within the ring
            wire [31:0] gap = re_new - nxt_new;
            /* verilator lint_on UNUSEDSIGNAL */
            wire behind = gap[31];

            // Update connection state
            always @(posedge clk) begin
                if (rst) begin
                    state_reg   <= STATE_CLOSED;
                    closing_reg <= 1'b0;
                end else if (state_hit) begin
                    state_reg   <= state_wr_state;
                    closing_reg <= state_wr_closing;
                end
            end

            // Open the session or apply field writes
            always @(posedge clk) begin
                if (init_hit) begin
                    snd_una_reg    <= init_isn;
                    snd_nxt_reg    <= init_next;
                    re_reg         <= init_next;
                    credit_reg     <= {CREDIT_W{1'b0}};
                    snd_wnd_reg    <= 32'd0;
                    wl1_reg        <= 32'd0;
                    wl2_reg        <= 32'd0;
                    rcv_nxt_reg    <= 32'd0;
                    dup_count_reg  <= {ENTRY_DUP_COUNT_W{1'b0}};
                    peer_scale_reg <= {ENTRY_SCALE_W{1'b0}};
                    ws_ok_reg      <= 1'b0;
                    fin_sent_reg   <= 1'b0;
                    eff_mss_reg    <= init_loc_mss;
                    loc_mss_reg    <= init_loc_mss;
                    rcv_scale_reg  <= init_rcv_scale;
                    rcv_wnd_reg    <= init_rcv_wnd;
                    syn_wnd_reg    <= init_syn_wnd;
                    ip_sum_reg     <= init_ip_sum;
                    tcp_sum_reg    <= init_tcp_sum;
                end else begin
                    if (nxt_hit) begin
                        snd_nxt_reg <= nxt_wr_value;
                    end
                    if (nxt_hit && nxt_wr_fin) begin
                        fin_sent_reg <= 1'b1;
                    end

                    // Floor RE at SND.NXT and take the credit from the same difference
                    if (nxt_hit || re_hit) begin
                        re_reg     <= behind ? nxt_new : re_new;
                        credit_reg <= behind ? {CREDIT_W{1'b0}} : gap[CREDIT_W-1:0];
                    end

                    if (rx_hit && rx_wr_una_en) begin
                        snd_una_reg <= rx_wr_una;
                    end
                    if (rx_hit && rx_wr_wnd_en) begin
                        snd_wnd_reg <= rx_wr_wnd;
                        wl1_reg     <= rx_wr_wl1;
                        wl2_reg     <= rx_wr_wl2;
                    end
                    if (rx_hit && rx_wr_rcv_nxt_en) begin
                        rcv_nxt_reg <= rx_wr_rcv_nxt;
                    end
                    if (rx_hit && rx_wr_dup_en) begin
                        dup_count_reg <= rx_wr_dup;
                    end
                    if (rx_hit && rx_wr_opt_en) begin
                        eff_mss_reg    <= rx_wr_eff_mss;
                        peer_scale_reg <= rx_wr_peer_scale;
                        ws_ok_reg      <= rx_wr_ws_ok;
                    end
                end
            end

            // Publish the fields
            assign snd_una_table[s]    = snd_una_reg;
            assign snd_nxt_table[s]    = snd_nxt_reg;
            assign re_table[s]         = re_reg;
            assign snd_wnd_table[s]    = snd_wnd_reg;
            assign wl1_table[s]        = wl1_reg;
            assign wl2_table[s]        = wl2_reg;
            assign rcv_nxt_table[s]    = rcv_nxt_reg;
            assign credit_table[s]     = credit_reg;
            assign dup_count_table[s]  = dup_count_reg;
            assign eff_mss_table[s]    = eff_mss_reg;
            assign loc_mss_table[s]    = loc_mss_reg;
            assign peer_scale_table[s] = peer_scale_reg;
            assign rcv_scale_table[s]  = rcv_scale_reg;
            assign ws_ok_table[s]      = ws_ok_reg;
            assign fin_sent_table[s]   = fin_sent_reg;
            assign rcv_wnd_table[s]    = rcv_wnd_reg;
            assign syn_wnd_table[s]    = syn_wnd_reg;
            assign ip_sum_table[s]     = ip_sum_reg;
            assign tcp_sum_table[s]    = tcp_sum_reg;
            assign state_table[s]      = state_reg;
            assign closing_table[s]    = closing_reg;

            // Test the window before the mux to keep the timer port one bit wide
            assign wnd_zero_table[s]   = snd_wnd_reg == 32'd0;
        end
    endgenerate

    // Launch port
    assign launch_rd_state    = state_table[launch_rd_session];
    assign launch_rd_closing  = closing_table[launch_rd_session];
    assign launch_rd_credit   = credit_table[launch_rd_session];
    assign launch_rd_eff_mss  = eff_mss_table[launch_rd_session];
    assign launch_rd_snd_nxt  = snd_nxt_table[launch_rd_session];
    assign launch_rd_rcv_nxt  = rcv_nxt_table[launch_rd_session];
    assign launch_rd_ws_ok    = ws_ok_table[launch_rd_session];
    assign launch_rd_rcv_wnd  = rcv_wnd_table[launch_rd_session];
    assign launch_rd_syn_wnd  = syn_wnd_table[launch_rd_session];
    assign launch_rd_ip_sum   = ip_sum_table[launch_rd_session];
    assign launch_rd_tcp_sum  = tcp_sum_table[launch_rd_session];

    // Arbiter port
    assign arb_rd_snd_una     = snd_una_table[arb_rd_session];
    assign arb_rd_snd_nxt     = snd_nxt_table[arb_rd_session];
    assign arb_rd_rcv_nxt     = rcv_nxt_table[arb_rd_session];
    assign arb_rd_loc_mss     = loc_mss_table[arb_rd_session];
    assign arb_rd_rcv_scale   = rcv_scale_table[arb_rd_session];
    assign arb_rd_ws_ok       = ws_ok_table[arb_rd_session];
    assign arb_rd_rcv_wnd     = rcv_wnd_table[arb_rd_session];
    assign arb_rd_syn_wnd     = syn_wnd_table[arb_rd_session];
    assign arb_rd_ip_sum      = ip_sum_table[arb_rd_session];
    assign arb_rd_tcp_sum     = tcp_sum_table[arb_rd_session];

    // Parser port
    assign rx_rd_state        = state_table[rx_rd_session];
    assign rx_rd_snd_una      = snd_una_table[rx_rd_session];
    assign rx_rd_snd_nxt      = snd_nxt_table[rx_rd_session];
    assign rx_rd_snd_wnd      = snd_wnd_table[rx_rd_session];
    assign rx_rd_wl1          = wl1_table[rx_rd_session];
    assign rx_rd_wl2          = wl2_table[rx_rd_session];
    assign rx_rd_rcv_nxt      = rcv_nxt_table[rx_rd_session];
    assign rx_rd_dup_count    = dup_count_table[rx_rd_session];
    assign rx_rd_loc_mss      = loc_mss_table[rx_rd_session];
    assign rx_rd_ws_ok        = ws_ok_table[rx_rd_session];
    assign rx_rd_peer_scale   = peer_scale_table[rx_rd_session];
    assign rx_rd_rcv_scale    = rcv_scale_table[rx_rd_session];
    assign rx_rd_rcv_wnd      = rcv_wnd_table[rx_rd_session];
    assign rx_rd_syn_wnd      = syn_wnd_table[rx_rd_session];
    assign rx_rd_fin_sent     = fin_sent_table[rx_rd_session];

    // Control port
    assign ctrl_rd_state      = state_table[ctrl_rd_session];
    assign ctrl_rd_closing    = closing_table[ctrl_rd_session];
    assign ctrl_rd_snd_una    = snd_una_table[ctrl_rd_session];
    assign ctrl_rd_snd_nxt    = snd_nxt_table[ctrl_rd_session];
    assign ctrl_rd_re         = re_table[ctrl_rd_session];
    assign ctrl_rd_rcv_nxt    = rcv_nxt_table[ctrl_rd_session];
    assign ctrl_rd_ws_ok      = ws_ok_table[ctrl_rd_session];
    assign ctrl_rd_peer_scale = peer_scale_table[ctrl_rd_session];
    assign ctrl_rd_eff_mss    = eff_mss_table[ctrl_rd_session];
    assign ctrl_rd_credit     = credit_table[ctrl_rd_session];

    // Retransmit builder port
    assign rtx_rd_state       = state_table[rtx_rd_session];
    assign rtx_rd_snd_una     = snd_una_table[rtx_rd_session];
    assign rtx_rd_snd_nxt     = snd_nxt_table[rtx_rd_session];
    assign rtx_rd_snd_wnd     = snd_wnd_table[rtx_rd_session];
    assign rtx_rd_fin_sent    = fin_sent_table[rtx_rd_session];
    assign rtx_rd_eff_mss     = eff_mss_table[rtx_rd_session];
    assign rtx_rd_rcv_nxt     = rcv_nxt_table[rtx_rd_session];
    assign rtx_rd_rcv_wnd     = rcv_wnd_table[rtx_rd_session];
    assign rtx_rd_syn_wnd     = syn_wnd_table[rtx_rd_session];
    assign rtx_rd_ws_ok       = ws_ok_table[rtx_rd_session];
    assign rtx_rd_ip_sum      = ip_sum_table[rtx_rd_session];
    assign rtx_rd_tcp_sum     = tcp_sum_table[rtx_rd_session];

    // Timer wheel port
    assign tmr_rd_state       = state_table[tmr_rd_session];
    assign tmr_rd_snd_una     = snd_una_table[tmr_rd_session];
    assign tmr_rd_snd_nxt     = snd_nxt_table[tmr_rd_session];
    assign tmr_rd_credit      = credit_table[tmr_rd_session];
    assign tmr_rd_eff_mss     = eff_mss_table[tmr_rd_session];
    assign tmr_rd_fin_sent    = fin_sent_table[tmr_rd_session];
    assign tmr_rd_wnd_zero    = wnd_zero_table[tmr_rd_session];

endmodule

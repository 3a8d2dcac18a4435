// Session table

`include "coa_widths.vh"

module coa_session_table #(
    parameter SESSION_WIDTH = 6,
    /* verilator lint_off UNUSEDPARAM */
    // The ring width bounds the credit, which only the bound checker tests
    parameter RING_WIDTH    = 13
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst,

    // Entry read ports
    input  wire [   SESSION_WIDTH-1:0] launch_rd_session,
    output wire [`COA_ENTRY_WIDTH-1:0] launch_rd_entry,
    input  wire [   SESSION_WIDTH-1:0] arb_rd_session,
    output wire [`COA_ENTRY_WIDTH-1:0] arb_rd_entry,
    input  wire [   SESSION_WIDTH-1:0] rx_rd_session,
    output wire [`COA_ENTRY_WIDTH-1:0] rx_rd_entry,
    input  wire [   SESSION_WIDTH-1:0] ctrl_rd_session,
    output wire [`COA_ENTRY_WIDTH-1:0] ctrl_rd_entry,
    input  wire [   SESSION_WIDTH-1:0] rtx_rd_session,
    output wire [`COA_ENTRY_WIDTH-1:0] rtx_rd_entry,

    // Retransmit builder fields
    output wire [ 3:0] rtx_rd_state,
    output wire [31:0] rtx_rd_snd_una,
    output wire [31:0] rtx_rd_snd_nxt,
    output wire        rtx_rd_fin_sent,
    output wire [10:0] rtx_rd_eff_mss,
    output wire [31:0] rtx_rd_rcv_nxt,
    output wire [15:0] rtx_rd_rcv_wnd,
    output wire [15:0] rtx_rd_syn_wnd,
    output wire        rtx_rd_ws_ok,
    output wire [15:0] rtx_rd_ip_sum,
    output wire [15:0] rtx_rd_tcp_sum,

    // Timer wheel fields
    input  wire [SESSION_WIDTH-1:0] tmr_rd_session,
    output wire [              3:0] tmr_rd_state,
    output wire [             31:0] tmr_rd_snd_una,
    output wire [             31:0] tmr_rd_snd_nxt,
    output wire [             13:0] tmr_rd_credit,
    output wire [             10:0] tmr_rd_eff_mss,
    output wire                     tmr_rd_fin_sent,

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
    input wire                     state_wr_closing,

    // Retransmit pointer writes
    input wire                     rtx_wr_valid,
    input wire [SESSION_WIDTH-1:0] rtx_wr_session,
    input wire [             31:0] rtx_wr_ptr,
    input wire [             31:0] rtx_wr_recover
);

    `include "coa_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam CREDIT_W = ENTRY_CREDIT_W;

    wire [ENTRY_WIDTH-1:0] entries[0:SESSIONS-1];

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
            reg [31:0] rtx_ptr_reg;
            reg [31:0] recover_reg;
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
            wire rtx_hit = rtx_wr_valid && (rtx_wr_session == INDEX);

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
                    rtx_ptr_reg    <= init_isn;
                    recover_reg    <= init_isn;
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

                    if (rtx_hit) begin
                        rtx_ptr_reg <= rtx_wr_ptr;
                        recover_reg <= rtx_wr_recover;
                    end
                end
            end

            // Pack the entry
            wire [ENTRY_WIDTH-1:0] entry;

            assign entry[ENTRY_SND_UNA+:32]                  = snd_una_reg;
            assign entry[ENTRY_SND_NXT+:32]                  = snd_nxt_reg;
            assign entry[ENTRY_RE+:32]                       = re_reg;
            assign entry[ENTRY_SND_WND+:32]                  = snd_wnd_reg;
            assign entry[ENTRY_WL1+:32]                      = wl1_reg;
            assign entry[ENTRY_WL2+:32]                      = wl2_reg;
            assign entry[ENTRY_RCV_NXT+:32]                  = rcv_nxt_reg;
            assign entry[ENTRY_RTX_PTR+:32]                  = rtx_ptr_reg;
            assign entry[ENTRY_RECOVER+:32]                  = recover_reg;
            assign entry[ENTRY_CREDIT+:CREDIT_W]             = credit_reg;
            assign entry[ENTRY_DUP_COUNT+:ENTRY_DUP_COUNT_W] = dup_count_reg;
            assign entry[ENTRY_EFF_MSS+:ENTRY_MSS_W]         = eff_mss_reg;
            assign entry[ENTRY_LOC_MSS+:ENTRY_MSS_W]         = loc_mss_reg;
            assign entry[ENTRY_PEER_SCALE+:ENTRY_SCALE_W]    = peer_scale_reg;
            assign entry[ENTRY_RCV_SCALE+:ENTRY_SCALE_W]     = rcv_scale_reg;
            assign entry[ENTRY_WS_OK]                        = ws_ok_reg;
            assign entry[ENTRY_FIN_SENT]                     = fin_sent_reg;
            assign entry[ENTRY_RCV_WND+:16]                  = rcv_wnd_reg;
            assign entry[ENTRY_SYN_WND+:16]                  = syn_wnd_reg;
            assign entry[ENTRY_IP_SUM+:16]                   = ip_sum_reg;
            assign entry[ENTRY_TCP_SUM+:16]                  = tcp_sum_reg;
            assign entry[ENTRY_STATE+:ENTRY_STATE_W]         = state_reg;
            assign entry[ENTRY_CLOSING]                      = closing_reg;

            assign entries[s]                                = entry;
        end
    endgenerate

    // Read ports
    assign launch_rd_entry = entries[launch_rd_session];
    assign arb_rd_entry    = entries[arb_rd_session];
    assign rx_rd_entry     = entries[rx_rd_session];
    assign ctrl_rd_entry   = entries[ctrl_rd_session];
    assign rtx_rd_entry    = entries[rtx_rd_session];

    // Narrow read ports
    wire [ENTRY_WIDTH-1:0] rtx_entry = entries[rtx_rd_session];
    wire [ENTRY_WIDTH-1:0] tmr_entry = entries[tmr_rd_session];

    assign rtx_rd_state    = rtx_entry[ENTRY_STATE+:ENTRY_STATE_W];
    assign rtx_rd_snd_una  = rtx_entry[ENTRY_SND_UNA+:32];
    assign rtx_rd_snd_nxt  = rtx_entry[ENTRY_SND_NXT+:32];
    assign rtx_rd_fin_sent = rtx_entry[ENTRY_FIN_SENT];
    assign rtx_rd_eff_mss  = rtx_entry[ENTRY_EFF_MSS+:ENTRY_MSS_W];
    assign rtx_rd_rcv_nxt  = rtx_entry[ENTRY_RCV_NXT+:32];
    assign rtx_rd_rcv_wnd  = rtx_entry[ENTRY_RCV_WND+:16];
    assign rtx_rd_syn_wnd  = rtx_entry[ENTRY_SYN_WND+:16];
    assign rtx_rd_ws_ok    = rtx_entry[ENTRY_WS_OK];
    assign rtx_rd_ip_sum   = rtx_entry[ENTRY_IP_SUM+:16];
    assign rtx_rd_tcp_sum  = rtx_entry[ENTRY_TCP_SUM+:16];

    assign tmr_rd_state    = tmr_entry[ENTRY_STATE+:ENTRY_STATE_W];
    assign tmr_rd_snd_una  = tmr_entry[ENTRY_SND_UNA+:32];
    assign tmr_rd_snd_nxt  = tmr_entry[ENTRY_SND_NXT+:32];
    assign tmr_rd_credit   = tmr_entry[ENTRY_CREDIT+:ENTRY_CREDIT_W];
    assign tmr_rd_eff_mss  = tmr_entry[ENTRY_EFF_MSS+:ENTRY_MSS_W];
    assign tmr_rd_fin_sent = tmr_entry[ENTRY_FIN_SENT];

endmodule

// Timer wheel testbench top

module coa_timer_wheel_tb #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input  wire [15:0] cfg_tick_increment,
    input  wire [15:0] cfg_tick_modulus,
    input  wire [19:0] cfg_rto_min,
    input  wire [19:0] cfg_rto_max,
    input  wire [19:0] cfg_rto_initial,
    input  wire [ 7:0] cfg_retry_limit,
    input  wire [15:0] cfg_delack_time,
    input  wire [31:0] cfg_keepalive_idle,
    input  wire [31:0] cfg_keepalive_interval,
    input  wire [ 7:0] cfg_keepalive_count,
    input  wire [31:0] cfg_time_wait,
    output wire [31:0] time_now,
    output wire [31:0] cycle_count,
    output wire [31:0] time_before,

    // Session table contents, written by the test
    input wire                     table_wr_valid,
    input wire [SESSION_WIDTH-1:0] table_wr_session,
    input wire [              3:0] table_wr_state,
    input wire [             31:0] table_wr_una,
    input wire [             31:0] table_wr_nxt,
    input wire [             13:0] table_wr_credit,
    input wire [             10:0] table_wr_mss,
    input wire                     table_wr_wnd_zero,

    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire [             31:0] seg_una,
    input wire                     seg_ack_delay,
    input wire                     seg_ack_full,
    input wire [             31:0] seg_rcv_nxt,
    input wire                     seg_fin,
    input wire                     rtx_sent_valid,
    input wire [SESSION_WIDTH-1:0] rtx_sent_session,
    input wire                     launch_ack_valid,
    input wire [SESSION_WIDTH-1:0] launch_ack_session,
    input wire [             31:0] launch_ack_value,
    input wire                     arb_ack_valid,
    input wire [SESSION_WIDTH-1:0] arb_ack_session,
    input wire [             31:0] arb_ack_value,
    input wire                     rtx_ack_valid,
    input wire [SESSION_WIDTH-1:0] rtx_ack_session,
    input wire [             31:0] rtx_ack_value,
    input wire                     result_valid,
    input wire [              3:0] result_code,
    input wire [SESSION_WIDTH-1:0] result_session,

    output wire                     rto_valid,
    output wire [SESSION_WIDTH-1:0] rto_session,
    output wire                     req_valid,
    output wire [SESSION_WIDTH-1:0] req_session,
    output wire [              2:0] req_type,
    output wire                     expire_valid,
    output wire [SESSION_WIDTH-1:0] expire_session,
    output wire [              1:0] expire_code,
    output wire                     any_valid
);

    localparam SESSIONS = 1 << SESSION_WIDTH;

    reg [3:0] state_mem[0:SESSIONS-1];
    reg [31:0] una_mem[0:SESSIONS-1];
    reg [31:0] nxt_mem[0:SESSIONS-1];
    reg [13:0] credit_mem[0:SESSIONS-1];
    reg [10:0] mss_mem[0:SESSIONS-1];
    reg [SESSIONS-1:0] wnd_zero_reg;
    reg [31:0] cycle_count_reg;
    reg [31:0] time_before_reg;
    wire [SESSION_WIDTH-1:0] st_rd_session;

    // Write a table entry
    always @(posedge clk) begin
        if (table_wr_valid) begin
            state_mem[table_wr_session]  <= table_wr_state;
            una_mem[table_wr_session]    <= table_wr_una;
            nxt_mem[table_wr_session]    <= table_wr_nxt;
            credit_mem[table_wr_session] <= table_wr_credit;
            mss_mem[table_wr_session]    <= table_wr_mss;
            wnd_zero_reg[table_wr_session] <= table_wr_wnd_zero;
        end
    end

    // Count cycles since reset
    always @(posedge clk) begin
        if (rst) begin
            cycle_count_reg <= 32'd0;
        end else begin
            cycle_count_reg <= cycle_count_reg + 32'd1;
        end
    end

    // Hold the time of the previous cycle, in which an expiry was decided
    always @(posedge clk) begin
        time_before_reg <= time_now;
    end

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
        .st_rd_session         (st_rd_session),
        .st_state              (state_mem[st_rd_session]),
        .st_snd_una            (una_mem[st_rd_session]),
        .st_snd_nxt            (nxt_mem[st_rd_session]),
        .st_credit             (credit_mem[st_rd_session]),
        .st_eff_mss            (mss_mem[st_rd_session]),
        .st_wnd_zero           (wnd_zero_reg[st_rd_session]),
        .st_fin_sent           (1'b0),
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
        .req_valid             (req_valid),
        .req_session           (req_session),
        .req_type              (req_type),
        .expire_valid          (expire_valid),
        .expire_session        (expire_session),
        .expire_code           (expire_code)
    );

    assign cycle_count = cycle_count_reg;
    assign time_before = time_before_reg;
    assign any_valid   = rto_valid || req_valid || expire_valid;

endmodule

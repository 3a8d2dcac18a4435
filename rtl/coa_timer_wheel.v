// Timer wheel

module coa_timer_wheel #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Configuration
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

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [              3:0] st_state,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             13:0] st_credit,
    input  wire [             10:0] st_eff_mss,
    input  wire                     st_wnd_zero,
    /* verilator lint_off UNUSEDSIGNAL */
    // A FIN in flight already shows as SND.UNA below SND.NXT
    input  wire                     st_fin_sent,
    /* verilator lint_on UNUSEDSIGNAL */

    // Snooped writes
    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,

    // Segments from the parser
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire [             31:0] seg_una,
    input wire                     seg_ack_delay,
    input wire                     seg_ack_full,
    input wire [             31:0] seg_rcv_nxt,
    input wire                     seg_fin,

    // Frames sent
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

    // Order results
    input wire                     result_valid,
    input wire [              3:0] result_code,
    input wire [SESSION_WIDTH-1:0] result_session,

    // Expiries
    output wire                     rto_valid,
    output wire [SESSION_WIDTH-1:0] rto_session,
    output wire                     req_valid,
    output wire [SESSION_WIDTH-1:0] req_session,
    output wire [              2:0] req_type,
    output wire                     expire_valid,
    output wire [SESSION_WIDTH-1:0] expire_session,
    output wire [              1:0] expire_code
);

    localparam SESSIONS = 1 << SESSION_WIDTH;

    // Tick and delays
    wire [31:0] time_now_value;
    wire [19:0] rto_low;
    wire [19:0] rto_high;
    wire [19:0] rto_initial;
    wire [31:0] time_wait_delay;
    wire [31:0] keepalive_idle_delay;
    wire [31:0] keepalive_interval_delay;
    wire [ 7:0] keepalive_limit;
    wire        keepalive_enabled;
    wire        delack_now;
    wire [31:0] initial_deadline;
    wire [31:0] time_wait_deadline;
    wire [31:0] delack_deadline;
    wire [31:0] check_deadline;

    coa_timer_tick u_tick (
        .clk                     (clk),
        .rst                     (rst),
        .cfg_tick_increment      (cfg_tick_increment),
        .cfg_tick_modulus        (cfg_tick_modulus),
        .cfg_rto_min             (cfg_rto_min),
        .cfg_rto_max             (cfg_rto_max),
        .cfg_rto_initial         (cfg_rto_initial),
        .cfg_delack_time         (cfg_delack_time),
        .cfg_keepalive_idle      (cfg_keepalive_idle),
        .cfg_keepalive_interval  (cfg_keepalive_interval),
        .cfg_keepalive_count     (cfg_keepalive_count),
        .cfg_time_wait           (cfg_time_wait),
        .time_now                (time_now_value),
        .rto_low                 (rto_low),
        .rto_high                (rto_high),
        .rto_initial             (rto_initial),
        .time_wait_delay         (time_wait_delay),
        .keepalive_idle_delay    (keepalive_idle_delay),
        .keepalive_interval_delay(keepalive_interval_delay),
        .keepalive_limit         (keepalive_limit),
        .keepalive_enabled       (keepalive_enabled),
        .delack_now              (delack_now),
        .initial_deadline        (initial_deadline),
        .time_wait_deadline      (time_wait_deadline),
        .delack_deadline         (delack_deadline),
        .check_deadline          (check_deadline)
    );

    // Per-session timer state
    wire                     write_tx;
    wire                     write_recheck;
    wire [SESSION_WIDTH-1:0] write_session;
    wire [              2:0] write_mode;
    wire [             31:0] write_deadline;
    wire                     write_rto_en;
    wire [             19:0] write_rto;
    wire                     write_retry_en;
    wire [              7:0] write_retry;
    wire                     write_probe_en;
    wire [             19:0] write_probe;
    wire                     write_keepalive_en;
    wire [              7:0] write_keepalive;
    wire                     write_refused_clear;
    wire                     write_ack_clear;
    wire [SESSION_WIDTH-1:0] read_session;
    wire                     read_open;
    wire [              2:0] read_mode;
    wire [             31:0] read_deadline;
    wire [             19:0] read_rto;
    wire [             19:0] read_probe;
    wire [              7:0] read_retry;
    wire [              7:0] read_keepalive;
    wire                     read_refused;
    wire                     read_ack_armed;
    wire [             31:0] read_ack_deadline;
    wire [     SESSIONS-1:0] closed_hit;
    wire [     SESSIONS-1:0] tx_hit;
    wire [     SESSIONS-1:0] ack_hit;
    wire                     close_valid;
    wire                     refusal_valid;
    wire                     seg_ack_now_valid;
    wire [     SESSIONS-1:0] tx_arm;
    wire [   5*SESSIONS-1:0] tx_arm_slot;
    wire                     ack_arm;
    wire [              4:0] ack_arm_slot;

    coa_timer_state #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_state (
        .clk                (clk),
        .rst                (rst),
        .time_now           (time_now_value),
        .rto_initial        (rto_initial),
        .delack_now         (delack_now),
        .initial_deadline   (initial_deadline),
        .time_wait_deadline (time_wait_deadline),
        .delack_deadline    (delack_deadline),
        .check_deadline     (check_deadline),
        .init_valid         (init_valid),
        .init_session       (init_session),
        .state_wr_valid     (state_wr_valid),
        .state_wr_session   (state_wr_session),
        .state_wr_state     (state_wr_state),
        .nxt_wr_valid       (nxt_wr_valid),
        .nxt_wr_session     (nxt_wr_session),
        .seg_valid          (seg_valid),
        .seg_session        (seg_session),
        .seg_fin            (seg_fin),
        .seg_ack_delay      (seg_ack_delay),
        .seg_ack_full       (seg_ack_full),
        .seg_rcv_nxt        (seg_rcv_nxt),
        .launch_ack_valid   (launch_ack_valid),
        .launch_ack_session (launch_ack_session),
        .launch_ack_value   (launch_ack_value),
        .arb_ack_valid      (arb_ack_valid),
        .arb_ack_session    (arb_ack_session),
        .arb_ack_value      (arb_ack_value),
        .rtx_ack_valid      (rtx_ack_valid),
        .rtx_ack_session    (rtx_ack_session),
        .rtx_ack_value      (rtx_ack_value),
        .result_valid       (result_valid),
        .result_code        (result_code),
        .result_session     (result_session),
        .write_tx           (write_tx),
        .write_recheck      (write_recheck),
        .write_session      (write_session),
        .write_mode         (write_mode),
        .write_deadline     (write_deadline),
        .write_rto_en       (write_rto_en),
        .write_rto          (write_rto),
        .write_retry_en     (write_retry_en),
        .write_retry        (write_retry),
        .write_probe_en     (write_probe_en),
        .write_probe        (write_probe),
        .write_keepalive_en (write_keepalive_en),
        .write_keepalive    (write_keepalive),
        .write_refused_clear(write_refused_clear),
        .write_ack_clear    (write_ack_clear),
        .read_session       (read_session),
        .read_open          (read_open),
        .read_mode          (read_mode),
        .read_deadline      (read_deadline),
        .read_rto           (read_rto),
        .read_probe         (read_probe),
        .read_retry         (read_retry),
        .read_keepalive     (read_keepalive),
        .read_refused       (read_refused),
        .read_ack_armed     (read_ack_armed),
        .read_ack_deadline  (read_ack_deadline),
        .closed_hit         (closed_hit),
        .tx_hit             (tx_hit),
        .ack_hit            (ack_hit),
        .close_valid        (close_valid),
        .refusal_valid      (refusal_valid),
        .seg_ack_now_valid  (seg_ack_now_valid),
        .tx_arm             (tx_arm),
        .tx_arm_slot        (tx_arm_slot),
        .ack_arm            (ack_arm),
        .ack_arm_slot       (ack_arm_slot)
    );

    // Wheel slots
    wire                     extra_set;
    wire [              4:0] extra_slot;
    wire [SESSION_WIDTH : 0] extra_index;
    wire                     visit_take;
    wire [SESSION_WIDTH : 0] visit_index;
    wire                     rtt_done_valid;
    wire [SESSION_WIDTH-1:0] rtt_done_session;
    wire [             19:0] rtt_done_rto;

    coa_timer_slots #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_slots (
        .clk            (clk),
        .rst            (rst),
        .time_now       (time_now_value),
        .tx_arm         (tx_arm),
        .tx_arm_slot    (tx_arm_slot),
        .ack_arm        (ack_arm),
        .ack_arm_session(seg_session),
        .ack_arm_slot   (ack_arm_slot),
        .extra_set      (extra_set),
        .extra_slot     (extra_slot),
        .extra_index    (extra_index),
        .visit_hold     (rtt_done_valid),
        .visit_take     (visit_take),
        .visit_index    (visit_index)
    );

    // Expiry pipeline
    wire                     timeout_valid;
    wire [SESSION_WIDTH-1:0] timeout_session;

    coa_timer_expiry #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_expiry (
        .clk                     (clk),
        .rst                     (rst),
        .time_now                (time_now_value),
        .rto_high                (rto_high),
        .cfg_retry_limit         (cfg_retry_limit),
        .time_wait_delay         (time_wait_delay),
        .keepalive_idle_delay    (keepalive_idle_delay),
        .keepalive_interval_delay(keepalive_interval_delay),
        .keepalive_limit         (keepalive_limit),
        .keepalive_enabled       (keepalive_enabled),
        .visit_take              (visit_take),
        .visit_index             (visit_index),
        .rtt_done_valid          (rtt_done_valid),
        .rtt_done_session        (rtt_done_session),
        .rtt_done_rto            (rtt_done_rto),
        .st_rd_session           (st_rd_session),
        .st_state                (st_state),
        .st_snd_una              (st_snd_una),
        .st_snd_nxt              (st_snd_nxt),
        .st_credit               (st_credit),
        .st_eff_mss              (st_eff_mss),
        .st_wnd_zero             (st_wnd_zero),
        .read_session            (read_session),
        .read_open               (read_open),
        .read_mode               (read_mode),
        .read_deadline           (read_deadline),
        .read_rto                (read_rto),
        .read_probe              (read_probe),
        .read_retry              (read_retry),
        .read_keepalive          (read_keepalive),
        .read_refused            (read_refused),
        .read_ack_armed          (read_ack_armed),
        .read_ack_deadline       (read_ack_deadline),
        .closed_hit              (closed_hit),
        .tx_hit                  (tx_hit),
        .ack_hit                 (ack_hit),
        .state_wr_valid          (state_wr_valid),
        .state_wr_session        (state_wr_session),
        .state_wr_state          (state_wr_state),
        .refusal_valid           (refusal_valid),
        .result_session          (result_session),
        .nxt_wr_valid            (nxt_wr_valid),
        .nxt_wr_session          (nxt_wr_session),
        .seg_valid               (seg_valid),
        .seg_session             (seg_session),
        .seg_una_en              (seg_una_en),
        .seg_ack_now_valid       (seg_ack_now_valid),
        .write_tx                (write_tx),
        .write_recheck           (write_recheck),
        .write_session           (write_session),
        .write_mode              (write_mode),
        .write_deadline          (write_deadline),
        .write_rto_en            (write_rto_en),
        .write_rto               (write_rto),
        .write_retry_en          (write_retry_en),
        .write_retry             (write_retry),
        .write_probe_en          (write_probe_en),
        .write_probe             (write_probe),
        .write_keepalive_en      (write_keepalive_en),
        .write_keepalive         (write_keepalive),
        .write_refused_clear     (write_refused_clear),
        .write_ack_clear         (write_ack_clear),
        .extra_set               (extra_set),
        .extra_slot              (extra_slot),
        .extra_index             (extra_index),
        .timeout_valid           (timeout_valid),
        .timeout_session         (timeout_session),
        .rto_valid               (rto_valid),
        .rto_session             (rto_session),
        .req_valid               (req_valid),
        .req_session             (req_session),
        .req_type                (req_type),
        .expire_valid            (expire_valid),
        .expire_session          (expire_session),
        .expire_code             (expire_code)
    );

    // RTT estimation
    coa_timer_rtt #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_rtt (
        .clk            (clk),
        .rst            (rst),
        .time_now       (time_now_value),
        .rto_low        (rto_low),
        .rto_high       (rto_high),
        .rto_initial    (rto_initial),
        .open_valid     (init_valid),
        .open_session   (init_session),
        .close_valid    (close_valid),
        .close_session  (state_wr_session),
        .start_valid    (nxt_wr_valid),
        .start_session  (nxt_wr_session),
        .start_seq      (nxt_wr_value),
        .drop_valid     (rtx_sent_valid),
        .drop_session   (rtx_sent_session),
        .timeout_valid  (timeout_valid),
        .timeout_session(timeout_session),
        .seg_valid      (seg_valid),
        .seg_session    (seg_session),
        .seg_una_en     (seg_una_en),
        .seg_una        (seg_una),
        .done_valid     (rtt_done_valid),
        .done_session   (rtt_done_session),
        .done_rto       (rtt_done_rto)
    );

    assign time_now = time_now_value;

endmodule

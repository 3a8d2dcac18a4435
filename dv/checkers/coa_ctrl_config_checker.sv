// Configuration registers checker

module coa_ctrl_config_checker (
    input wire         clk,
    input wire         rst,
    input wire         config_write,
    input wire [ 10:0] cfg_bg_cap,
    input wire [ 19:0] cfg_rto_min,
    input wire [ 19:0] cfg_rto_max,
    input wire [ 19:0] cfg_rto_initial,
    input wire [ 31:0] cfg_keepalive_idle,
    input wire [ 31:0] cfg_keepalive_interval,
    input wire [ 31:0] cfg_time_wait,
    input wire [321:0] global_values,
    input wire [188:0] open_values
);

    // Written values clamped to their ranges
    assert property (@(posedge clk) disable iff (rst)
        cfg_bg_cap >= 11'd64 && cfg_bg_cap <= 11'd1518)
    else $error("coa_ctrl_config: BG_CAP outside 64 to 1518");
    assert property (@(posedge clk) disable iff (rst)
        cfg_rto_min >= 20'd50 && cfg_rto_min <= 20'd1000000 &&
            cfg_rto_max >= 20'd50 && cfg_rto_max <= 20'd1000000 &&
            cfg_rto_initial >= 20'd50 && cfg_rto_initial <= 20'd1000000)
    else $error("coa_ctrl_config: an RTO register outside 50 to 1000000");
    assert property (@(posedge clk) disable iff (rst)
        !cfg_keepalive_idle[31] && !cfg_keepalive_interval[31] && !cfg_time_wait[31])
    else $error("coa_ctrl_config: a 31-bit timer register with bit 31 set");

    // Registers change only on a write
    assert property (@(posedge clk) disable iff (rst)
        !config_write |=> $stable(global_values) && $stable(open_values))
    else $error("coa_ctrl_config: a register changed without a write");

endmodule

bind coa_ctrl_config coa_ctrl_config_checker u_coa_ctrl_config_checker (
    .clk                   (clk),
    .rst                   (rst),
    .config_write          (config_write),
    .cfg_bg_cap            (cfg_bg_cap),
    .cfg_rto_min           (cfg_rto_min),
    .cfg_rto_max           (cfg_rto_max),
    .cfg_rto_initial       (cfg_rto_initial),
    .cfg_keepalive_idle    (cfg_keepalive_idle),
    .cfg_keepalive_interval(cfg_keepalive_interval),
    .cfg_time_wait         (cfg_time_wait),
    .global_values({
        cfg_local_mac,
        cfg_local_ip,
        cfg_bg_cap,
        cfg_tick_increment,
        cfg_tick_modulus,
        cfg_rto_min,
        cfg_rto_max,
        cfg_rto_initial,
        cfg_retry_limit,
        cfg_delack_time,
        cfg_keepalive_idle,
        cfg_keepalive_interval,
        cfg_keepalive_count,
        cfg_time_wait,
        error_enable,
        event_enable
    }),
    .open_values({
        open_remote_mac,
        open_remote_ip,
        open_remote_port,
        open_local_port,
        open_mss,
        open_window,
        open_scale,
        open_isn
    })
);

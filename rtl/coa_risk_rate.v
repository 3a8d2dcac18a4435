// Risk session rate limiter

module coa_risk_rate #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Order start
    input wire                     order_start,
    input wire [SESSION_WIDTH-1:0] s_trig_session,

    // Take and give from the store
    input wire                     s_take_valid,
    input wire [SESSION_WIDTH-1:0] s_take_session,
    input wire                     s_give_valid,
    input wire [SESSION_WIDTH-1:0] s_give_session,

    // Microsecond tick
    input wire [15:0] cfg_tick_increment,
    input wire [15:0] cfg_tick_modulus,

    // Bucket of the trigger's session in cycle 1
    output wire rate_ok_valid,
    output wire rate_ok,

    // Host access
    input  wire        s_host_valid,
    output wire        s_host_ready,
    input  wire        s_host_write,
    input  wire [ 1:0] s_host_select,
    input  wire [10:0] s_host_index,
    input  wire [ 2:0] s_host_word,
    input  wire [63:0] s_host_wdata,
    output wire        m_host_done,
    output wire [63:0] m_host_rdata
);

    `include "coa_risk_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [SESSION_WIDTH-1:0] LAST_SESSION = SESSIONS - 1;
    localparam [16:0] ONE_TOKEN = 17'd256;
    localparam [TOKEN_WIDTH-1:0] TOKEN_STEP = 256;

    // Refill, give and take of one bucket in one cycle. The take comes after the cap, so a
    // full bucket that is refilled and taken from in one cycle ends one token below full.
    function [TOKEN_WIDTH-1:0] bucket_update;
        input [TOKEN_WIDTH-1:0] tokens;
        input [16:0] added;
        input capped;
        input [TOKEN_WIDTH-1:0] cap;
        input take;
        reg [TOKEN_WIDTH:0] sum;
        reg [TOKEN_WIDTH-1:0] sum_less;
        reg [TOKEN_WIDTH-1:0] cap_less;
        reg over;
        begin
            sum = {1'b0, tokens} + {{(TOKEN_WIDTH - 16) {1'b0}}, added};
            sum_less = sum[TOKEN_WIDTH-1:0] - TOKEN_STEP;
            cap_less = cap - TOKEN_STEP;
            over = capped && (sum > {1'b0, cap});
            if (!take) begin
                bucket_update = over ? cap : sum[TOKEN_WIDTH-1:0];
            end else if (over) begin
                bucket_update = (cap[TOKEN_WIDTH-1:8] != 0) ? cap_less : {TOKEN_WIDTH{1'b0}};
            end else begin
                // A sum within the cap fits the bucket
                bucket_update = (sum[TOKEN_WIDTH-1:8] != 0) ? sum_less : {TOKEN_WIDTH{1'b0}};
            end
        end
    endfunction

    // Tick phase
    reg [15:0] phase_reg;
    wire [16:0] phase_sum = {1'b0, phase_reg} + {1'b0, cfg_tick_increment};
    wire tick = phase_sum >= {1'b0, cfg_tick_modulus};
    /* verilator lint_off UNUSEDSIGNAL */
    // The wrapped phase is below the increment, so its top bit is always clear
    wire [16:0] phase_wrap = phase_sum - {1'b0, cfg_tick_modulus};
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (rst) begin
            phase_reg <= 16'd0;
        end else begin
            phase_reg <= tick ? phase_wrap[15:0] : phase_sum[15:0];
        end
    end

    // Refill pass, reading session s one cycle ahead of its visit
    reg pass_active_reg;
    reg pass_again_reg;
    reg [SESSION_WIDTH-1:0] pass_index_reg;

    wire refill_read = pass_active_reg || tick;
    wire [SESSION_WIDTH-1:0] refill_session = pass_active_reg ? pass_index_reg :
        {SESSION_WIDTH{1'b0}};

    always @(posedge clk) begin
        if (rst) begin
            pass_active_reg <= 1'b0;
            pass_again_reg  <= 1'b0;
            pass_index_reg  <= {SESSION_WIDTH{1'b0}};
        end else if (pass_active_reg) begin
            if (pass_index_reg == LAST_SESSION) begin
                // Start the pass of a tick that came during this one
                pass_active_reg <= pass_again_reg || tick;
                pass_again_reg  <= 1'b0;
                pass_index_reg  <= {SESSION_WIDTH{1'b0}};
            end else begin
                pass_again_reg <= pass_again_reg || tick;
                pass_index_reg <= pass_index_reg + 1'b1;
            end
        end else if (tick) begin
            pass_active_reg <= SESSIONS > 1;
            pass_index_reg  <= {{(SESSION_WIDTH - 1) {1'b0}}, 1'b1};
        end
    end

    reg visit_valid_reg;
    reg [SESSION_WIDTH-1:0] visit_session_reg;

    always @(posedge clk) begin
        if (rst) begin
            visit_valid_reg <= 1'b0;
        end else begin
            visit_valid_reg <= refill_read;
        end
        visit_session_reg <= refill_session;
    end

    // Host request, served in its handshake cycle when its port is free
    reg host_busy_reg;
    reg host_waiting_reg;
    reg host_write_reg;
    reg [1:0] host_select_reg;
    reg [10:0] host_index_reg;
    reg [2:0] host_word_reg;
    reg [15:0] host_wdata_reg;

    wire host_handshake = s_host_valid && s_host_ready;
    wire request_valid = host_waiting_reg || host_handshake;
    wire request_write = host_waiting_reg ? host_write_reg : s_host_write;
    wire [1:0] request_select = host_waiting_reg ? host_select_reg : s_host_select;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low bits of the index and data are used
    wire [10:0] request_index = host_waiting_reg ? host_index_reg : s_host_index;
    wire [63:0] request_wdata = host_waiting_reg ? {48'd0, host_wdata_reg} : s_host_wdata;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2:0] request_word = host_waiting_reg ? host_word_reg : s_host_word;
    wire [SESSION_WIDTH-1:0] request_session = request_index[SESSION_WIDTH-1:0];
    wire request_config = (request_select == HOST_RATE_SESSION) &&
        ((request_word == HOST_RATE_RATE) || (request_word == HOST_RATE_BURST));
    wire request_tokens = (request_select == HOST_RATE_SESSION) &&
        (request_word == HOST_RATE_TOKENS) && !request_write;
    wire request_burst = request_word == HOST_RATE_BURST;

    // Configuration reads share the give's port and wait for a cycle without a give
    wire take_config_write = request_valid && request_config && request_write;
    wire take_config_read = request_valid && request_config && !request_write && !s_give_valid;
    wire take_tokens = request_valid && request_tokens;
    wire take_other = request_valid && !request_config && !request_tokens;
    wire host_served = take_config_write || take_config_read || take_tokens || take_other;

    assign s_host_ready = !host_busy_reg && !rst;

    // Rate and burst, one copy for the refill pass and one for gives and the host
    wire [15:0] refill_rate;
    wire [15:0] refill_burst;
    wire [15:0] host_rate;
    wire [15:0] give_burst;
    wire rate_write = take_config_write && !request_burst;
    wire burst_write = take_config_write && request_burst;

    coa_ram_1r1w #(
        .WIDTH     (16),
        .DEPTH     (SESSIONS),
        .ADDR_WIDTH(SESSION_WIDTH)
    ) u_refill_rate_ram (
        .clk    (clk),
        .wr_en  (rate_write),
        .wr_addr(request_session),
        .wr_data(request_wdata[15:0]),
        .rd_en  (refill_read),
        .rd_addr(refill_session),
        .rd_data(refill_rate)
    );

    coa_ram_1r1w #(
        .WIDTH     (16),
        .DEPTH     (SESSIONS),
        .ADDR_WIDTH(SESSION_WIDTH)
    ) u_refill_burst_ram (
        .clk    (clk),
        .wr_en  (burst_write),
        .wr_addr(request_session),
        .wr_data(request_wdata[15:0]),
        .rd_en  (refill_read),
        .rd_addr(refill_session),
        .rd_data(refill_burst)
    );

    coa_ram_1r1w #(
        .WIDTH     (16),
        .DEPTH     (SESSIONS),
        .ADDR_WIDTH(SESSION_WIDTH)
    ) u_host_rate_ram (
        .clk    (clk),
        .wr_en  (rate_write),
        .wr_addr(request_session),
        .wr_data(request_wdata[15:0]),
        .rd_en  (take_config_read),
        .rd_addr(request_session),
        .rd_data(host_rate)
    );

    coa_ram_1r1w #(
        .WIDTH     (16),
        .DEPTH     (SESSIONS),
        .ADDR_WIDTH(SESSION_WIDTH)
    ) u_give_burst_ram (
        .clk    (clk),
        .wr_en  (burst_write),
        .wr_addr(request_session),
        .wr_data(request_wdata[15:0]),
        .rd_en  (s_give_valid || take_config_read),
        .rd_addr(s_give_valid ? s_give_session : request_session),
        .rd_data(give_burst)
    );

    // A give is capped in the cycle after it, once its burst is read. Until then the
    // bucket holds the value before the give, and every reader applies the give itself.
    reg give_pending_reg;
    reg [SESSION_WIDTH-1:0] give_session_reg;

    always @(posedge clk) begin
        if (rst) begin
            give_pending_reg <= 1'b0;
        end else begin
            give_pending_reg <= s_give_valid;
        end
        give_session_reg <= s_give_session;
    end

    // Buckets
    wire [TOKEN_WIDTH-1:0] tokens_table[0:SESSIONS-1];
    wire [TOKEN_WIDTH-1:0] visit_cap = {refill_burst, 8'd0};
    wire [TOKEN_WIDTH-1:0] give_cap = {give_burst, 8'd0};
    wire [16:0] visit_added = {1'b0, refill_rate};

    // Match the three buckets that can change in one cycle. A visit and a pending give read
    // their bursts in the same cycle, so either cap serves when they meet.
    wire visit_on_give = give_pending_reg && visit_valid_reg &&
        (visit_session_reg == give_session_reg);
    wire take_on_give = give_pending_reg && s_take_valid && (s_take_session == give_session_reg);
    wire take_on_visit = visit_valid_reg && s_take_valid && (s_take_session == visit_session_reg);

    // Update each of them with every change that meets it
    wire [TOKEN_WIDTH-1:0] give_result = bucket_update(
        tokens_table[give_session_reg],
        ONE_TOKEN + (visit_on_give ? visit_added : 17'd0),
        1'b1,
        give_cap,
        take_on_give
    );
    wire [TOKEN_WIDTH-1:0] visit_result = bucket_update(
        tokens_table[visit_session_reg],
        visit_added + (visit_on_give ? ONE_TOKEN : 17'd0),
        1'b1,
        visit_cap,
        take_on_visit
    );
    wire [TOKEN_WIDTH-1:0] take_result = bucket_update(
        tokens_table[s_take_session],
        (take_on_give ? ONE_TOKEN : 17'd0) + (take_on_visit ? visit_added : 17'd0),
        take_on_give || take_on_visit,
        take_on_visit ? visit_cap : give_cap,
        1'b1
    );

    genvar s;
    generate
        for (s = 0; s < SESSIONS; s = s + 1) begin : g_session
            localparam [SESSION_WIDTH-1:0] INDEX = s;

            reg [TOKEN_WIDTH-1:0] tokens_reg;

            wire take_hit = s_take_valid && (s_take_session == INDEX);
            wire visit_hit = visit_valid_reg && (visit_session_reg == INDEX);
            wire give_hit = give_pending_reg && (give_session_reg == INDEX);

            // Write the slot that covers this session
            always @(posedge clk) begin
                if (rst) begin
                    tokens_reg <= {TOKEN_WIDTH{1'b0}};
                end else if (take_hit) begin
                    tokens_reg <= take_result;
                end else if (visit_hit) begin
                    tokens_reg <= visit_result;
                end else if (give_hit) begin
                    tokens_reg <= give_result;
                end
            end

            assign tokens_table[s] = tokens_reg;
        end
    endgenerate

    // Compare the trigger's bucket in cycle 1
    reg check_reg;
    reg [SESSION_WIDTH-1:0] check_session_reg;
    reg rate_ok_valid_reg;
    reg rate_ok_reg;

    wire check_on_give = give_pending_reg && (give_session_reg == check_session_reg);
    wire check_ok = check_on_give ? (give_burst != 16'd0) :
        (tokens_table[check_session_reg][TOKEN_WIDTH-1:8] != 0);

    always @(posedge clk) begin
        if (rst) begin
            check_reg <= 1'b0;
            rate_ok_valid_reg <= 1'b0;
        end else begin
            check_reg <= order_start;
            rate_ok_valid_reg <= check_reg;
        end
        check_session_reg <= s_trig_session;
        rate_ok_reg <= check_ok;
    end

    assign rate_ok_valid = rate_ok_valid_reg;
    assign rate_ok = rate_ok_reg;

    // Bucket as held in this cycle, with a pending give applied
    wire [TOKEN_WIDTH-1:0] host_tokens = tokens_table[request_session];
    wire [TOKEN_WIDTH:0] host_given = {1'b0, host_tokens} + {{(TOKEN_WIDTH - 16) {1'b0}}, ONE_TOKEN};
    wire host_on_give = give_pending_reg && (give_session_reg == request_session);
    wire [TOKEN_WIDTH-1:0] host_held = !host_on_give ? host_tokens :
        (host_given > {1'b0, give_cap}) ? give_cap : host_given[TOKEN_WIDTH-1:0];

    // Answer the host
    reg host_done_reg;
    reg fetch_config_reg;
    reg fetch_burst_reg;
    reg [63:0] host_rdata_reg;

    always @(posedge clk) begin
        if (host_handshake) begin
            host_write_reg  <= s_host_write;
            host_select_reg <= s_host_select;
            host_index_reg  <= s_host_index;
            host_word_reg   <= s_host_word;
            host_wdata_reg  <= s_host_wdata[15:0];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            host_busy_reg <= 1'b0;
            host_waiting_reg <= 1'b0;
            host_done_reg <= 1'b0;
            fetch_config_reg <= 1'b0;
        end else begin
            host_done_reg <= take_config_write || take_tokens || take_other || fetch_config_reg;
            fetch_config_reg <= take_config_read;
            if (host_handshake) begin
                host_busy_reg <= 1'b1;
            end else if (host_done_reg) begin
                host_busy_reg <= 1'b0;
            end
            host_waiting_reg <= request_valid && !host_served;
        end
        fetch_burst_reg <= request_burst;
    end

    always @(posedge clk) begin
        if (fetch_config_reg) begin
            host_rdata_reg <= {48'd0, fetch_burst_reg ? give_burst : host_rate};
        end else if (take_tokens) begin
            host_rdata_reg <= {{(64 - TOKEN_WIDTH) {1'b0}}, host_held};
        end else if (take_config_write || take_other) begin
            host_rdata_reg <= 64'd0;
        end
    end

    assign m_host_done  = host_done_reg;
    assign m_host_rdata = host_rdata_reg;

endmodule

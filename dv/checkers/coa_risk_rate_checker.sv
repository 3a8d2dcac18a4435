// Risk rate limiter checker

module coa_risk_rate_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input wire                     order_start,
    input wire [SESSION_WIDTH-1:0] s_trig_session,
    input wire                     s_take_valid,
    input wire [SESSION_WIDTH-1:0] s_take_session,
    input wire                     s_give_valid,
    input wire [SESSION_WIDTH-1:0] s_give_session,
    input wire [             15:0] cfg_tick_increment,
    input wire [             15:0] cfg_tick_modulus,
    input wire                     rate_ok_valid,
    input wire                     rate_ok,
    input wire                     s_host_valid,
    input wire                     s_host_ready,
    input wire                     s_host_write,
    input wire [              1:0] s_host_select,
    input wire [             10:0] s_host_index,
    input wire [              2:0] s_host_word,
    input wire [             63:0] s_host_wdata,
    input wire                     m_host_done,
    input wire [             63:0] m_host_rdata,

    // Tick, visits and the bucket as the unit holds it
    input wire                     tick,
    input wire                     visit_valid,
    input wire [SESSION_WIDTH-1:0] visit_session,
    input wire [             23:0] buckets      [0:(1<<SESSION_WIDTH)-1],
    input wire                     give_pending,
    input wire [SESSION_WIDTH-1:0] give_session,
    input wire [             15:0] give_burst
);

    `include "coa_risk_defs.vh"

    // Formal proof properties

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [SESSION_WIDTH-1:0] LAST_SESSION = SESSIONS - 1;
    localparam [TOKEN_WIDTH-1:0] ONE = 256;

    // Tick: add the increment every cycle, and subtract the modulus once the sum reaches it
    reg [15:0] phase_reg;
    wire [16:0] phase_sum = {1'b0, phase_reg} + {1'b0, cfg_tick_increment};
    wire tick_expected = phase_sum >= {1'b0, cfg_tick_modulus};
    wire [16:0] phase_next = tick_expected ? phase_sum - {1'b0, cfg_tick_modulus} : phase_sum;

    always @(posedge clk) begin
        if (rst) phase_reg <= 16'd0;
        else phase_reg <= phase_next[15:0];
    end

    tick_matches :
    assert property (@(posedge clk) disable iff (rst) tick == tick_expected);

    // Refill passes: a tick in cycle T visits session s in cycle T + 1 + s, and a tick during a
    // pass starts one more pass when it ends
    reg pass_reg;
    reg again_reg;
    reg [SESSION_WIDTH-1:0] next_reg;
    reg visit_reg;
    reg [SESSION_WIDTH-1:0] visit_session_reg;

    always @(posedge clk) begin
        if (rst) begin
            pass_reg  <= 1'b0;
            again_reg <= 1'b0;
            next_reg  <= '0;
            visit_reg <= 1'b0;
        end else begin
            visit_reg <= pass_reg || tick_expected;
            if (pass_reg && next_reg == LAST_SESSION) begin
                pass_reg  <= again_reg || tick_expected;
                again_reg <= 1'b0;
                next_reg  <= '0;
            end else if (pass_reg) begin
                again_reg <= again_reg || tick_expected;
                next_reg  <= next_reg + 1'b1;
            end else if (tick_expected) begin
                pass_reg <= SESSIONS > 1;
                next_reg <= SESSION_WIDTH'(1);
            end
        end
        visit_session_reg <= pass_reg ? next_reg : '0;
    end

    visit_matches :
    assert property (@(posedge clk) disable iff (rst)
        visit_valid == visit_reg && (!visit_reg || visit_session == visit_session_reg));

    // Rate and burst of every session as written, and one cycle later. A session is followed
    // once both words were written, from then on or from the next reset.
    wire host_handshake = s_host_valid && s_host_ready;
    wire host_config = host_handshake && s_host_write && s_host_select == HOST_RATE_SESSION;
    wire [SESSION_WIDTH-1:0] host_session = s_host_index[SESSION_WIDTH-1:0];
    reg [15:0] rate_reg[0:SESSIONS-1];
    reg [15:0] rate_1_reg[0:SESSIONS-1];
    reg [15:0] burst_reg[0:SESSIONS-1];
    reg [15:0] burst_1_reg[0:SESSIONS-1];
    reg [SESSIONS-1:0] rate_known_reg = '0;
    reg [SESSIONS-1:0] burst_known_reg = '0;
    reg [SESSIONS-1:0] known_1_reg = '0;
    reg [SESSIONS-1:0] followed_reg = '0;
    integer s;

    always @(posedge clk) begin
        for (s = 0; s < SESSIONS; s = s + 1) begin
            rate_1_reg[s]  <= rate_reg[s];
            burst_1_reg[s] <= burst_reg[s];
        end
        if (host_config && s_host_word == HOST_RATE_RATE) begin
            rate_reg[host_session] <= s_host_wdata[15:0];
            rate_known_reg[host_session] <= 1'b1;
        end
        if (host_config && s_host_word == HOST_RATE_BURST) begin
            burst_reg[host_session] <= s_host_wdata[15:0];
            burst_known_reg[host_session] <= 1'b1;
        end
        known_1_reg <= rate_known_reg & burst_known_reg;
    end

    // Bucket of every session as held in each cycle. A visit's rate and a give are added and
    // capped at 256 x burst, the rate at the visit's burst and the give at the give's, and then
    // a take subtracts one token, never below zero.
    reg [TOKEN_WIDTH-1:0] tokens_reg[0:SESSIONS-1];
    reg [TOKEN_WIDTH-1:0] held[0:SESSIONS-1];

    function automatic [TOKEN_WIDTH-1:0] bucket_next(input [TOKEN_WIDTH-1:0] tokens, input visit,
                                                     input [15:0] rate, input [15:0] visit_burst,
                                                     input give, input [15:0] give_burst_word,
                                                     input take);
        reg [TOKEN_WIDTH+1:0] value;
        value = {2'd0, tokens};
        if (visit) begin
            value = value + {10'd0, rate};
            if (value > {2'd0, visit_burst, 8'd0}) value = {2'd0, visit_burst, 8'd0};
        end
        if (give) begin
            value = value + {2'd0, ONE};
            if (value > {2'd0, give_burst_word, 8'd0}) value = {2'd0, give_burst_word, 8'd0};
        end
        if (take) value = value >= {2'd0, ONE} ? value - {2'd0, ONE} : '0;
        return value[TOKEN_WIDTH-1:0];
    endfunction

    always @(*) begin
        for (s = 0; s < SESSIONS; s = s + 1) begin
            held[s] = buckets[s];
            if (give_pending && give_session == s[SESSION_WIDTH-1:0]) begin
                held[s] = {1'b0, buckets[s]} + {1'b0, ONE} > {1'b0, give_burst, 8'd0} ?
                    {give_burst, 8'd0} : buckets[s] + ONE;
            end
        end
    end

    // Start a session's bucket from the unit's own once its rate and burst are known
    always @(posedge clk) begin
        for (s = 0; s < SESSIONS; s = s + 1) begin
            if (rst) begin
                tokens_reg[s] <= '0;
            end else begin
                tokens_reg[s] <= bucket_next(followed_reg[s] ? tokens_reg[s] : held[s],
                    visit_reg && visit_session_reg == s[SESSION_WIDTH-1:0], rate_1_reg[s], burst_1_reg[s],
                    s_give_valid && s_give_session == s[SESSION_WIDTH-1:0], burst_reg[s],
                    s_take_valid && s_take_session == s[SESSION_WIDTH-1:0]);
            end
            if (known_1_reg[s]) followed_reg[s] <= 1'b1;
        end
    end

    // Take and give every token exactly once: the bucket follows every take, give and visit
    generate
        genvar g;
        for (g = 0; g < SESSIONS; g = g + 1) begin : g_session
            bucket_matches :
            assert property (@(posedge clk) disable iff (rst) followed_reg[g] |-> held[g] == tokens_reg[g]);
        end
    endgenerate

    // Answer a trigger with the bucket held in its cycle 1, and the host with the bucket held
    reg check_1_reg;
    reg check_2_reg;
    reg [SESSION_WIDTH-1:0] check_session_reg;
    reg check_followed_reg;
    reg check_ok_reg;
    reg tokens_read_reg;
    reg [TOKEN_WIDTH-1:0] tokens_read_value_reg;
    wire tokens_request = host_handshake && !s_host_write && s_host_select == HOST_RATE_SESSION &&
        s_host_word == HOST_RATE_TOKENS && followed_reg[host_session];

    always @(posedge clk) begin
        if (rst) begin
            check_1_reg <= 1'b0;
            check_2_reg <= 1'b0;
            tokens_read_reg <= 1'b0;
        end else begin
            check_1_reg <= order_start;
            check_2_reg <= check_1_reg;
            tokens_read_reg <= tokens_request;
        end
        check_session_reg <= s_trig_session;
        check_followed_reg <= followed_reg[check_session_reg];
        check_ok_reg <= tokens_reg[check_session_reg] >= ONE;
        tokens_read_value_reg <= tokens_reg[host_session];
    end

    rate_ok_timing :
    assert property (@(posedge clk) disable iff (rst) rate_ok_valid == check_2_reg);
    rate_ok_value :
    assert property (@(posedge clk) disable iff (rst) check_2_reg && check_followed_reg |-> rate_ok == check_ok_reg);
    tokens_read :
    assert property (@(posedge clk) disable iff (rst)
        tokens_read_reg |-> m_host_done && m_host_rdata == 64'(tokens_read_value_reg));

    // End of formal proof properties

endmodule

bind coa_risk_rate coa_risk_rate_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_risk_rate_checker (
    .clk               (clk),
    .rst               (rst),
    .order_start       (order_start),
    .s_trig_session    (s_trig_session),
    .s_take_valid      (s_take_valid),
    .s_take_session    (s_take_session),
    .s_give_valid      (s_give_valid),
    .s_give_session    (s_give_session),
    .cfg_tick_increment(cfg_tick_increment),
    .cfg_tick_modulus  (cfg_tick_modulus),
    .rate_ok_valid     (rate_ok_valid),
    .rate_ok           (rate_ok),
    .s_host_valid      (s_host_valid),
    .s_host_ready      (s_host_ready),
    .s_host_write      (s_host_write),
    .s_host_select     (s_host_select),
    .s_host_index      (s_host_index),
    .s_host_word       (s_host_word),
    .s_host_wdata      (s_host_wdata),
    .m_host_done       (m_host_done),
    .m_host_rdata      (m_host_rdata),
    .tick              (tick),
    .visit_valid       (visit_valid_reg),
    .visit_session     (visit_session_reg),
    .buckets           (tokens_table),
    .give_pending      (give_pending_reg),
    .give_session      (give_session_reg),
    .give_burst        (give_burst)
);

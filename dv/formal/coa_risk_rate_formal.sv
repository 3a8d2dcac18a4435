// Risk rate limiter proof harness

module coa_risk_rate_formal #(
    parameter SESSION_WIDTH = 1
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

    input wire        s_host_valid,
    input wire        s_host_write,
    input wire [ 1:0] s_host_select,
    input wire [10:0] s_host_index,
    input wire [ 2:0] s_host_word,
    input wire [63:0] s_host_wdata,

    // Watched session, chosen freely and held
    input wire [SESSION_WIDTH-1:0] watch_session
);

    `include "coa_risk_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [SESSION_WIDTH-1:0] LAST_SESSION = SESSIONS - 1;
    localparam [TOKEN_WIDTH-1:0] ONE = 256;

    wire rate_ok_valid;
    wire rate_ok;
    wire s_host_ready;
    wire m_host_done;
    wire [63:0] m_host_rdata;

    coa_risk_rate #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) dut (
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
        .m_host_rdata      (m_host_rdata)
    );

    // Start in reset, watch a fixed session
    reg started_reg = 1'b0;
    reg settled_reg = 1'b0;
    always @(posedge clk) begin
        started_reg <= 1'b1;
        settled_reg <= started_reg;
    end
    always @(*) if (!started_reg) assume (rst);

    reg [SESSION_WIDTH-1:0] watch_reg;
    always @(posedge clk) watch_reg <= watch_session;
    always @(*) assume (watch_session == watch_reg);

    // Host requests of the watched session
    wire host_handshake = s_host_valid && s_host_ready;
    wire host_watched = s_host_index[SESSION_WIDTH-1:0] == watch_reg;
    wire host_rate = s_host_select == HOST_RATE_SESSION && s_host_word == HOST_RATE_RATE;
    wire host_burst = s_host_select == HOST_RATE_SESSION && s_host_word == HOST_RATE_BURST;
    wire host_tokens = s_host_select == HOST_RATE_SESSION && s_host_word == HOST_RATE_TOKENS &&
        !s_host_write;
    wire rate_write = host_handshake && s_host_write && host_rate && host_watched;
    wire burst_write = host_handshake && s_host_write && host_burst && host_watched;

    // Rate and burst with every write that landed up to the previous cycle, and one cycle later
    reg [15:0] rate_reg;
    reg [15:0] rate_1_reg;
    reg [15:0] burst_reg;
    reg [15:0] burst_1_reg;
    always @(posedge clk) begin
        if (rate_write) rate_reg <= s_host_wdata[15:0];
        if (burst_write) burst_reg <= s_host_wdata[15:0];
        rate_1_reg  <= rate_reg;
        burst_1_reg <= burst_reg;
    end

    // Tick: add the increment every cycle, and subtract the modulus once the sum reaches it
    reg [15:0] phase_reg;
    wire [16:0] phase_sum = {1'b0, phase_reg} + {1'b0, cfg_tick_increment};
    wire tick = phase_sum >= {1'b0, cfg_tick_modulus};
    wire [16:0] phase_next = tick ? phase_sum - {1'b0, cfg_tick_modulus} : phase_sum;
    always @(posedge clk) begin
        if (rst) phase_reg <= 16'd0;
        else phase_reg <= phase_next[15:0];
    end

    // Refill passes: a tick in cycle T visits session s in cycle T + 1 + s, and a tick during a
    // pass starts one more pass when it ends
    reg pass_reg;
    reg again_reg;
    reg [SESSION_WIDTH-1:0] next_reg;
    reg visit_reg;
    reg [SESSION_WIDTH-1:0] visit_session_reg;
    wire visit_now = pass_reg || tick;
    always @(posedge clk) begin
        if (rst) begin
            pass_reg  <= 1'b0;
            again_reg <= 1'b0;
            next_reg  <= {SESSION_WIDTH{1'b0}};
            visit_reg <= 1'b0;
        end else begin
            visit_reg <= visit_now;
            if (pass_reg && next_reg == LAST_SESSION) begin
                pass_reg  <= again_reg || tick;
                again_reg <= 1'b0;
                next_reg  <= {SESSION_WIDTH{1'b0}};
            end else if (pass_reg) begin
                again_reg <= again_reg || tick;
                next_reg  <= next_reg + 1'b1;
            end else if (tick) begin
                pass_reg <= SESSIONS > 1;
                next_reg <= {{(SESSION_WIDTH - 1) {1'b0}}, 1'b1};
            end
        end
        visit_session_reg <= pass_reg ? next_reg : {SESSION_WIDTH{1'b0}};
    end
    wire visit = visit_reg && visit_session_reg == watch_reg;

    // Bucket of the watched session as held in each cycle. A visit's rate and a give are added
    // and capped at 256 x burst, and then a take subtracts one token, never below zero. A visit
    // uses the burst of the writes two cycles back and a give that of the previous cycle, so
    // when they meet just after a burst write, the rate is capped at the old burst and the give
    // at the new one.
    wire give = s_give_valid && s_give_session == watch_reg;
    wire take = s_take_valid && s_take_session == watch_reg;
    reg [TOKEN_WIDTH-1:0] tokens_reg;
    reg [TOKEN_WIDTH+1:0] visited;
    reg [TOKEN_WIDTH+1:0] given;
    reg [TOKEN_WIDTH-1:0] tokens_next;
    wire [TOKEN_WIDTH+1:0] visit_cap = {2'd0, burst_1_reg, 8'd0};
    wire [TOKEN_WIDTH+1:0] give_cap = {2'd0, burst_reg, 8'd0};
    always @(*) begin
        visited = {2'd0, tokens_reg} + {10'd0, rate_1_reg};
        if (!visit) visited = {2'd0, tokens_reg};
        else if (visited > visit_cap) visited = visit_cap;
        given = visited + {2'd0, ONE};
        if (!give) given = visited;
        else if (given > give_cap) given = give_cap;
        if (!take) tokens_next = given[TOKEN_WIDTH-1:0];
        else if (given >= {2'd0, ONE}) tokens_next = given[TOKEN_WIDTH-1:0] - ONE;
        else tokens_next = {TOKEN_WIDTH{1'b0}};
    end
    always @(posedge clk) begin
        if (rst) tokens_reg <= {TOKEN_WIDTH{1'b0}};
        else tokens_reg <= tokens_next;
    end

    // Start after the reset cycle from the configured words, the same in every copy because
    // software wrote them
    wire [15:0] refill_rate_word = dut.u_refill_rate_ram.u_formal_ram.data[watch_reg];
    wire [15:0] refill_burst_word = dut.u_refill_burst_ram.u_formal_ram.data[watch_reg];
    wire [15:0] give_burst_word = dut.u_give_burst_ram.u_formal_ram.data[watch_reg];
    always @(*) begin
        if (started_reg && !settled_reg) begin
            assume (rate_reg == refill_rate_word && burst_reg == refill_burst_word &&
                burst_reg == give_burst_word);
        end
    end

    // Contract of the store and the registers
    always @(*) begin
        if (started_reg && !rst) begin
            // Take and give one update a cycle
            assume (!(s_take_valid && s_give_valid));

            // Keep the modulus above the increment and address only sessions the build has
            assume (cfg_tick_modulus > cfg_tick_increment);
            assume (!host_handshake || s_host_index < SESSIONS);
        end
    end

    // Bucket as the unit holds it, with a pending give applied
    reg [TOKEN_WIDTH*SESSIONS-1:0] buckets;
    genvar s;
    generate
        for (s = 0; s < SESSIONS; s = s + 1) begin : g_bucket
            always @(*) buckets[s*TOKEN_WIDTH+:TOKEN_WIDTH] = dut.g_session[s].tokens_reg;
        end
    endgenerate
    wire give_pending = dut.give_pending_reg && dut.give_session_reg == watch_reg;
    wire [TOKEN_WIDTH-1:0] stored = buckets[watch_reg*TOKEN_WIDTH+:TOKEN_WIDTH];
    wire [TOKEN_WIDTH:0] stored_given = {1'b0, stored} + {1'b0, ONE};
    wire [TOKEN_WIDTH-1:0] stored_cap = {dut.give_burst, 8'd0};
    wire [TOKEN_WIDTH-1:0] held = !give_pending ? stored :
        stored_given > {1'b0, stored_cap} ? stored_cap : stored_given[TOKEN_WIDTH-1:0];

    // Answers: the trigger's bucket in cycle 1 and the host's token read
    reg check_1_reg;
    reg check_2_reg;
    reg check_watched_1_reg;
    reg check_watched_2_reg;
    reg check_ok_2_reg;
    reg tokens_read_reg;
    reg [TOKEN_WIDTH-1:0] tokens_read_value_reg;
    always @(posedge clk) begin
        if (rst) begin
            check_1_reg <= 1'b0;
            check_2_reg <= 1'b0;
            tokens_read_reg <= 1'b0;
        end else begin
            check_1_reg <= order_start;
            check_2_reg <= check_1_reg;
            tokens_read_reg <= host_handshake && host_tokens && host_watched;
        end
        check_watched_1_reg <= s_trig_session == watch_reg;
        check_watched_2_reg <= check_watched_1_reg;
        check_ok_2_reg <= tokens_reg >= ONE;
        tokens_read_value_reg <= tokens_reg;
    end

    // Take and give every token exactly once: the bucket follows every take, give and visit
    bucket_matches :
    assert property (@(posedge clk) !started_reg || rst || held == tokens_reg);

    // Tick and visit as the specification gives them
    tick_matches :
    assert property (@(posedge clk) !started_reg || rst || dut.tick == tick);
    visit_matches :
    assert property (@(posedge clk) !started_reg || rst ||
        (dut.visit_valid_reg && dut.visit_session_reg == watch_reg) == visit);

    // Answer a trigger with the bucket held in its cycle 1, and the host with the bucket held
    rate_ok_matches :
    assert property (@(posedge clk) !started_reg || rst || rate_ok_valid == check_2_reg);
    rate_ok_value :
    assert property (@(posedge clk) !started_reg || rst || !check_2_reg || !check_watched_2_reg ||
        rate_ok == check_ok_2_reg);
    tokens_read :
    assert property (@(posedge clk) !started_reg || rst || !tokens_read_reg ||
        (m_host_done && m_host_rdata == {{(64 - TOKEN_WIDTH) {1'b0}}, tokens_read_value_reg}));

    // Lemmas tying the unit to the harness, so the induction closes
    lemma_words :
    assert property (@(posedge clk) !settled_reg ||
        (refill_rate_word == rate_reg && refill_burst_word == burst_reg && give_burst_word == burst_reg));
    wire [2:0] host_stage = {dut.host_waiting_reg, dut.fetch_config_reg, dut.host_done_reg};
    lemma_host_stage :
    assert property (@(posedge clk) !started_reg || rst ||
        (dut.host_busy_reg == |host_stage && (host_stage & (host_stage - 3'd1)) == 3'd0));
    lemma_host :
    assert property (@(posedge clk) !started_reg || rst || !dut.host_waiting_reg ||
        (!dut.host_write_reg && dut.host_select_reg == HOST_RATE_SESSION &&
        (dut.host_word_reg == HOST_RATE_RATE || dut.host_word_reg == HOST_RATE_BURST)));
    lemma_pass :
    assert property (@(posedge clk) !started_reg || rst ||
        (dut.phase_reg == phase_reg && dut.pass_active_reg == pass_reg && dut.pass_again_reg == again_reg &&
        dut.pass_index_reg == next_reg && dut.visit_valid_reg == visit_reg &&
        (!visit_reg || dut.visit_session_reg == visit_session_reg)));
    lemma_visit_words :
    assert property (@(posedge clk) !started_reg || rst || !visit ||
        (dut.refill_rate == rate_1_reg && dut.refill_burst == burst_1_reg));
    lemma_give_word :
    assert property (@(posedge clk) !started_reg || rst || !give_pending || dut.give_burst == burst_1_reg);
    lemma_check :
    assert property (@(posedge clk) !started_reg || rst ||
        (dut.check_reg == check_1_reg && dut.rate_ok_valid_reg == check_2_reg &&
        (!check_1_reg || (dut.check_session_reg == watch_reg) == check_watched_1_reg)));

    // Reach a take and a give of the watched session meeting a visit, and an empty bucket taken
    cover_take_on_give :
    cover property (@(posedge clk) !rst && take && give_pending && visit);
    cover_floor :
    cover property (@(posedge clk) !rst && take && tokens_reg != 0 && tokens_reg < ONE);
    cover_capped :
    cover property (@(posedge clk) !rst && give && {2'd0, tokens_reg} == give_cap && burst_reg != 16'd0);
    cover_burst_meets :
    cover property (@(posedge clk) !rst && visit && give && burst_reg != burst_1_reg);

endmodule

// Expose the RAM words, which a hierarchical name cannot read
module coa_risk_rate_formal_words #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH-1:0] data[0:DEPTH-1]
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule

bind coa_ram_1r1w coa_risk_rate_formal_words #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_formal_ram (
    .data(g_flops.mem)
);

// Round-trip time estimator

module coa_timer_rtt #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input wire [31:0] time_now,
    input wire [19:0] rto_low,
    input wire [19:0] rto_high,
    input wire [19:0] rto_initial,

    // Session open and close
    input wire                     open_valid,
    input wire [SESSION_WIDTH-1:0] open_session,
    input wire                     close_valid,
    input wire [SESSION_WIDTH-1:0] close_session,

    // Sample start and Karn drops
    input wire                     start_valid,
    input wire [SESSION_WIDTH-1:0] start_session,
    input wire [             31:0] start_seq,
    input wire                     drop_valid,
    input wire [SESSION_WIDTH-1:0] drop_session,
    input wire                     timeout_valid,
    input wire [SESSION_WIDTH-1:0] timeout_session,

    // Segments from the parser
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire [             31:0] seg_una,

    // Base RTO after the segment
    output wire                     done_valid,
    output wire [SESSION_WIDTH-1:0] done_session,
    output wire [             19:0] done_rto
);

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam RTT_WIDTH = 20;
    localparam SCALED_WIDTH = RTT_WIDTH + 3;
    localparam STEPS = 8;
    localparam [RTT_WIDTH-1:0] RTT_LIMIT = {RTT_WIDTH{1'b1}};

    // Running samples
    reg [SESSIONS-1:0] sample_valid_reg;
    reg [SESSIONS-1:0] sample_syn_reg;
    reg [31:0] sample_seq_mem[0:SESSIONS-1];
    reg [31:0] sample_time_mem[0:SESSIONS-1];
    reg [SESSIONS-1:0] estimate_valid_reg;

    // Segment in progress
    reg [STEPS-1:0] step_reg;
    reg [SESSION_WIDTH-1:0] session_reg;
    reg una_en_reg;
    reg [31:0] una_reg;
    reg killed_reg;
    reg dropped_reg;
    reg sample_valid_seen_reg;
    reg sample_syn_seen_reg;
    reg [31:0] sample_seq_seen_reg;
    reg [31:0] sample_time_seen_reg;
    reg estimate_seen_reg;
    reg [SCALED_WIDTH-1:0] srtt_reg;
    reg [SCALED_WIDTH-1:0] rttvar_reg;
    reg covered_reg;
    reg [31:0] elapsed_reg;
    reg [SCALED_WIDTH-1:0] sample_scaled_reg;
    reg [SCALED_WIDTH:0] error_reg;
    reg [SCALED_WIDTH-1:0] srtt_next_reg;
    reg [SCALED_WIDTH-1:0] deviation_reg;
    reg [SCALED_WIDTH:0] variation_error_reg;
    reg [SCALED_WIDTH-1:0] rttvar_next_reg;
    reg [SCALED_WIDTH-1:0] rto_raw_reg;
    reg done_valid_reg;
    reg [SESSION_WIDTH-1:0] done_session_reg;
    reg [19:0] done_rto_reg;

    wire [SESSION_WIDTH-1:0] current_session = seg_valid ? seg_session : session_reg;
    wire kill_now = (open_valid && open_session == current_session) ||
        (close_valid && close_session == current_session);
    wire drop_now = (drop_valid && drop_session == session_reg) ||
        (timeout_valid && timeout_session == session_reg);
    wire write_estimate = step_reg[STEPS-1] && covered_reg && !killed_reg && !kill_now;

    wire [2*SCALED_WIDTH-1:0] ram_rdata;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the sign of the difference is used
    wire [31:0] una_ahead = una_reg - sample_seq_seen_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    wire covered_now = una_en_reg && sample_valid_seen_reg && !dropped_reg && !drop_now &&
        (sample_syn_seen_reg || !una_ahead[31]);

    // Advance the steps
    always @(posedge clk) begin
        if (rst) begin
            step_reg <= {STEPS{1'b0}};
        end else begin
            step_reg <= {step_reg[STEPS-2:0], seg_valid};
        end
    end

    // Capture the segment
    always @(posedge clk) begin
        if (seg_valid) begin
            session_reg <= seg_session;
            una_en_reg  <= seg_una_en;
            una_reg     <= seg_una;
        end
    end

    // Track a session reset and Karn drops while the segment is in progress
    always @(posedge clk) begin
        if (seg_valid) begin
            killed_reg  <= kill_now;
            dropped_reg <= 1'b0;
        end else begin
            if (kill_now) begin
                killed_reg <= 1'b1;
            end
            if (drop_now && step_reg[0]) begin
                dropped_reg <= 1'b1;
            end
        end
    end

    // Estimates, SRTT and RTTVAR in eighths of a microsecond
    coa_ram_sp #(
        .WIDTH     (2 * SCALED_WIDTH),
        .DEPTH     (SESSIONS),
        .ADDR_WIDTH(SESSION_WIDTH)
    ) u_estimate (
        .clk  (clk),
        .en   (seg_valid || write_estimate),
        .we   (write_estimate),
        .addr (write_estimate ? session_reg : seg_session),
        .wdata({srtt_next_reg, rttvar_next_reg}),
        .rdata(ram_rdata)
    );

    // Read the sample and the estimate
    always @(posedge clk) begin
        if (step_reg[0]) begin
            sample_valid_seen_reg <= sample_valid_reg[session_reg];
            sample_syn_seen_reg   <= sample_syn_reg[session_reg];
            sample_seq_seen_reg   <= sample_seq_mem[session_reg];
            sample_time_seen_reg  <= sample_time_mem[session_reg];
            estimate_seen_reg     <= estimate_valid_reg[session_reg];
            srtt_reg              <= ram_rdata[2*SCALED_WIDTH-1:SCALED_WIDTH];
            rttvar_reg            <= ram_rdata[SCALED_WIDTH-1:0];
        end
    end

    // Decide whether the ACK ends the sample, and time it
    always @(posedge clk) begin
        if (step_reg[1]) begin
            covered_reg <= covered_now;
            elapsed_reg <= time_now - sample_time_seen_reg;
        end
    end

    // Scale the sample and take its error against SRTT
    wire [RTT_WIDTH-1:0] sample_limited = |elapsed_reg[31:RTT_WIDTH] ? RTT_LIMIT :
        elapsed_reg[RTT_WIDTH-1:0];
    wire [SCALED_WIDTH-1:0] sample_scaled = {sample_limited, 3'b000};

    always @(posedge clk) begin
        if (step_reg[2]) begin
            sample_scaled_reg <= sample_scaled;
            error_reg         <= {1'b0, sample_scaled} - {1'b0, srtt_reg};
        end
    end

    // Update SRTT and take the deviation
    /* verilator lint_off UNUSEDSIGNAL */
    // The updated estimates stay below the scaled limit, so their top bit is zero
    wire [SCALED_WIDTH:0] error_negated = {(SCALED_WIDTH + 1) {1'b0}} - error_reg;
    wire [SCALED_WIDTH:0] srtt_updated = {1'b0, srtt_reg} +
        {{3{error_reg[SCALED_WIDTH]}}, error_reg[SCALED_WIDTH:3]};
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (step_reg[3]) begin
            if (!covered_reg) begin
                srtt_next_reg <= srtt_reg;
            end else if (!estimate_seen_reg) begin
                srtt_next_reg <= sample_scaled_reg;
            end else begin
                srtt_next_reg <= srtt_updated[SCALED_WIDTH-1:0];
            end
            deviation_reg <= error_reg[SCALED_WIDTH] ? error_negated[SCALED_WIDTH-1:0] :
                error_reg[SCALED_WIDTH-1:0];
        end
    end

    // Take the error of RTTVAR
    always @(posedge clk) begin
        if (step_reg[4]) begin
            variation_error_reg <= {1'b0, deviation_reg} - {1'b0, rttvar_reg};
        end
    end

    // Update RTTVAR
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SCALED_WIDTH:0] rttvar_updated = {1'b0, rttvar_reg} +
        {{2{variation_error_reg[SCALED_WIDTH]}}, variation_error_reg[SCALED_WIDTH:2]};
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (step_reg[5]) begin
            if (!covered_reg) begin
                rttvar_next_reg <= rttvar_reg;
            end else if (!estimate_seen_reg) begin
                rttvar_next_reg <= {1'b0, sample_scaled_reg[SCALED_WIDTH-1:1]};
            end else begin
                rttvar_next_reg <= rttvar_updated[SCALED_WIDTH-1:0];
            end
        end
    end

    // Take RTO = SRTT + max(1, 4 RTTVAR)
    wire [SCALED_WIDTH-1:0] variation_term = {1'b0, rttvar_next_reg[SCALED_WIDTH-1:1]};
    wire [SCALED_WIDTH-1:0] variation_floor = |variation_term ? variation_term :
        {{(SCALED_WIDTH - 1) {1'b0}}, 1'b1};

    always @(posedge clk) begin
        if (step_reg[6]) begin
            rto_raw_reg <= {3'b000, srtt_next_reg[SCALED_WIDTH-1:3]} + variation_floor;
        end
    end

    // Clamp and report
    wire estimate_known = estimate_seen_reg || covered_reg;
    wire below_low = rto_raw_reg < {3'b000, rto_low};
    wire above_high = rto_raw_reg > {3'b000, rto_high};
    wire [19:0] rto_clamped = below_low ? rto_low : above_high ? rto_high : rto_raw_reg[19:0];

    always @(posedge clk) begin
        if (rst) begin
            done_valid_reg <= 1'b0;
        end else begin
            done_valid_reg <= step_reg[STEPS-1] && !killed_reg && !kill_now;
        end
    end

    always @(posedge clk) begin
        if (step_reg[STEPS-1]) begin
            done_session_reg <= session_reg;
            done_rto_reg     <= estimate_known ? rto_clamped : rto_initial;
        end
    end

    // Start, end and drop samples
    integer v;

    always @(posedge clk) begin
        for (v = 0; v < SESSIONS; v = v + 1) begin
            if (rst) begin
                sample_valid_reg[v] <= 1'b0;
            end else if (open_valid && open_session == v[SESSION_WIDTH-1:0]) begin
                sample_valid_reg[v] <= 1'b1;
            end else if (close_valid && close_session == v[SESSION_WIDTH-1:0]) begin
                sample_valid_reg[v] <= 1'b0;
            end else if (start_valid && start_session == v[SESSION_WIDTH-1:0] && !sample_valid_reg[v]) begin
                sample_valid_reg[v] <= 1'b1;
            end else if ((drop_valid && drop_session == v[SESSION_WIDTH-1:0]) ||
                         (timeout_valid && timeout_session == v[SESSION_WIDTH-1:0]) ||
                         (step_reg[1] && covered_now && session_reg == v[SESSION_WIDTH-1:0])) begin
                sample_valid_reg[v] <= 1'b0;
            end
        end
    end

    // Time the SYN from the open, and later samples from their SND.NXT write
    integer t;

    always @(posedge clk) begin
        for (t = 0; t < SESSIONS; t = t + 1) begin
            if (open_valid && open_session == t[SESSION_WIDTH-1:0]) begin
                sample_syn_reg[t]  <= 1'b1;
                sample_time_mem[t] <= time_now;
            end else if (start_valid && start_session == t[SESSION_WIDTH-1:0] && !sample_valid_reg[t]) begin
                sample_syn_reg[t]  <= 1'b0;
                sample_seq_mem[t]  <= start_seq;
                sample_time_mem[t] <= time_now;
            end
        end
    end

    // Mark estimates known
    integer e;

    always @(posedge clk) begin
        for (e = 0; e < SESSIONS; e = e + 1) begin
            if (rst || (open_valid && open_session == e[SESSION_WIDTH-1:0])) begin
                estimate_valid_reg[e] <= 1'b0;
            end else if (write_estimate && session_reg == e[SESSION_WIDTH-1:0]) begin
                estimate_valid_reg[e] <= 1'b1;
            end
        end
    end

    assign done_valid   = done_valid_reg;
    assign done_session = done_session_reg;
    assign done_rto     = done_rto_reg;

endmodule

// Risk gate port checker

module coa_risk_gate_checker #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5
) (
    input wire clk,
    input wire rst,
    input wire engine_rst,

    input wire                      s_trig_valid,
    input wire                      s_trig_ready,
    input wire [ SESSION_WIDTH-1:0] s_trig_session,
    input wire [TEMPLATE_WIDTH-1:0] s_trig_template,

    input wire m_decision_commit,
    input wire m_decision_abort,

    input wire                      m_verdict_valid,
    input wire [               3:0] m_verdict_code,
    input wire [ SESSION_WIDTH-1:0] m_verdict_session,
    input wire [TEMPLATE_WIDTH-1:0] m_verdict_template,

    input wire [19:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [19:0] s_axil_araddr,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,

    input wire irq
);

    localparam AGE_W = 3;
    localparam [AGE_W-1:0] FIRST_DECISION_CYCLE = 3'd4;
    localparam [AGE_W-1:0] REFUSAL_CYCLE = 3'd3;
    localparam [3:0] LAST_VERDICT_CODE = 4'd12;
    localparam [1:0] RESP_OKAY = 2'b00;
    localparam [1:0] RESP_SLVERR = 2'b10;

    // Handshakes
    wire trig_take = s_trig_valid && s_trig_ready;
    wire aw_take = s_axil_awvalid && s_axil_awready;
    wire w_take = s_axil_wvalid && s_axil_wready;
    wire ar_take = s_axil_arvalid && s_axil_arready;
    wire b_take = s_axil_bvalid && s_axil_bready;
    wire r_take = s_axil_rvalid && s_axil_rready;
    wire [35:0] w_payload = {s_axil_wdata, s_axil_wstrb};
    wire [33:0] r_payload = {s_axil_rdata, s_axil_rresp};

    // Drain from the end of reset until the trigger ready is first seen high
    reg draining_reg;
    wire drain_abort = draining_reg && !s_trig_ready;

    // A forwarded decision is any decision strobe except the drain's abort
    wire forwarded = m_decision_commit || (m_decision_abort && !drain_abort);
    wire tracked_start = trig_take && !engine_rst;

    // Age of the newest tracked order, counted up to the first decision cycle
    reg [AGE_W-1:0] age_reg;
    reg age_valid_reg;
    wire refused_now = age_valid_reg && age_reg == REFUSAL_CYCLE && s_trig_ready;

    // Decisions forwarded to the newest order, which may take one
    reg decided_reg;

    // Session and template of the newest tracked order, the only one that can take a decision
    reg [SESSION_WIDTH-1:0] session_reg;
    reg [TEMPLATE_WIDTH-1:0] template_reg;

    // Register port transfers in flight
    reg write_open_reg;
    reg read_open_reg;

    always @(posedge clk) begin
        if (rst) begin
            draining_reg   <= 1'b1;
            session_reg    <= {SESSION_WIDTH{1'b0}};
            template_reg   <= {TEMPLATE_WIDTH{1'b0}};
            age_reg        <= {AGE_W{1'b0}};
            age_valid_reg  <= 1'b0;
            decided_reg    <= 1'b1;
            write_open_reg <= 1'b0;
            read_open_reg  <= 1'b0;
        end else begin
            if (s_trig_ready) draining_reg <= 1'b0;
            if (engine_rst) begin
                age_valid_reg <= 1'b0;
                decided_reg   <= 1'b1;
            end else if (tracked_start) begin
                session_reg   <= s_trig_session;
                template_reg  <= s_trig_template;
                age_reg       <= 3'd1;
                age_valid_reg <= 1'b1;
                decided_reg   <= 1'b0;
            end else begin
                if (age_valid_reg && age_reg != FIRST_DECISION_CYCLE) age_reg <= age_reg + 1'b1;
                if (forwarded || refused_now) decided_reg <= 1'b1;
            end
            if (aw_take) write_open_reg <= 1'b1;
            else if (b_take) write_open_reg <= 1'b0;
            if (ar_take) read_open_reg <= 1'b1;
            else if (r_take) read_open_reg <= 1'b0;
        end
    end

    // Decision strobes
    decision_exclusive :
    assert property (@(posedge clk) !(m_decision_commit && m_decision_abort))
    else $error("m_decision_commit and m_decision_abort high together");

    decision_low_in_reset :
    assert property (@(posedge clk) rst || engine_rst |-> !m_decision_commit && !m_decision_abort)
    else $error("a decision strobe is high during rst or engine_rst");

    decision_not_in_handshake :
    assert property (@(posedge clk) disable iff (rst)
        trig_take |-> !m_decision_commit && !m_decision_abort)
    else $error("a decision strobe is high in a trigger handshake cycle");

    decision_not_before_cycle_4 :
    assert property (@(posedge clk) disable iff (rst)
        forwarded |-> !(age_valid_reg && age_reg < FIRST_DECISION_CYCLE))
    else $error("decision forwarded in cycle %0d of an order", age_reg);

    decision_once_per_order :
    assert property (@(posedge clk) disable iff (rst) forwarded |-> !decided_reg)
    else $error("decision forwarded with no tracked order waiting for one");

    drain_abort_only :
    assert property (@(posedge clk) disable iff (rst || engine_rst)
        draining_reg |-> m_decision_abort == !s_trig_ready && !m_decision_commit)
    else $error("the drain does not present the inverse of s_trig_ready as its abort");

    nothing_after_engine_reset :
    assert property (@(posedge clk) disable iff (rst) $past(engine_rst) |-> !forwarded)
    else $error("decision forwarded in the cycle after engine_rst");

    // Verdicts
    verdict_after_decision :
    assert property (@(posedge clk) disable iff (rst)
        $past(forwarded) && !$past(rst) |-> m_verdict_valid)
    else $error("no verdict in the cycle after a forwarded decision");

    verdict_only_after_decision :
    assert property (@(posedge clk) disable iff (rst) m_verdict_valid |-> $past(forwarded) && !$past(rst))
    else $error("verdict without a forwarded decision in the cycle before");

    verdict_code_of_decision :
    assert property (@(posedge clk) disable iff (rst)
        m_verdict_valid |-> (m_verdict_code == 4'd0) == $past(m_decision_commit))
    else $error("verdict code %0d does not match the forwarded decision", m_verdict_code);

    verdict_of_newest_order :
    assert property (@(posedge clk) disable iff (rst)
        m_verdict_valid |-> m_verdict_session == session_reg && m_verdict_template == template_reg)
    else $error("verdict for session %0d template %0d, not the newest order's", m_verdict_session,
                m_verdict_template);

    verdict_code_defined :
    assert property (@(posedge clk) disable iff (rst) m_verdict_valid |-> m_verdict_code <= LAST_VERDICT_CODE)
    else $error("verdict code %0d is not defined", m_verdict_code);

    // Register port requests held until taken
    axil_aw_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
    else $error("s_axil AW request withdrawn or changed");

    axil_w_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(w_payload))
    else $error("s_axil W request withdrawn or changed");

    axil_ar_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
    else $error("s_axil AR request withdrawn or changed");

    axil_b_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
    else $error("s_axil B response withdrawn or changed");

    axil_r_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(r_payload))
    else $error("s_axil R response withdrawn or changed");

    // Address and data of a write are taken together
    axil_write_readies_together :
    assert property (@(posedge clk) s_axil_awready == s_axil_wready)
    else $error("s_axil_awready and s_axil_wready differ");

    axil_write_taken_together :
    assert property (@(posedge clk) disable iff (rst) aw_take == w_take)
    else $error("s_axil AW and W taken in different cycles");

    // One transfer at a time
    axil_one_transfer :
    assert property (@(posedge clk) disable iff (rst)
        (aw_take || ar_take) |-> !write_open_reg && !read_open_reg && !(aw_take && ar_take))
    else $error("s_axil request taken while a transfer is in flight");

    axil_b_after_write :
    assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> write_open_reg)
    else $error("s_axil write response without a write");

    axil_r_after_read :
    assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> read_open_reg)
    else $error("s_axil read response without a read");

    axil_b_defined :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR)
    else $error("s_axil write response is neither OKAY nor SLVERR");

    axil_r_defined :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR)
    else $error("s_axil read response is neither OKAY nor SLVERR");

    // Readies in reset and in the first cycle after it
    axil_ready_low_in_reset :
    assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
    else $error("an s_axil ready is high during rst");

    axil_ready_low_after_reset :
    assert property (@(posedge clk)
        rst ##1 !rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
    else $error("an s_axil ready is high in the first cycle after rst");

    // Interrupt enables are clear after reset
    irq_low_after_reset :
    assert property (@(posedge clk) rst ##1 !rst |-> !irq)
    else $error("irq high in the first cycle after rst");

endmodule

bind coa_risk_gate coa_risk_gate_checker #(
    .SESSION_WIDTH (SESSION_WIDTH),
    .TEMPLATE_WIDTH(TEMPLATE_WIDTH)
) u_coa_risk_gate_checker (
    .clk               (clk),
    .rst               (rst),
    .engine_rst        (engine_rst),
    .s_trig_valid      (s_trig_valid),
    .s_trig_ready      (s_trig_ready),
    .s_trig_session    (s_trig_session),
    .s_trig_template   (s_trig_template),
    .m_decision_commit (m_decision_commit),
    .m_decision_abort  (m_decision_abort),
    .m_verdict_valid   (m_verdict_valid),
    .m_verdict_code    (m_verdict_code),
    .m_verdict_session (m_verdict_session),
    .m_verdict_template(m_verdict_template),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .irq               (irq)
);

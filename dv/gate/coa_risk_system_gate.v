// Risk gate netlist in front of the Coari-TOE RTL

module coa_risk_system_gate #(
    parameter SESSION_WIDTH  = 2,
    parameter TEMPLATE_WIDTH = 3,
    parameter RING_WIDTH     = 12
) (
    input wire clk,
    input wire rst_engine,
    input wire rst_gate,

    // MAC transmit
    output wire [31:0] m_axis_tx_tdata,
    output wire [ 3:0] m_axis_tx_tkeep,
    output wire        m_axis_tx_tvalid,
    input  wire        m_axis_tx_tready,
    output wire        m_axis_tx_tlast,
    output wire        m_axis_tx_tuser,

    // MAC receive
    input  wire [31:0] s_axis_rx_tdata,
    input  wire [ 3:0] s_axis_rx_tkeep,
    input  wire        s_axis_rx_tvalid,
    output wire        s_axis_rx_tready,
    input  wire        s_axis_rx_tlast,
    input  wire        s_axis_rx_tuser,

    // Strategy trigger
    input  wire                      s_trig_valid,
    output wire                      s_trig_ready,
    input  wire [ SESSION_WIDTH-1:0] s_trig_session,
    input  wire [TEMPLATE_WIDTH-1:0] s_trig_template,

    // Strategy late field
    input wire        s_field_valid,
    input wire [ 8:0] s_field_offset,
    input wire [31:0] s_field_data,

    // Strategy decision
    input wire s_decision_commit,
    input wire s_decision_abort,

    // Order results
    output wire                     m_result_valid,
    output wire [              3:0] m_result_code,
    output wire [SESSION_WIDTH-1:0] m_result_session,
    output wire [             31:0] m_result_seq,
    output wire [              8:0] m_result_length,

    // Host receive
    output wire [             31:0] m_axis_host_tdata,
    output wire [              3:0] m_axis_host_tkeep,
    output wire                     m_axis_host_tvalid,
    input  wire                     m_axis_host_tready,
    output wire                     m_axis_host_tlast,
    output wire [SESSION_WIDTH-1:0] m_axis_host_tdest,

    // Engine configuration
    input  wire [20:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [20:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // Gate configuration
    input  wire [19:0] s_gaxil_awaddr,
    input  wire        s_gaxil_awvalid,
    output wire        s_gaxil_awready,
    input  wire [31:0] s_gaxil_wdata,
    input  wire [ 3:0] s_gaxil_wstrb,
    input  wire        s_gaxil_wvalid,
    output wire        s_gaxil_wready,
    output wire [ 1:0] s_gaxil_bresp,
    output wire        s_gaxil_bvalid,
    input  wire        s_gaxil_bready,
    input  wire [19:0] s_gaxil_araddr,
    input  wire        s_gaxil_arvalid,
    output wire        s_gaxil_arready,
    output wire [31:0] s_gaxil_rdata,
    output wire [ 1:0] s_gaxil_rresp,
    output wire        s_gaxil_rvalid,
    input  wire        s_gaxil_rready,

    // Gate verdicts
    output wire                      m_verdict_valid,
    output wire [               3:0] m_verdict_code,
    output wire [ SESSION_WIDTH-1:0] m_verdict_session,
    output wire [TEMPLATE_WIDTH-1:0] m_verdict_template,

    // Decision strobes the gate drives and those the engine took in the previous cycle
    output wire gate_decision_commit,
    output wire gate_decision_abort,
    output wire seen_decision_commit,
    output wire seen_decision_abort,

    // Interrupts
    output wire irq,
    output wire gate_irq
);

    wire trig_ready;
    wire decision_commit;
    wire decision_abort;
    wire result_valid;
    wire [3:0] result_code;
    wire [SESSION_WIDTH-1:0] result_session;
    wire [31:0] result_seq;
    wire [8:0] result_length;
    reg seen_commit_reg;
    reg seen_abort_reg;

    // Share the engine's trigger ready and results
    assign s_trig_ready = trig_ready;
    assign m_result_valid = result_valid;
    assign m_result_code = result_code;
    assign m_result_session = result_session;
    assign m_result_seq = result_seq;
    assign m_result_length = result_length;
    assign gate_decision_commit = decision_commit;
    assign gate_decision_abort = decision_abort;

    // Capture the engine's decision inputs, because the gate drives them partly combinationally
    always @(posedge clk) begin
        seen_commit_reg <= decision_commit;
        seen_abort_reg  <= decision_abort;
    end

    assign seen_decision_commit = seen_commit_reg;
    assign seen_decision_abort  = seen_abort_reg;

    coa_toe #(
        .SESSION_WIDTH (SESSION_WIDTH),
        .TEMPLATE_WIDTH(TEMPLATE_WIDTH),
        .RING_WIDTH    (RING_WIDTH)
    ) engine (
        .clk               (clk),
        .rst               (rst_engine),
        .m_axis_tx_tdata   (m_axis_tx_tdata),
        .m_axis_tx_tkeep   (m_axis_tx_tkeep),
        .m_axis_tx_tvalid  (m_axis_tx_tvalid),
        .m_axis_tx_tready  (m_axis_tx_tready),
        .m_axis_tx_tlast   (m_axis_tx_tlast),
        .m_axis_tx_tuser   (m_axis_tx_tuser),
        .s_axis_rx_tdata   (s_axis_rx_tdata),
        .s_axis_rx_tkeep   (s_axis_rx_tkeep),
        .s_axis_rx_tvalid  (s_axis_rx_tvalid),
        .s_axis_rx_tready  (s_axis_rx_tready),
        .s_axis_rx_tlast   (s_axis_rx_tlast),
        .s_axis_rx_tuser   (s_axis_rx_tuser),
        .s_trig_valid      (s_trig_valid),
        .s_trig_ready      (trig_ready),
        .s_trig_session    (s_trig_session),
        .s_trig_template   (s_trig_template),
        .s_field_valid     (s_field_valid),
        .s_field_offset    (s_field_offset),
        .s_field_data      (s_field_data),
        .s_decision_commit (decision_commit),
        .s_decision_abort  (decision_abort),
        .m_result_valid    (result_valid),
        .m_result_code     (result_code),
        .m_result_session  (result_session),
        .m_result_seq      (result_seq),
        .m_result_length   (result_length),
        .m_axis_host_tdata (m_axis_host_tdata),
        .m_axis_host_tkeep (m_axis_host_tkeep),
        .m_axis_host_tvalid(m_axis_host_tvalid),
        .m_axis_host_tready(m_axis_host_tready),
        .m_axis_host_tlast (m_axis_host_tlast),
        .m_axis_host_tdest (m_axis_host_tdest),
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

    // The netlist's parameters are fixed at synthesis
    coa_risk_gate_ports gate (
        .clk               (clk),
        .rst               (rst_gate),
        .engine_rst        (rst_engine),
        .s_trig_valid      (s_trig_valid),
        .s_trig_ready      (trig_ready),
        .s_trig_session    (s_trig_session),
        .s_trig_template   (s_trig_template),
        .s_field_valid     (s_field_valid),
        .s_field_offset    (s_field_offset),
        .s_field_data      (s_field_data),
        .s_decision_commit (s_decision_commit),
        .s_decision_abort  (s_decision_abort),
        .m_decision_commit (decision_commit),
        .m_decision_abort  (decision_abort),
        .s_result_valid    (result_valid),
        .s_result_code     (result_code),
        .s_result_session  (result_session),
        .s_result_seq      (result_seq),
        .s_result_length   (result_length),
        .m_verdict_valid   (m_verdict_valid),
        .m_verdict_code    (m_verdict_code),
        .m_verdict_session (m_verdict_session),
        .m_verdict_template(m_verdict_template),
        .s_axil_awaddr     (s_gaxil_awaddr),
        .s_axil_awvalid    (s_gaxil_awvalid),
        .s_axil_awready    (s_gaxil_awready),
        .s_axil_wdata      (s_gaxil_wdata),
        .s_axil_wstrb      (s_gaxil_wstrb),
        .s_axil_wvalid     (s_gaxil_wvalid),
        .s_axil_wready     (s_gaxil_wready),
        .s_axil_bresp      (s_gaxil_bresp),
        .s_axil_bvalid     (s_gaxil_bvalid),
        .s_axil_bready     (s_gaxil_bready),
        .s_axil_araddr     (s_gaxil_araddr),
        .s_axil_arvalid    (s_gaxil_arvalid),
        .s_axil_arready    (s_gaxil_arready),
        .s_axil_rdata      (s_gaxil_rdata),
        .s_axil_rresp      (s_gaxil_rresp),
        .s_axil_rvalid     (s_gaxil_rvalid),
        .s_axil_rready     (s_gaxil_rready),
        .irq               (gate_irq)
    );

endmodule

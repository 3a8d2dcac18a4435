// Retransmit event resolver

module coa_rtx_resolve #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Pending events and session flags
    input wire [(1<<SESSION_WIDTH)-1:0] rto_pending,
    input wire [(1<<SESSION_WIDTH)-1:0] dup_pending,
    input wire [(1<<SESSION_WIDTH)-1:0] work,
    input wire [(1<<SESSION_WIDTH)-1:0] recovery,
    input wire [(1<<SESSION_WIDTH)-1:0] clear_hit,

    // Session table, shared with the planner
    input  wire                     plan_load,
    output wire                     load,
    output wire [SESSION_WIDTH-1:0] load_session,
    input  wire [              3:0] st_state,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire                     st_fin_sent,

    // Outcome, each strobe valid in the cycle it is applied
    output wire [SESSION_WIDTH-1:0] session,
    output wire                     rto_syn,
    output wire                     rto_fin,
    output wire                     rto_go_back,
    output wire                     restart,
    output wire                     dup_set,
    output wire                     dup_fin,
    output wire                     dup_fast,
    output wire [             31:0] una,
    output wire [             31:0] nxt,
    output wire [             31:0] data_end,
    output wire                     fin_sent
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;

    // Resolver stages
    localparam [1:0] RESOLVE_IDLE = 2'd0;
    localparam [1:0] RESOLVE_TABLE = 2'd1;
    localparam [1:0] RESOLVE_COMPARE = 2'd2;
    localparam [1:0] RESOLVE_APPLY = 2'd3;

    reg [1:0] stage_reg;
    reg [SW-1:0] session_reg;
    reg [SW-1:0] pointer_reg;
    reg rto_reg;
    reg dup_reg;
    reg cancel_reg;
    reg [3:0] state_reg;
    reg [31:0] una_reg;
    reg [31:0] nxt_reg;
    reg fin_reg;
    reg [31:0] outstanding_reg;
    reg [31:0] data_end_reg;

    // Pick the next session with a pending event
    wire found;
    wire [SW-1:0] pick_session;

    coa_rtx_pick #(
        .INDEX_WIDTH(SW)
    ) u_pick (
        .requests(rto_pending | dup_pending),
        .pointer (pointer_reg),
        .found   (found),
        .index   (pick_session)
    );

    assign load = stage_reg == RESOLVE_IDLE && found && !plan_load;
    assign load_session = pick_session;

    // Decide the outcome from the values read
    wire drop = cancel_reg || clear_hit[session_reg];
    wire open = state_reg != STATE_CLOSED && state_reg != STATE_SYN_SENT;
    wire nothing = outstanding_reg == 32'd0;
    wire fin_only = fin_reg && outstanding_reg == 32'd1;
    wire dup_take = dup_reg && open && !nothing && !recovery[session_reg];

    wire apply = stage_reg == RESOLVE_APPLY && !drop;
    assign session = session_reg;
    assign rto_syn = apply && rto_reg && state_reg == STATE_SYN_SENT;
    assign rto_fin = apply && rto_reg && open && fin_only;
    assign rto_go_back = apply && rto_reg && open && !nothing && !fin_only;
    assign restart = rto_go_back || rto_fin;
    assign dup_set = apply && dup_take;
    assign dup_fin = dup_set && fin_only && !work[session_reg];
    assign dup_fast = dup_set && !fin_only && !work[session_reg];
    assign una = una_reg;
    assign nxt = nxt_reg;
    assign data_end = data_end_reg;
    assign fin_sent = fin_reg;

    // Track one event at a time
    always @(posedge clk) begin
        if (rst) begin
            stage_reg   <= RESOLVE_IDLE;
            session_reg <= {SW{1'b0}};
            pointer_reg <= {SW{1'b0}};
            cancel_reg  <= 1'b0;
        end else begin
            case (stage_reg)
                RESOLVE_IDLE: begin
                    if (load) begin
                        stage_reg   <= RESOLVE_TABLE;
                        session_reg <= pick_session;
                        pointer_reg <= pick_session + 1'b1;
                        cancel_reg  <= 1'b0;
                    end
                end
                RESOLVE_TABLE:   stage_reg <= RESOLVE_COMPARE;
                RESOLVE_COMPARE: stage_reg <= RESOLVE_APPLY;
                default:         stage_reg <= RESOLVE_IDLE;
            endcase
            if (stage_reg != RESOLVE_IDLE && clear_hit[session_reg]) begin
                cancel_reg <= 1'b1;
            end
        end
    end

    // Read the table, then take the outstanding length and the data end
    always @(posedge clk) begin
        case (stage_reg)
            RESOLVE_IDLE: begin
                if (load) begin
                    rto_reg <= rto_pending[pick_session];
                    dup_reg <= dup_pending[pick_session];
                end
            end
            RESOLVE_TABLE: begin
                state_reg <= st_state;
                una_reg   <= st_snd_una;
                nxt_reg   <= st_snd_nxt;
                fin_reg   <= st_fin_sent;
            end
            RESOLVE_COMPARE: begin
                outstanding_reg <= nxt_reg - una_reg;
                data_end_reg    <= fin_reg ? nxt_reg - 32'd1 : nxt_reg;
            end
            default: ;
        endcase
    end

endmodule

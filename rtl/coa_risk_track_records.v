// Risk gate order records

module coa_risk_track_records #(
    parameter SESSION_WIDTH    = 6,
    parameter INSTRUMENT_WIDTH = 8
) (
    input wire clk,
    input wire rst,
    input wire clear,

    // New order
    input wire                     insert_valid,
    input wire [SESSION_WIDTH-1:0] insert_session,

    // Newest order: cycle 3 outcome and forwarded decision
    input wire                        mark_accepted,
    input wire                        mark_refused,
    input wire                        decide_valid,
    input wire                        decide_commit,
    input wire [INSTRUMENT_WIDTH-1:0] decide_instrument,
    input wire                        decide_side,
    input wire [                31:0] decide_quantity,
    input wire [                63:0] decide_notional,

    // Engine results
    input wire                     result_valid,
    input wire [              3:0] result_code,
    input wire [SESSION_WIDTH-1:0] result_session,

    // Undo of a forwarded commit
    output wire                        m_undo_valid,
    output wire [INSTRUMENT_WIDTH-1:0] m_undo_instrument,
    output wire                        m_undo_side,
    output wire [   SESSION_WIDTH-1:0] m_undo_session,
    output wire [                31:0] m_undo_quantity,
    output wire [                63:0] m_undo_notional,

    output wire event_result_drop,
    output wire event_mismatch
);

    `include "coa_risk_defs.vh"

    localparam DEPTH = TRACK_DEPTH;
    localparam COUNT_WIDTH = $clog2(DEPTH + 1);
    localparam INDEX_WIDTH = $clog2(DEPTH + 1);
    localparam [COUNT_WIDTH-1:0] FULL = DEPTH[COUNT_WIDTH-1:0];

    // Entry fields
    localparam QUANTITY_WIDTH = 32;
    localparam NOTIONAL_WIDTH = 64;
    localparam NOTIONAL_LSB = 0;
    localparam QUANTITY_LSB = NOTIONAL_LSB + NOTIONAL_WIDTH;
    localparam SIDE_BIT = QUANTITY_LSB + QUANTITY_WIDTH;
    localparam INSTRUMENT_LSB = SIDE_BIT + 1;
    localparam SESSION_LSB = INSTRUMENT_LSB + INSTRUMENT_WIDTH;
    localparam DATA_WIDTH = SESSION_LSB + SESSION_WIDTH;

    // Entries stay packed from index 0, oldest first
    reg [DEPTH-1:0] valid_reg;
    reg [DEPTH-1:0] newest_reg;
    reg [DEPTH-1:0] accepted_reg;
    reg [DEPTH-1:0] refused_reg;
    reg [DEPTH-1:0] decided_reg;
    reg [DEPTH-1:0] committed_reg;
    reg [DATA_WIDTH-1:0] data_reg[0:DEPTH-1];
    reg [COUNT_WIDTH-1:0] count_reg;

    // This cycle's marks and decision applied
    reg [DEPTH-1:0] accepted_now;
    reg [DEPTH-1:0] refused_now;
    reg [DEPTH-1:0] decided_now;
    reg [DEPTH-1:0] committed_now;
    reg [DATA_WIDTH-1:0] data_now[0:DEPTH-1];

    reg [DEPTH-1:0] candidate;
    reg [DEPTH-1:0] match;
    reg [INDEX_WIDTH-1:0] match_index;
    reg [DATA_WIDTH-1:0] match_data;
    reg match_decided;
    reg match_committed;

    reg [DEPTH-1:0] valid_next;
    reg [DEPTH-1:0] newest_next;
    reg [DEPTH-1:0] accepted_next;
    reg [DEPTH-1:0] refused_next;
    reg [DEPTH-1:0] decided_next;
    reg [DEPTH-1:0] committed_next;
    reg [DATA_WIDTH-1:0] data_next[0:DEPTH-1];
    reg [COUNT_WIDTH-1:0] count_next;

    reg undo_valid_reg;
    reg [DATA_WIDTH-1:0] undo_data_reg;

    integer i;
    integer j;
    integer m;
    integer k;

    wire active = !rst && !clear;
    wire result_final_accepted = result_code == ENGINE_COMMITTED || result_code == ENGINE_ABORTED;
    wire result_refusal = result_code >= ENGINE_REFUSED_FIRST && result_code <= ENGINE_REFUSED_LAST;
    wire result_final = result_valid && (result_final_accepted || result_refusal);

    wire [DATA_WIDTH-1:0] decide_data = {
        {SESSION_WIDTH{1'b0}}, decide_instrument, decide_side, decide_quantity, decide_notional
    };
    wire [DATA_WIDTH-1:0] insert_data = {insert_session, {(DATA_WIDTH - SESSION_WIDTH) {1'b0}}};
    wire [DATA_WIDTH-1:0] session_mask = {
        {SESSION_WIDTH{1'b1}}, {(DATA_WIDTH - SESSION_WIDTH) {1'b0}}
    };

    // Apply marks and the decision to the newest record
    always @* begin
        for (i = 0; i < DEPTH; i = i + 1) begin
            accepted_now[i] = accepted_reg[i] ||
                (newest_reg[i] && !refused_reg[i] && mark_accepted);
            refused_now[i] = refused_reg[i] || (newest_reg[i] && !accepted_reg[i] && mark_refused);
            decided_now[i] = decided_reg[i] || (newest_reg[i] && decide_valid);
            committed_now[i] = committed_reg[i] || (newest_reg[i] && decide_commit);
            data_now[i] = data_reg[i];
            if (newest_reg[i] && decide_commit) begin
                data_now[i] = (data_reg[i] & session_mask) | decide_data;
            end
        end
    end

    // Find the oldest record of the result's kind
    always @* begin
        for (j = 0; j < DEPTH; j = j + 1) begin
            candidate[j] = valid_reg[j] &&
                (result_final_accepted ? accepted_now[j] : refused_now[j]);
        end
        if (!(result_final && active)) candidate = {DEPTH{1'b0}};

        match = {DEPTH{1'b0}};
        match_index = DEPTH[INDEX_WIDTH-1:0];
        for (j = DEPTH - 1; j >= 0; j = j - 1) begin
            if (candidate[j]) begin
                match = {DEPTH{1'b0}};
                match[j] = 1'b1;
                match_index = j[INDEX_WIDTH-1:0];
            end
        end

        match_data = {DATA_WIDTH{1'b0}};
        match_decided = 1'b0;
        match_committed = 1'b0;
        for (j = 0; j < DEPTH; j = j + 1) begin
            if (match[j]) begin
                match_data = match_data | data_now[j];
                match_decided = match_decided | decided_reg[j];
                match_committed = match_committed | committed_reg[j];
            end
        end
    end

    // Leave an accepted record alone until its decision has been forwarded in an earlier cycle,
    // because the engine gives an accepted order its final result only after the decision
    wire undecided = |match && result_final_accepted && !match_decided;
    wire hit = |match && !undecided;
    wire mismatch = undecided || (hit && (match_data[SESSION_LSB+:SESSION_WIDTH] != result_session ||
        (result_code == ENGINE_COMMITTED && !match_committed)));

    // Undo a forwarded commit
    wire undo = hit && match_committed && result_code != ENGINE_COMMITTED;

    // Take the new order into the first free entry, which can be the one freed this cycle
    wire [COUNT_WIDTH-1:0] count_kept = count_reg - {{(COUNT_WIDTH - 1) {1'b0}}, hit};
    wire insert_taken = insert_valid && active && count_kept != FULL;

    // Checked by the bound checker only, never reached within the engine contract
    /* verilator lint_off UNUSEDSIGNAL */
    wire insert_lost = insert_valid && active && count_kept == FULL;
    /* verilator lint_on UNUSEDSIGNAL */

    // Close the gap of a matched record and append the new one
    always @* begin
        for (m = 0; m < DEPTH; m = m + 1) begin
            if (hit && m >= match_index && m < DEPTH - 1) begin
                valid_next[m]     = valid_reg[m+1];
                newest_next[m]    = newest_reg[m+1];
                accepted_next[m]  = accepted_now[m+1];
                refused_next[m]   = refused_now[m+1];
                decided_next[m]   = decided_now[m+1];
                committed_next[m] = committed_now[m+1];
                data_next[m]      = data_now[m+1];
            end else if (hit && m >= match_index) begin
                valid_next[m]     = 1'b0;
                newest_next[m]    = 1'b0;
                accepted_next[m]  = 1'b0;
                refused_next[m]   = 1'b0;
                decided_next[m]   = 1'b0;
                committed_next[m] = 1'b0;
                data_next[m]      = {DATA_WIDTH{1'b0}};
            end else begin
                valid_next[m]     = valid_reg[m];
                newest_next[m]    = newest_reg[m];
                accepted_next[m]  = accepted_now[m];
                refused_next[m]   = refused_now[m];
                decided_next[m]   = decided_now[m];
                committed_next[m] = committed_now[m];
                data_next[m]      = data_now[m];
            end

            // A lost insert also leaves no newest record, so no mark lands on an older order
            if (insert_valid) newest_next[m] = 1'b0;
            if (insert_taken && count_kept == m[COUNT_WIDTH-1:0]) begin
                valid_next[m]     = 1'b1;
                newest_next[m]    = 1'b1;
                accepted_next[m]  = 1'b0;
                refused_next[m]   = 1'b0;
                decided_next[m]   = 1'b0;
                committed_next[m] = 1'b0;
                data_next[m]      = insert_data;
            end
        end
        count_next = count_kept + {{(COUNT_WIDTH - 1) {1'b0}}, insert_taken};
    end

    // Register the records
    always @(posedge clk) begin
        if (rst || clear) begin
            valid_reg     <= {DEPTH{1'b0}};
            newest_reg    <= {DEPTH{1'b0}};
            accepted_reg  <= {DEPTH{1'b0}};
            refused_reg   <= {DEPTH{1'b0}};
            decided_reg   <= {DEPTH{1'b0}};
            committed_reg <= {DEPTH{1'b0}};
            count_reg     <= {COUNT_WIDTH{1'b0}};
        end else begin
            valid_reg     <= valid_next;
            newest_reg    <= newest_next;
            accepted_reg  <= accepted_next;
            refused_reg   <= refused_next;
            decided_reg   <= decided_next;
            committed_reg <= committed_next;
            count_reg     <= count_next;
        end
    end

    always @(posedge clk) begin
        for (k = 0; k < DEPTH; k = k + 1) begin
            data_reg[k] <= data_next[k];
        end
    end

    // Register the undo
    always @(posedge clk) begin
        if (rst) begin
            undo_valid_reg <= 1'b0;
        end else begin
            undo_valid_reg <= undo;
        end
    end

    always @(posedge clk) begin
        if (undo) undo_data_reg <= match_data;
    end

    assign m_undo_valid      = undo_valid_reg;
    assign m_undo_instrument = undo_data_reg[INSTRUMENT_LSB+:INSTRUMENT_WIDTH];
    assign m_undo_side       = undo_data_reg[SIDE_BIT];
    assign m_undo_session    = undo_data_reg[SESSION_LSB+:SESSION_WIDTH];
    assign m_undo_quantity   = undo_data_reg[QUANTITY_LSB+:QUANTITY_WIDTH];
    assign m_undo_notional   = undo_data_reg[NOTIONAL_LSB+:NOTIONAL_WIDTH];
    assign event_result_drop = result_final && !hit && !rst;
    assign event_mismatch    = mismatch;

endmodule

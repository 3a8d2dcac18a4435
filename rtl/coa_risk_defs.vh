// Risk gate shared definitions

// Not every including module uses every name here
/* verilator lint_off UNUSEDPARAM */

// Verdict codes
localparam [3:0] VERDICT_PASS = 4'd0;
localparam [3:0] VERDICT_DISABLED = 4'd1;
localparam [3:0] VERDICT_SESSION_KILLED = 4'd2;
localparam [3:0] VERDICT_NO_DESCRIPTOR = 4'd3;
localparam [3:0] VERDICT_INSTRUMENT_BLOCKED = 4'd4;
localparam [3:0] VERDICT_RATE = 4'd5;
localparam [3:0] VERDICT_FIELD = 4'd6;
localparam [3:0] VERDICT_QUANTITY = 4'd7;
localparam [3:0] VERDICT_PRICE = 4'd8;
localparam [3:0] VERDICT_NOTIONAL = 4'd9;
localparam [3:0] VERDICT_POSITION = 4'd10;
localparam [3:0] VERDICT_CREDIT = 4'd11;
localparam [3:0] VERDICT_STRATEGY_ABORT = 4'd12;
localparam VERDICT_CODES = 13;

// Engine result codes and classes
localparam [3:0] ENGINE_COMMITTED = 4'h0;
localparam [3:0] ENGINE_ABORTED = 4'h1;
localparam [3:0] ENGINE_REFUSED_FIRST = 4'h2;
localparam [3:0] ENGINE_REFUSED_LAST = 4'h6;
localparam [3:0] ENGINE_FORCED_FIRST = 4'h8;
localparam [3:0] ENGINE_FORCED_LAST = 4'hE;

// Descriptor control word
localparam DESC_PRICE_OFFSET_LSB = 0;
localparam DESC_QUANTITY_OFFSET_LSB = 9;
localparam DESC_INSTRUMENT_LSB = 18;
localparam DESC_SIDE_BIT = 26;
localparam DESC_BIG_ENDIAN_BIT = 27;
localparam DESC_PRICE_CONSTANT_BIT = 28;
localparam DESC_QUANTITY_CONSTANT_BIT = 29;
localparam DESC_VALID_BIT = 31;
localparam OFFSET_WIDTH = 9;

// Host access selects and words
localparam [1:0] HOST_TABLE_DESCRIPTOR = 2'd0;
localparam [1:0] HOST_TABLE_INSTRUMENT = 2'd1;
localparam [1:0] HOST_TABLE_SESSION = 2'd2;
localparam [2:0] HOST_DESC_CONTROL = 3'd0;
localparam [2:0] HOST_DESC_PRICE_WORD = 3'd1;
localparam [2:0] HOST_DESC_QUANTITY_WORD = 3'd2;
localparam [2:0] HOST_INSTR_ENABLE = 3'd0;
localparam [2:0] HOST_INSTR_MAX_QUANTITY = 3'd1;
localparam [2:0] HOST_INSTR_PRICE_LOW = 3'd2;
localparam [2:0] HOST_INSTR_PRICE_HIGH = 3'd3;
localparam [2:0] HOST_INSTR_MAX_NOTIONAL = 3'd4;
localparam [2:0] HOST_INSTR_BUY_LIMIT = 3'd6;
localparam [2:0] HOST_INSTR_SELL_LIMIT = 3'd7;
localparam [2:0] HOST_SESSION_CREDIT = 3'd0;
localparam [1:0] HOST_STORE_EXPOSURE = 2'd0;
localparam [1:0] HOST_STORE_USED = 2'd1;
localparam [2:0] HOST_STORE_READ = 3'd0;
localparam [2:0] HOST_STORE_ADJUST = 3'd1;
localparam [1:0] HOST_RATE_SESSION = 2'd0;
localparam [2:0] HOST_RATE_RATE = 3'd0;
localparam [2:0] HOST_RATE_BURST = 3'd1;
localparam [2:0] HOST_RATE_TOKENS = 3'd2;

// Widths
localparam VERSION_WIDTH = 4;
localparam HOST_INDEX_WIDTH = 11;
localparam TOKEN_WIDTH = 24;
localparam TRACK_DEPTH = 4;

/* verilator lint_on UNUSEDPARAM */

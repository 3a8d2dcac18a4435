// Coari-TOE shared definitions

`include "coa_widths.vh"

// Not every including module uses every name here
/* verilator lint_off UNUSEDPARAM */

// Connection states
localparam [3:0] STATE_CLOSED = 4'd0;
localparam [3:0] STATE_SYN_SENT = 4'd1;
localparam [3:0] STATE_ESTABLISHED = 4'd2;
localparam [3:0] STATE_FIN_WAIT_1 = 4'd3;
localparam [3:0] STATE_FIN_WAIT_2 = 4'd4;
localparam [3:0] STATE_CLOSING = 4'd5;
localparam [3:0] STATE_TIME_WAIT = 4'd6;
localparam [3:0] STATE_CLOSE_WAIT = 4'd7;
localparam [3:0] STATE_LAST_ACK = 4'd8;

// Order result codes
localparam [3:0] RESULT_COMMITTED = 4'h0;
localparam [3:0] RESULT_ABORTED = 4'h1;
localparam [3:0] RESULT_REFUSED_STATE = 4'h2;
localparam [3:0] RESULT_REFUSED_CLOSING = 4'h3;
localparam [3:0] RESULT_REFUSED_TEMPLATE = 4'h4;
localparam [3:0] RESULT_REFUSED_MSS = 4'h5;
localparam [3:0] RESULT_REFUSED_CREDIT = 4'h6;
localparam [3:0] RESULT_FORCED_DEADLINE = 4'h8;
localparam [3:0] RESULT_FORCED_RANGE = 4'h9;
localparam [3:0] RESULT_FORCED_OVERLAP = 4'hA;
localparam [3:0] RESULT_FORCED_PAD = 4'hB;
localparam [3:0] RESULT_FORCED_COUNT = 4'hC;
localparam [3:0] RESULT_FORCED_UNDECIDED = 4'hD;
localparam [3:0] RESULT_FORCED_RESET = 4'hE;

// Parser events to control
localparam [2:0] EVENT_SYN_ACK = 3'd1;
localparam [2:0] EVENT_FIN = 3'd2;
localparam [2:0] EVENT_RST = 3'd3;
localparam [2:0] EVENT_FIN_ACKED = 3'd4;

// Control frame request types
localparam [2:0] REQUEST_ACK = 3'd0;
localparam [2:0] REQUEST_SYN = 3'd1;
localparam [2:0] REQUEST_FIN = 3'd2;
localparam [2:0] REQUEST_RST = 3'd3;
localparam [2:0] REQUEST_PROBE = 3'd4;
localparam [2:0] REQUEST_KEEPALIVE = 3'd5;

// Timer expiries to control
localparam [1:0] EXPIRE_TIME_WAIT = 2'd1;
localparam [1:0] EXPIRE_RTX_GIVE_UP = 2'd2;
localparam [1:0] EXPIRE_KEEPALIVE_GIVE_UP = 2'd3;

// Per-session counters, by word index
localparam [3:0] COUNT_ORDERS_LAUNCHED = 4'd0;
localparam [3:0] COUNT_ORDERS_COMMITTED = 4'd1;
localparam [3:0] COUNT_ORDERS_ABORTED = 4'd2;
localparam [3:0] COUNT_ORDERS_FORCED = 4'd3;
localparam [3:0] COUNT_ORDERS_REFUSED = 4'd4;
localparam [3:0] COUNT_BYTES_COMMITTED = 4'd5;
localparam [3:0] COUNT_RETRANSMITTED = 4'd6;
localparam [3:0] COUNT_RTO_TIMEOUTS = 4'd7;
localparam [3:0] COUNT_FAST_RETRANSMITS = 4'd8;
localparam [3:0] COUNT_DUP_ACKS = 4'd9;
localparam [3:0] COUNT_SEGMENTS_RECEIVED = 4'd10;
localparam [3:0] COUNT_BYTES_DELIVERED = 4'd11;
localparam [3:0] COUNT_SEGMENTS_DROPPED = 4'd12;

// Error status bits
localparam ERROR_RTX_GIVE_UP = 0;
localparam ERROR_KEEPALIVE_GIVE_UP = 1;
localparam ERROR_RST_RECEIVED = 2;
localparam ERROR_FIFO_DROP = 3;
localparam ERROR_FORCED_ABORT = 4;
localparam ERROR_STRATEGY_DROP = 5;

// Session event bits
localparam SESSION_EVENT_ESTABLISHED = 0;
localparam SESSION_EVENT_PEER_FIN = 1;
localparam SESSION_EVENT_RST = 2;
localparam SESSION_EVENT_CLOSED = 3;
localparam SESSION_EVENT_GIVE_UP = 4;

// Session last-error codes
localparam [3:0] LAST_ERROR_NONE = 4'd0;
localparam [3:0] LAST_ERROR_RST = 4'd1;
localparam [3:0] LAST_ERROR_RTX_GIVE_UP = 4'd2;
localparam [3:0] LAST_ERROR_KEEPALIVE = 4'd3;
localparam [3:0] LAST_ERROR_HOST_ABORT = 4'd4;

// Receive drop reasons
localparam [3:0] DROP_MAC_ERROR = 4'd1;
localparam [3:0] DROP_DEST_MAC = 4'd2;
localparam [3:0] DROP_ETHERTYPE = 4'd3;
localparam [3:0] DROP_IP_HEADER = 4'd4;
localparam [3:0] DROP_DEST_IP = 4'd5;
localparam [3:0] DROP_IP_CHECKSUM = 4'd6;
localparam [3:0] DROP_LENGTH = 4'd7;
localparam [3:0] DROP_TCP_CHECKSUM = 4'd8;
localparam [3:0] DROP_NO_SESSION = 4'd9;
localparam [3:0] DROP_SEQUENCE = 4'd10;
localparam [3:0] DROP_FIFO_FULL = 4'd11;
localparam [3:0] DROP_STATE = 4'd12;

// Frame beats holding per-frame fields
localparam BEAT_IP_LENGTH = 4;
localparam BEAT_IP_CHECKSUM = 6;
localparam BEAT_SEQ_HIGH = 9;
localparam BEAT_SEQ_LOW = 10;
localparam BEAT_ACK_LOW = 11;
localparam BEAT_TCP_CSUM = 12;
localparam BEAT_PAYLOAD = 13;
localparam HEADER_BYTES = 54;
localparam HEADER_WORDS = 14;

// TCP flags
localparam [7:0] TCP_FIN = 8'h01;
localparam [7:0] TCP_SYN = 8'h02;
localparam [7:0] TCP_RST = 8'h04;
localparam [7:0] TCP_PSH = 8'h08;
localparam [7:0] TCP_ACK = 8'h10;

// Descriptor fields as stored
localparam DESC_LENGTH_LSB = 0;
localparam DESC_LENGTH_W = 9;
localparam DESC_PAD_MODE = 9;
localparam DESC_PAD_LSB = 10;
localparam DESC_PAD_W = 9;
localparam DESC_SUM_LSB = 19;
localparam DESC_SUM_W = 16;
localparam DESC_WIDTH = `COA_DESC_WIDTH;

// Session table field widths
localparam ENTRY_CREDIT_W = 14;
localparam ENTRY_DUP_COUNT_W = 2;
localparam ENTRY_MSS_W = 11;
localparam ENTRY_SCALE_W = 4;
localparam ENTRY_STATE_W = 4;

/* verilator lint_on UNUSEDPARAM */

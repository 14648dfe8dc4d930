// Reason codes in priority order, lowest value first

// Every module includes the whole file and uses a part of it.
/* verilator lint_off UNUSEDPARAM */
localparam REASON_W = 5;
localparam [4:0] RSN_PASS = 5'd0;
localparam [4:0] RSN_FRAMING = 5'd1;
localparam [4:0] RSN_CRC = 5'd2;
localparam [4:0] RSN_SEQUENCE = 5'd3;
localparam [4:0] RSN_KILL_GLOBAL = 5'd4;
localparam [4:0] RSN_PARITY = 5'd5;
localparam [4:0] RSN_UNKNOWN = 5'd6;
localparam [4:0] RSN_KILL_ACCOUNT = 5'd7;
localparam [4:0] RSN_DATE_QTY = 5'd8;
localparam [4:0] RSN_UNSUPPORTED = 5'd9;
localparam [4:0] RSN_SETTLE_WINDOW = 5'd10;
localparam [4:0] RSN_SETTLE_WEEKEND = 5'd11;
localparam [4:0] RSN_SETTLE_MATURITY = 5'd12;
localparam [4:0] RSN_MAX_FACE = 5'd13;
localparam [4:0] RSN_PRICE_COLLAR = 5'd14;
localparam [4:0] RSN_MAX_NOTIONAL = 5'd15;
localparam [4:0] RSN_RATE = 5'd16;
localparam [4:0] RSN_ACCOUNT_LIMIT = 5'd17;
localparam [4:0] RSN_ISSUER_LIMIT = 5'd18;
localparam [4:0] RSN_NO_HANDLE = 5'd19;
localparam RSN_COUNT = 20;

// rx verdict carried in the descriptor
localparam RXV_W = 2;
localparam [1:0] RXV_OK = 2'd0;
localparam [1:0] RXV_FRAMING = 2'd1;
localparam [1:0] RXV_CRC = 2'd2;
localparam [1:0] RXV_SEQUENCE = 2'd3;
/* verilator lint_on UNUSEDPARAM */

/* verilator lint_off UNUSEDPARAM */
// GATE-X REPORT VERDICT FROM XRX
localparam XRV_W = 2;
localparam [1:0] XRV_OK = 2'd0;
localparam [1:0] XRV_FRAMING = 2'd1;
localparam [1:0] XRV_CRC = 2'd2;

// GATE-X REPORT OUTCOMES, also the report counter index
localparam XOUT_W = 4;
localparam [3:0] XOUT_FILL = 4'd0;
localparam [3:0] XOUT_PARTIAL = 4'd1;
localparam [3:0] XOUT_CANCEL = 4'd2;
localparam [3:0] XOUT_VENUE_REJECT = 4'd3;
localparam [3:0] XOUT_OVERFILL = 4'd4;
localparam [3:0] XOUT_NOT_OPEN = 4'd5;
localparam [3:0] XOUT_FRAMING = 4'd6;
localparam [3:0] XOUT_CRC = 4'd7;
localparam [3:0] XOUT_ENTRY_PARITY = 4'd8;
localparam [3:0] XOUT_UNPRICED = 4'd9;
localparam [3:0] XOUT_EXPO_PARITY = 4'd10;
localparam XOUT_COUNT = 11;
/* verilator lint_on UNUSEDPARAM */

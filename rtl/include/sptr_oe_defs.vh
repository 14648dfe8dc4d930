// Order-entry engine: field positions, codes and fixed sizes

// Every module includes the whole file and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// SIZES
localparam OE_SESS_W = 4;  // session field on every port
localparam OE_LEN_W = 10;  // message length, 1 to 512
localparam OE_MSG_MAX = 512;
localparam OE_TAG_W = 16;
localparam OE_SEQ_W = 32;
localparam OE_WND_W = 16;
localparam OE_ROOM_W = 11;  // bytes of room, 1,024 standing for anything larger
localparam [OE_ROOM_W-1:0] OE_ROOM_CAP = 11'd1024;
localparam OE_SUM_W = 16;
localparam OE_WORD_W = 128;  // send, receive and host buffer word, two beats
localparam OE_WORD_BYTES = 16;
localparam OE_WORD_PAR_W = 16;  // one parity bit per byte
localparam OE_MSG_WORDS_W = 6;  // words of one message, 1 to 32
localparam OE_HDR_BYTES = 54;  // Ethernet, IPv4 and TCP without options
localparam OE_SYN_HDR_BYTES = 58;  // with the MSS option
localparam OE_WIRE_EXTRA = 24;  // preamble 8, FCS 4, gap 12
localparam OE_WIRE_MIN = 60;  // frame bytes counted at least this many
localparam OE_PLAIN_LAT = 4;  // last message beat to first frame beat, idle engine
localparam OE_VRD_LEAD = 2;  // verdict accepted this many cycles before the last beat
localparam OE_GUARD_FRAMES = 8;  // frames of a higher class before a waiting lower one
localparam OE_STAMP_W = 16;  // cycle stamps of launch cycles and deadlines
localparam OE_DEFAULT_MSS = 536;  // peer MSS when the SYN-ACK carries none

// APPLICATION TUSER, FIRST BEAT
localparam OE_AU_W = 32;
localparam OE_AU_TAG_LSB = 0;  // 16 bits
localparam OE_AU_LEN_LSB = 16;  // 10 bits
localparam OE_AU_SPEC_BIT = 26;
localparam OE_AU_SESS_LSB = 28;  // 4 bits

// VERDICT
localparam OE_VRD_W = 24;
localparam OE_VRD_TAG_LSB = 0;  // 16 bits
localparam OE_VRD_SEND_BIT = 16;

// STATUS RECORD
localparam OE_STS_W = 64;
localparam OE_STS_TAG_LSB = 0;  // 16 bits
localparam OE_STS_SESS_LSB = 16;  // 4 bits
localparam OE_STS_OUT_LSB = 20;  // 4 bits
localparam OE_STS_SPEC_BIT = 24;
localparam OE_STS_SEQ_LSB = 32;  // 32 bits
localparam OE_OUT_W = 4;

// OUTCOMES
localparam [3:0] OE_OUT_SENT = 4'd0;
localparam [3:0] OE_OUT_DROPPED = 4'd1;
localparam [3:0] OE_OUT_LATE = 4'd2;
localparam [3:0] OE_OUT_PAIRING = 4'd3;
localparam [3:0] OE_OUT_STATE = 4'd4;
localparam [3:0] OE_OUT_LENGTH = 4'd5;
localparam [3:0] OE_OUT_SPACE = 4'd6;
localparam [3:0] OE_OUT_WINDOW = 4'd7;
localparam [3:0] OE_OUT_PARITY = 4'd8;
localparam [3:0] OE_OUT_CLOSED = 4'd9;
localparam OE_OUT_COUNT = 10;

// SESSION STATES
localparam OE_ST_W = 4;
localparam [3:0] OE_ST_CLOSED = 4'd0;
localparam [3:0] OE_ST_SYN_SENT = 4'd1;
localparam [3:0] OE_ST_ESTABLISHED = 4'd2;
localparam [3:0] OE_ST_FIN_WAIT_1 = 4'd3;
localparam [3:0] OE_ST_FIN_WAIT_2 = 4'd4;
localparam [3:0] OE_ST_CLOSING = 4'd5;
localparam [3:0] OE_ST_TIME_WAIT = 4'd6;
localparam [3:0] OE_ST_CLOSE_WAIT = 4'd7;
localparam [3:0] OE_ST_LAST_ACK = 4'd8;

// SOFTWARE EVENTS
localparam OE_EV_W = 4;
localparam [3:0] OE_EV_OPENED = 4'd1;
localparam [3:0] OE_EV_OPEN_FAILED = 4'd2;
localparam [3:0] OE_EV_PEER_FIN = 4'd3;
localparam [3:0] OE_EV_CLOSED = 4'd4;
localparam [3:0] OE_EV_PEER_RST = 4'd5;
localparam [3:0] OE_EV_RETRY_RESET = 4'd6;
localparam [3:0] OE_EV_PAIRING = 4'd7;
localparam [3:0] OE_EV_PARITY = 4'd8;
localparam [3:0] OE_EV_ABORTED = 4'd9;

// RECEIVE DROP CAUSES
localparam OE_DROP_W = 4;
localparam [3:0] OE_DROP_MAC_ERROR = 4'd0;
localparam [3:0] OE_DROP_ADDRESS = 4'd1;
localparam [3:0] OE_DROP_IP_HEADER = 4'd2;
localparam [3:0] OE_DROP_IP_CHECKSUM = 4'd3;
localparam [3:0] OE_DROP_TCP_HEADER = 4'd4;
localparam [3:0] OE_DROP_TCP_CHECKSUM = 4'd5;
localparam [3:0] OE_DROP_NO_ROOM = 4'd6;
localparam [3:0] OE_DROP_HOST_FULL = 4'd7;
localparam [3:0] OE_DROP_SEGMENT = 4'd8;
localparam OE_DROP_COUNT = 9;

// TCP FLAGS, BIT POSITIONS IN THE FLAGS BYTE
localparam OE_TCP_FIN = 0;
localparam OE_TCP_SYN = 1;
localparam OE_TCP_RST = 2;
localparam OE_TCP_PSH = 3;
localparam OE_TCP_ACK = 4;

// DESCRIPTOR FATE WORD, read without its parity bit
localparam OE_FATE_SEQ_LSB = 0;  // 32 bits
localparam OE_FATE_LEN_LSB = 32;  // 10 bits
localparam OE_FATE_SENT_BIT = 42;
localparam OE_FATE_SUM_LSB = 43;  // 16 bits
localparam OE_FATE_W = 59;

// FRAME CLASSES, LAUNCH ORDER
localparam OE_CLS_W = 2;
localparam [1:0] OE_CLS_MSG = 2'd0;
localparam [1:0] OE_CLS_CTL = 2'd1;
localparam [1:0] OE_CLS_RTX = 2'd2;
localparam [1:0] OE_CLS_HOST = 2'd3;

// CONTROL FRAME KINDS
localparam OE_CTL_W = 3;
localparam [2:0] OE_CTL_ACK = 3'd0;
localparam [2:0] OE_CTL_SYN = 3'd1;
localparam [2:0] OE_CTL_FIN = 3'd2;
localparam [2:0] OE_CTL_RST = 3'd3;
localparam [2:0] OE_CTL_PROBE = 3'd4;

// EVENT PIPELINE KINDS, oe_ctl
localparam OE_EK_W = 3;
localparam [2:0] OE_EK_SEGMENT = 3'd0;
localparam [2:0] OE_EK_COMMAND = 3'd1;
localparam [2:0] OE_EK_TIMER = 3'd2;
localparam [2:0] OE_EK_SENT = 3'd3;

// SESSION COMMANDS
localparam OE_CMD_W = 2;
localparam [1:0] OE_CMD_OPEN = 2'd1;
localparam [1:0] OE_CMD_CLOSE = 2'd2;
localparam [1:0] OE_CMD_ABORT = 2'd3;

// FIXED FRAME FIELDS
localparam [15:0] OE_ETYPE_IPV4 = 16'h0800;
localparam [7:0] OE_IP_VER_IHL = 8'h45;
localparam [7:0] OE_IP_PROTO_TCP = 8'd6;
localparam [15:0] OE_IP_FLAGS_DF = 16'h4000;
/* verilator lint_on UNUSEDPARAM */

// Order-entry engine register map, byte addresses on the register port

// Every module includes the whole file and uses a part of it.
/* verilator lint_off UNUSEDPARAM */
localparam OE_AXIL_AW = 12;
localparam OE_AXIL_DW = 32;

// GLOBAL
localparam [11:0] OE_REG_ID = 12'h000;  // RO
localparam [11:0] OE_REG_CONTROL = 12'h004;  // RW
localparam [11:0] OE_REG_STATUS = 12'h008;  // RO
localparam [11:0] OE_REG_PARITY = 12'h00C;  // RO, sticky, cleared by writing CONTROL bit 2
localparam [11:0] OE_REG_LOCAL_MAC_HI = 12'h010;  // RW, bytes 0 and 1 in bits 15:0
localparam [11:0] OE_REG_LOCAL_MAC_LO = 12'h014;  // RW, bytes 2 to 5
localparam [11:0] OE_REG_LOCAL_IP = 12'h018;  // RW
localparam [11:0] OE_REG_IP_CFG = 12'h01C;  // RW, TTL 7:0, DSCP 13:8
localparam [11:0] OE_REG_SPEC_DELAY = 12'h020;  // RW, 8 bits
localparam [11:0] OE_REG_ACK_DELAY = 12'h024;  // RW, 16 bits
localparam [11:0] OE_REG_PRESCALE = 12'h028;  // RW, 16 bits
localparam [11:0] OE_REG_RTO_INIT = 12'h02C;  // RW, 16 bits, ticks
localparam [11:0] OE_REG_RTO_MIN = 12'h030;  // RW, 16 bits, ticks
localparam [11:0] OE_REG_RTO_MAX = 12'h034;  // RW, 16 bits, ticks
localparam [11:0] OE_REG_RETRY_MAX = 12'h038;  // RW, 4 bits
localparam [11:0] OE_REG_TIME_WAIT = 12'h03C;  // RW, 16 bits, ticks
localparam [11:0] OE_REG_MAC_RATE = 12'h040;  // RW, 16 bits, cycles per byte in 1/65536
localparam [11:0] OE_REG_LOCAL_MSS = 12'h044;  // RW, 16 bits
localparam [11:0] OE_REG_EVENT = 12'h048;  // RO, pops the event FIFO
localparam [11:0] OE_REG_IRQ_ENABLE = 12'h04C;  // RW, bit 0

localparam [31:0] OE_ID_VALUE = 32'h5350_4F45;

// CONTROL BITS
localparam OE_CTRL_TX_EN = 0;
localparam OE_CTRL_RX_EN = 1;
localparam OE_CTRL_PAR_CLEAR = 2;  // self-clearing

// STATUS BITS
localparam OE_STAT_EVENT = 0;  // event FIFO not empty
localparam OE_STAT_EV_LOST = 1;  // an event found the FIFO full, sticky until CONTROL bit 2
localparam OE_STAT_PARITY = 2;

// PARITY RECORD
localparam OE_PAR_RAM_LSB = 0;  // 4 bits
localparam OE_PAR_ADDR_LSB = 8;  // 24 bits
localparam OE_PAR_HOST_TX_BIT = 31;  // host FIFO word on the transmit side
localparam [3:0] OE_PRAM_SEND_BUF = 4'd1;
localparam [3:0] OE_PRAM_RECV_BUF = 4'd2;
localparam [3:0] OE_PRAM_DESC = 4'd3;
localparam [3:0] OE_PRAM_HOST_FIFO = 4'd4;

// EVENT WORD
localparam OE_EVW_CODE_LSB = 0;  // 4 bits
localparam OE_EVW_SESS_LSB = 8;  // 4 bits
localparam OE_EVW_VALID = 31;

// RESET VALUES
localparam [15:0] OE_RST_MAC_RATE = 16'd10066;  // 25 Gb/s at 480 MHz
localparam [7:0] OE_RST_SPEC_DELAY = 8'd32;
localparam [15:0] OE_RST_ACK_DELAY = 16'd480;
localparam [15:0] OE_RST_PRESCALE = 16'd479;  // 1 us ticks
localparam [15:0] OE_RST_RTO_INIT = 16'd1000;
localparam [15:0] OE_RST_RTO_MIN = 16'd200;
localparam [15:0] OE_RST_RTO_MAX = 16'd60000;
localparam [3:0] OE_RST_RETRY_MAX = 4'd8;
localparam [15:0] OE_RST_TIME_WAIT = 16'd1000;
localparam [15:0] OE_RST_LOCAL_MSS = 16'd1460;
localparam [7:0] OE_RST_TTL = 8'd64;

// COUNTERS, RO, cleared by reset only
localparam [11:0] OE_REG_CNT_OUTCOME = 12'h100;  // + 4 x outcome
localparam [11:0] OE_REG_CNT_DROP = 12'h140;  // + 4 x drop cause
localparam [11:0] OE_REG_CNT_HOST_RX = 12'h180;  // frames delivered on m_host
localparam [11:0] OE_REG_CNT_HOST_TX = 12'h184;  // frames sent from s_host
localparam [11:0] OE_REG_CNT_PAIRING = 12'h188;
localparam [11:0] OE_REG_CNT_HOST_TX_DROP = 12'h18C;  // frames from s_host over 1,514 bytes
localparam [11:0] OE_REG_CNT_SESSION = 12'h200;  // + 16 x session
localparam [3:0] OE_CNT_SESS_SENT = 4'h0;  // messages sent
localparam [3:0] OE_CNT_SESS_RTX = 4'h4;  // segments retransmitted
localparam [3:0] OE_CNT_SESS_RCVD = 4'h8;  // segments received

// PER SESSION, at SESSION + 64 x session
localparam [11:0] OE_REG_SESSION = 12'h400;
localparam [5:0] OE_SR_CFG = 6'h00;  // RW, bit 0 send enable
localparam [5:0] OE_SR_REMOTE_MAC_HI = 6'h04;  // RW
localparam [5:0] OE_SR_REMOTE_MAC_LO = 6'h08;  // RW
localparam [5:0] OE_SR_REMOTE_IP = 6'h0C;  // RW
localparam [5:0] OE_SR_PORTS = 6'h10;  // RW, local 31:16, remote 15:0
localparam [5:0] OE_SR_ISS = 6'h14;  // RW
localparam [5:0] OE_SR_RCV_WND = 6'h18;  // RW, 16 bits
localparam [5:0] OE_SR_INFLIGHT = 6'h1C;  // RW, 16 bits, bytes in flight at most
localparam [5:0] OE_SR_COMMAND = 6'h20;  // WO, open, close, abort
localparam [5:0] OE_SR_STATE = 6'h24;  // RO, state 3:0
localparam [5:0] OE_SR_SND_UNA = 6'h28;  // RO
localparam [5:0] OE_SR_SND_NXT = 6'h2C;  // RO
localparam [5:0] OE_SR_RCV_NXT = 6'h30;  // RO
localparam [5:0] OE_SR_WINDOW = 6'h34;  // RO, peer window 15:0, peer MSS 31:16
localparam OE_SR_CFG_SEND_EN = 0;
/* verilator lint_on UNUSEDPARAM */

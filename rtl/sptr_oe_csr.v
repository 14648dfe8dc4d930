// Order-entry engine register port, session configuration, commands, event FIFO and counters.
module sptr_oe_csr #(
    parameter SESS_AW = 4
) (
    input wire clk,
    input wire rst_n,

    // Registers are whole words, so the byte offset in an address is ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output reg         s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output reg  [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output reg         s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq,

    output reg        csr_tx_en,
    output reg        csr_rx_en,
    output reg [47:0] csr_local_mac,
    output reg [31:0] csr_local_ip,
    output reg [ 7:0] csr_ttl,
    output reg [ 5:0] csr_dscp,
    output reg [ 7:0] csr_spec_delay,
    output reg [15:0] csr_ack_delay,
    output reg [15:0] csr_prescale,
    output reg [15:0] csr_rto_init,
    output reg [15:0] csr_rto_min,
    output reg [15:0] csr_rto_max,
    output reg [ 3:0] csr_retry_max,
    output reg [15:0] csr_time_wait,
    output reg [15:0] csr_mac_rate,
    output reg [15:0] csr_local_mss,

    output reg [   (1<<SESS_AW)-1:0] csr_send_en,
    output reg [(1<<SESS_AW)*48-1:0] csr_remote_mac,
    output reg [(1<<SESS_AW)*32-1:0] csr_remote_ip,
    output reg [(1<<SESS_AW)*16-1:0] csr_local_port,
    output reg [(1<<SESS_AW)*16-1:0] csr_remote_port,
    output reg [(1<<SESS_AW)*32-1:0] csr_iss,
    output reg [(1<<SESS_AW)*16-1:0] csr_rcv_wnd,
    output reg [(1<<SESS_AW)*16-1:0] csr_inflight,

    output reg        cmd_valid,
    output reg  [3:0] cmd_sess,
    output reg  [1:0] cmd_code,
    input  wire       cmd_ready,

    input wire [ (1<<SESS_AW)*4-1:0] ctl_state,
    input wire [(1<<SESS_AW)*32-1:0] ctl_snd_una,
    input wire [(1<<SESS_AW)*32-1:0] frm_snd_nxt,
    input wire [(1<<SESS_AW)*32-1:0] ctl_rcv_nxt,
    input wire [(1<<SESS_AW)*16-1:0] ctl_snd_wnd,
    input wire [(1<<SESS_AW)*16-1:0] ctl_peer_mss,

    input wire       ctl_ev_valid,
    input wire [3:0] ctl_ev_sess,
    input wire [3:0] ctl_ev_code,
    input wire       frm_ev_valid,
    input wire [3:0] frm_ev_sess,
    input wire [3:0] frm_ev_code,
    input wire       top_ev_valid,
    input wire [3:0] top_ev_sess,
    input wire [3:0] top_ev_code,

    input wire        perr_valid,
    input wire [ 3:0] perr_ram,
    input wire [23:0] perr_addr,

    input wire       frm_cnt_valid,
    input wire [3:0] frm_cnt_outcome,
    input wire [3:0] frm_cnt_sess,
    input wire       frm_cnt_rtx,
    input wire [3:0] frm_cnt_rtx_sess,
    input wire       frm_cnt_host,
    input wire       frm_cnt_pairing,
    input wire       rx_cnt_drop,
    input wire [3:0] rx_cnt_drop_cause,
    input wire       rx_cnt_seg,
    input wire [3:0] rx_cnt_seg_sess,
    input wire       rx_cnt_host,
    input wire       ctl_cnt_drop_seg,
    input wire       hrx_cnt_full,
    input wire       htx_cnt_drop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_oe_defs.vh"
  `include "sptr_oe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = 1 << SESS_AW;
  localparam DW = OE_AXIL_DW;
  localparam WORD_AW = OE_AXIL_AW - 2;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam MAC_HI_W = 16;
  localparam MAC_LO_W = 32;
  localparam PORT_W = 16;
  localparam EV_DEPTH = 16;
  localparam EV_AW = 4;
  localparam EV_W = OE_SESS_W + OE_EV_W;  // the entry offset below assumes 8
  localparam [EV_AW:0] EV_FULL = 5'd16;
  localparam PAR_RAM_W = 4;
  localparam PAR_ADDR_W = 24;
  localparam PAR_ADDR_LSB = OE_PAR_ADDR_LSB;
  localparam IPCFG_DSCP_LSB = 8;
  localparam DSCP_W = 6;
  localparam SESS_WORDS = 16;

  // WORD ADDRESSES
  localparam [WORD_AW-1:0] A_ID = OE_REG_ID[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_CONTROL = OE_REG_CONTROL[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_STATUS = OE_REG_STATUS[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_PARITY = OE_REG_PARITY[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_LOCAL_MAC_HI = OE_REG_LOCAL_MAC_HI[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_LOCAL_MAC_LO = OE_REG_LOCAL_MAC_LO[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_LOCAL_IP = OE_REG_LOCAL_IP[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_IP_CFG = OE_REG_IP_CFG[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_SPEC_DELAY = OE_REG_SPEC_DELAY[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_ACK_DELAY = OE_REG_ACK_DELAY[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_PRESCALE = OE_REG_PRESCALE[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_RTO_INIT = OE_REG_RTO_INIT[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_RTO_MIN = OE_REG_RTO_MIN[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_RTO_MAX = OE_REG_RTO_MAX[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_RETRY_MAX = OE_REG_RETRY_MAX[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_TIME_WAIT = OE_REG_TIME_WAIT[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_MAC_RATE = OE_REG_MAC_RATE[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_LOCAL_MSS = OE_REG_LOCAL_MSS[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_EVENT = OE_REG_EVENT[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_IRQ_ENABLE = OE_REG_IRQ_ENABLE[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_SESSION = OE_REG_SESSION[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_SESSION_END = A_SESSION + SESS_WORDS[WORD_AW-1:0] * NS[WORD_AW-1:0];

  // SESSION WORD OFFSETS
  localparam [3:0] S_CFG = OE_SR_CFG[5:2];
  localparam [3:0] S_REMOTE_MAC_HI = OE_SR_REMOTE_MAC_HI[5:2];
  localparam [3:0] S_REMOTE_MAC_LO = OE_SR_REMOTE_MAC_LO[5:2];
  localparam [3:0] S_REMOTE_IP = OE_SR_REMOTE_IP[5:2];
  localparam [3:0] S_PORTS = OE_SR_PORTS[5:2];
  localparam [3:0] S_ISS = OE_SR_ISS[5:2];
  localparam [3:0] S_RCV_WND = OE_SR_RCV_WND[5:2];
  localparam [3:0] S_INFLIGHT = OE_SR_INFLIGHT[5:2];
  localparam [3:0] S_COMMAND = OE_SR_COMMAND[5:2];
  localparam [3:0] S_STATE = OE_SR_STATE[5:2];
  localparam [3:0] S_SND_UNA = OE_SR_SND_UNA[5:2];
  localparam [3:0] S_SND_NXT = OE_SR_SND_NXT[5:2];
  localparam [3:0] S_RCV_NXT = OE_SR_RCV_NXT[5:2];
  localparam [3:0] S_WINDOW = OE_SR_WINDOW[5:2];

  // RESET VALUES
  localparam [15:0] RST_INFLIGHT = 16'hFFFF;

  // RESET
  reg up;  // low in the first cycle after reset, when no access is taken

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up <= 1'b0;
    end else begin
      up <= 1'b1;
    end
  end

  // WRITE CHANNEL
  // The address is taken first and the data only when the write can be done at once, so a
  // command that finds the previous one still waiting for ctl is held off at its data phase.
  // No address is taken while a response waits, which keeps one write outstanding.
  reg                aw_full;
  reg  [WORD_AW-1:0] aw_word;
  wire               aw_fire;
  wire               wr_fire;
  wire               wr_stall;
  wire [     DW-1:0] wr_mask;
  wire               aw_sess_hit;
  wire [SESS_AW-1:0] aw_sess;
  wire [        3:0] aw_offset;
  wire               aw_command;

  assign s_axil_awready = up & ~aw_full & ~s_axil_bvalid;
  assign aw_fire = s_axil_awvalid & s_axil_awready;
  assign s_axil_wready = up & aw_full & ~s_axil_bvalid & ~wr_stall;
  assign wr_fire = s_axil_wvalid & s_axil_wready;
  assign s_axil_bresp = RESP_OKAY;
  assign wr_mask = {
    {8{s_axil_wstrb[3]}}, {8{s_axil_wstrb[2]}}, {8{s_axil_wstrb[1]}}, {8{s_axil_wstrb[0]}}
  };
  assign aw_sess_hit = aw_word >= A_SESSION && aw_word < A_SESSION_END;
  assign aw_sess = aw_word[4+:SESS_AW];
  assign aw_offset = aw_word[3:0];
  assign aw_command = aw_sess_hit && aw_offset == S_COMMAND;
  assign wr_stall = aw_command & cmd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full       <= 1'b0;
      aw_word       <= {WORD_AW{1'b0}};
      s_axil_bvalid <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full <= 1'b1;
        aw_word <= s_axil_awaddr[OE_AXIL_AW-1:2];
      end else if (wr_fire) begin
        aw_full <= 1'b0;
      end
      if (wr_fire) begin
        s_axil_bvalid <= 1'b1;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // WRITE STROBES
  wire          wr_global;
  wire          wr_control;
  wire          sticky_clear;
  wire [NS-1:0] sess_closed;
  wire          wr_config;
  wire          cmd_write;
  wire [DW-1:0] wr_cmd_value;

  genvar sess_g;
  generate
    for (sess_g = 0; sess_g < NS; sess_g = sess_g + 1) begin : g_closed
      assign sess_closed[sess_g] = ctl_state[sess_g*OE_ST_W+:OE_ST_W] == OE_ST_CLOSED;
    end
  endgenerate

  assign wr_global = wr_fire && !aw_sess_hit;
  assign wr_control = wr_global && aw_word == A_CONTROL;
  assign sticky_clear = wr_control && s_axil_wstrb[0] && s_axil_wdata[OE_CTRL_PAR_CLEAR];
  assign wr_config = wr_fire && aw_sess_hit && aw_offset < S_COMMAND && sess_closed[aw_sess];
  assign wr_cmd_value = s_axil_wdata & wr_mask;
  assign cmd_write = wr_fire && aw_command && wr_cmd_value[DW-1:OE_CMD_W] == 0 &&
      wr_cmd_value[OE_CMD_W-1:0] != 2'd0;

  function [DW-1:0] merge;
    input [DW-1:0] old;
    input [DW-1:0] data;
    input [DW-1:0] mask;
    begin
      merge = (old & ~mask) | (data & mask);
    end
  endfunction

  // Merges the low half of a write into a 16-bit register.
  function [15:0] merge16;
    input [15:0] old;
    input [15:0] data;
    input [15:0] mask;
    begin
      merge16 = (old & ~mask) | (data & mask);
    end
  endfunction

  // GLOBAL REGISTERS
  reg irq_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tx_en      <= 1'b0;
      csr_rx_en      <= 1'b0;
      csr_local_mac  <= 48'd0;
      csr_local_ip   <= 32'd0;
      csr_ttl        <= OE_RST_TTL;
      csr_dscp       <= {DSCP_W{1'b0}};
      csr_spec_delay <= OE_RST_SPEC_DELAY;
      csr_ack_delay  <= OE_RST_ACK_DELAY;
      csr_prescale   <= OE_RST_PRESCALE;
      csr_rto_init   <= OE_RST_RTO_INIT;
      csr_rto_min    <= OE_RST_RTO_MIN;
      csr_rto_max    <= OE_RST_RTO_MAX;
      csr_retry_max  <= OE_RST_RETRY_MAX;
      csr_time_wait  <= OE_RST_TIME_WAIT;
      csr_mac_rate   <= OE_RST_MAC_RATE;
      csr_local_mss  <= OE_RST_LOCAL_MSS;
      irq_enable     <= 1'b0;
    end else if (wr_global) begin
      case (aw_word)
        A_CONTROL: begin
          if (s_axil_wstrb[0]) begin
            csr_tx_en <= s_axil_wdata[OE_CTRL_TX_EN];
            csr_rx_en <= s_axil_wdata[OE_CTRL_RX_EN];
          end
        end
        A_LOCAL_MAC_HI: begin
          csr_local_mac[MAC_LO_W+:MAC_HI_W] <=
              merge16(csr_local_mac[MAC_LO_W+:MAC_HI_W], s_axil_wdata[15:0], wr_mask[15:0]);
        end
        A_LOCAL_MAC_LO: begin
          csr_local_mac[0+:MAC_LO_W] <= merge(csr_local_mac[0+:MAC_LO_W], s_axil_wdata, wr_mask);
        end
        A_LOCAL_IP: csr_local_ip <= merge(csr_local_ip, s_axil_wdata, wr_mask);
        A_IP_CFG: begin
          if (s_axil_wstrb[0]) begin
            csr_ttl <= s_axil_wdata[7:0];
          end
          if (s_axil_wstrb[1]) begin
            csr_dscp <= s_axil_wdata[IPCFG_DSCP_LSB+:DSCP_W];
          end
        end
        A_SPEC_DELAY: begin
          if (s_axil_wstrb[0]) begin
            csr_spec_delay <= s_axil_wdata[7:0];
          end
        end
        A_ACK_DELAY: csr_ack_delay <= merge16(csr_ack_delay, s_axil_wdata[15:0], wr_mask[15:0]);
        A_PRESCALE: csr_prescale <= merge16(csr_prescale, s_axil_wdata[15:0], wr_mask[15:0]);
        A_RTO_INIT: csr_rto_init <= merge16(csr_rto_init, s_axil_wdata[15:0], wr_mask[15:0]);
        A_RTO_MIN: csr_rto_min <= merge16(csr_rto_min, s_axil_wdata[15:0], wr_mask[15:0]);
        A_RTO_MAX: csr_rto_max <= merge16(csr_rto_max, s_axil_wdata[15:0], wr_mask[15:0]);
        A_RETRY_MAX: begin
          if (s_axil_wstrb[0]) begin
            csr_retry_max <= s_axil_wdata[3:0];
          end
        end
        A_TIME_WAIT: csr_time_wait <= merge16(csr_time_wait, s_axil_wdata[15:0], wr_mask[15:0]);
        A_MAC_RATE: csr_mac_rate <= merge16(csr_mac_rate, s_axil_wdata[15:0], wr_mask[15:0]);
        A_LOCAL_MSS: csr_local_mss <= merge16(csr_local_mss, s_axil_wdata[15:0], wr_mask[15:0]);
        A_IRQ_ENABLE: begin
          if (s_axil_wstrb[0]) begin
            irq_enable <= s_axil_wdata[0];
          end
        end
        default: ;
      endcase
    end
  end

  // SESSION CONFIGURATION
  // A write lands only while its session is CLOSED, as ctl reports it in the write cycle.
  integer sess;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_send_en     <= {NS{1'b0}};
      csr_remote_mac  <= {(NS * 48) {1'b0}};
      csr_remote_ip   <= {(NS * 32) {1'b0}};
      csr_local_port  <= {(NS * PORT_W) {1'b0}};
      csr_remote_port <= {(NS * PORT_W) {1'b0}};
      csr_iss         <= {(NS * 32) {1'b0}};
      csr_rcv_wnd     <= {(NS * 16) {1'b0}};
      csr_inflight    <= {NS{RST_INFLIGHT}};
    end else if (wr_config) begin
      for (sess = 0; sess < NS; sess = sess + 1) begin
        if (aw_sess == sess[SESS_AW-1:0]) begin
          case (aw_offset)
            S_CFG: begin
              if (s_axil_wstrb[0]) begin
                csr_send_en[sess] <= s_axil_wdata[OE_SR_CFG_SEND_EN];
              end
            end
            S_REMOTE_MAC_HI: begin
              csr_remote_mac[sess*48+MAC_LO_W+:MAC_HI_W] <= merge16(
                  csr_remote_mac[sess*48+MAC_LO_W+:MAC_HI_W], s_axil_wdata[15:0], wr_mask[15:0]);
            end
            S_REMOTE_MAC_LO: begin
              csr_remote_mac[sess*48+:MAC_LO_W] <=
                  merge(csr_remote_mac[sess*48+:MAC_LO_W], s_axil_wdata, wr_mask);
            end
            S_REMOTE_IP: begin
              csr_remote_ip[sess*32+:32] <=
                  merge(csr_remote_ip[sess*32+:32], s_axil_wdata, wr_mask);
            end
            S_PORTS: begin
              csr_remote_port[sess*PORT_W+:PORT_W] <= merge16(
                  csr_remote_port[sess*PORT_W+:PORT_W], s_axil_wdata[15:0], wr_mask[15:0]
              );
              csr_local_port[sess*PORT_W+:PORT_W] <= merge16(
                  csr_local_port[sess*PORT_W+:PORT_W],
                  s_axil_wdata[PORT_W+:PORT_W],
                  wr_mask[PORT_W+:PORT_W]
              );
            end
            S_ISS:   csr_iss[sess*32+:32] <= merge(csr_iss[sess*32+:32], s_axil_wdata, wr_mask);
            S_RCV_WND: begin
              csr_rcv_wnd[sess*16+:16] <=
                  merge16(csr_rcv_wnd[sess*16+:16], s_axil_wdata[15:0], wr_mask[15:0]);
            end
            S_INFLIGHT: begin
              csr_inflight[sess*16+:16] <=
                  merge16(csr_inflight[sess*16+:16], s_axil_wdata[15:0], wr_mask[15:0]);
            end
            default: ;
          endcase
        end
      end
    end
  end

  // COMMAND
  // One command waits here for ctl; a second one holds its write data phase until it is taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd_sess  <= 4'd0;
      cmd_code  <= 2'd0;
    end else if (cmd_write) begin
      cmd_valid <= 1'b1;
      cmd_sess  <= aw_word[7:4];
      cmd_code  <= wr_cmd_value[OE_CMD_W-1:0];
    end else if (cmd_ready) begin
      cmd_valid <= 1'b0;
    end
  end

  // EVENT HOLDING REGISTERS
  reg            ctl_hold_valid;
  reg [EV_W-1:0] ctl_hold;
  reg            frm_hold_valid;
  reg [EV_W-1:0] frm_hold;
  reg            top_hold_valid;
  reg [EV_W-1:0] top_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_hold_valid <= 1'b0;
      ctl_hold       <= {EV_W{1'b0}};
      frm_hold_valid <= 1'b0;
      frm_hold       <= {EV_W{1'b0}};
      top_hold_valid <= 1'b0;
      top_hold       <= {EV_W{1'b0}};
    end else begin
      ctl_hold_valid <= ctl_ev_valid;
      ctl_hold       <= {ctl_ev_sess, ctl_ev_code};
      frm_hold_valid <= frm_ev_valid;
      frm_hold       <= {frm_ev_sess, frm_ev_code};
      top_hold_valid <= top_ev_valid;
      top_hold       <= {top_ev_sess, top_ev_code};
    end
  end

  // EVENT FIFO
  // The three holding registers may push in one cycle, in the order ctl, frm, top. An event
  // that finds the FIFO full is lost, and a pop in the same cycle does not make room for it.
  reg     [EV_DEPTH*EV_W-1:0] ev_mem;
  reg     [        EV_AW-1:0] ev_wr_ptr;
  reg     [        EV_AW-1:0] ev_rd_ptr;
  reg     [          EV_AW:0] ev_count;
  reg                         ev_lost;
  wire                        ev_push_first;
  wire                        ev_push_second;
  wire                        ev_push_third;
  wire    [         EV_W-1:0] ev_first;
  wire    [         EV_W-1:0] ev_second;
  wire                        ev_take_first;
  wire                        ev_take_second;
  wire                        ev_take_third;
  wire    [              1:0] ev_takes;
  wire                        ev_drop;
  wire                        ev_pop;
  wire    [        EV_AW-1:0] ev_wr_next;
  wire    [        EV_AW-1:0] ev_wr_third;
  wire    [         EV_W-1:0] ev_head;
  integer                     entry;

  assign ev_push_first = ctl_hold_valid | frm_hold_valid | top_hold_valid;
  assign ev_push_second = (ctl_hold_valid & frm_hold_valid) | (ctl_hold_valid & top_hold_valid) |
      (frm_hold_valid & top_hold_valid);
  assign ev_push_third = ctl_hold_valid & frm_hold_valid & top_hold_valid;
  assign ev_first = ctl_hold_valid ? ctl_hold : frm_hold_valid ? frm_hold : top_hold;
  assign ev_second = (ctl_hold_valid && frm_hold_valid) ? frm_hold : top_hold;
  assign ev_take_first = ev_push_first && ev_count < EV_FULL;
  assign ev_take_second = ev_push_second && ev_count < EV_FULL - 5'd1;
  assign ev_take_third = ev_push_third && ev_count < EV_FULL - 5'd2;
  assign ev_takes = {1'b0, ev_take_first} + {1'b0, ev_take_second} + {1'b0, ev_take_third};
  assign ev_drop = (ev_push_first && !ev_take_first) || (ev_push_second && !ev_take_second) ||
      (ev_push_third && !ev_take_third);
  assign ev_wr_next = ev_wr_ptr + 1'b1;
  assign ev_wr_third = ev_wr_ptr + {{(EV_AW - 2) {1'b0}}, 2'd2};
  assign ev_head = ev_mem[{ev_rd_ptr, 3'd0}+:EV_W];

  always @(posedge clk) begin
    for (entry = 0; entry < EV_DEPTH; entry = entry + 1) begin
      if (ev_take_first && ev_wr_ptr == entry[EV_AW-1:0]) begin
        ev_mem[entry*EV_W+:EV_W] <= ev_first;
      end
      if (ev_take_second && ev_wr_next == entry[EV_AW-1:0]) begin
        ev_mem[entry*EV_W+:EV_W] <= ev_second;
      end
      if (ev_take_third && ev_wr_third == entry[EV_AW-1:0]) begin
        ev_mem[entry*EV_W+:EV_W] <= top_hold;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_wr_ptr <= {EV_AW{1'b0}};
      ev_rd_ptr <= {EV_AW{1'b0}};
      ev_count  <= {(EV_AW + 1) {1'b0}};
      ev_lost   <= 1'b0;
    end else begin
      ev_wr_ptr <= ev_wr_ptr + {{(EV_AW - 2) {1'b0}}, ev_takes};
      ev_rd_ptr <= ev_rd_ptr + {{(EV_AW - 1) {1'b0}}, ev_pop};
      ev_count  <= ev_count + {{(EV_AW - 1) {1'b0}}, ev_takes} - {{EV_AW{1'b0}}, ev_pop};
      if (ev_drop) begin
        ev_lost <= 1'b1;
      end else if (sticky_clear) begin
        ev_lost <= 1'b0;
      end
    end
  end

  assign irq = irq_enable && ev_count != 0;

  // PARITY RECORD
  // The record keeps the latest error; an error in the cycle of a clear wins.
  reg                  parity_seen;
  reg [ PAR_RAM_W-1:0] parity_ram;
  reg [PAR_ADDR_W-1:0] parity_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_seen <= 1'b0;
      parity_ram  <= {PAR_RAM_W{1'b0}};
      parity_addr <= {PAR_ADDR_W{1'b0}};
    end else if (perr_valid) begin
      parity_seen <= 1'b1;
      parity_ram  <= perr_ram;
      parity_addr <= perr_addr;
    end else if (sticky_clear) begin
      parity_seen <= 1'b0;
      parity_ram  <= {PAR_RAM_W{1'b0}};
      parity_addr <= {PAR_ADDR_W{1'b0}};
    end
  end

  // COUNTERS
  reg  [WORD_AW-1:0] ar_word;
  wire               cnt_rd_hit;
  wire [     DW-1:0] cnt_rd_data;

  sptr_oe_csr_cnt #(
      .SESS_AW(SESS_AW)
  ) u_cnt (
      .clk              (clk),
      .rst_n            (rst_n),
      .frm_cnt_valid    (frm_cnt_valid),
      .frm_cnt_outcome  (frm_cnt_outcome),
      .frm_cnt_sess     (frm_cnt_sess),
      .frm_cnt_rtx      (frm_cnt_rtx),
      .frm_cnt_rtx_sess (frm_cnt_rtx_sess),
      .frm_cnt_host     (frm_cnt_host),
      .frm_cnt_pairing  (frm_cnt_pairing),
      .rx_cnt_drop      (rx_cnt_drop),
      .rx_cnt_drop_cause(rx_cnt_drop_cause),
      .rx_cnt_seg       (rx_cnt_seg),
      .rx_cnt_seg_sess  (rx_cnt_seg_sess),
      .rx_cnt_host      (rx_cnt_host),
      .ctl_cnt_drop_seg (ctl_cnt_drop_seg),
      .hrx_cnt_full     (hrx_cnt_full),
      .htx_cnt_drop     (htx_cnt_drop),
      .csr_cnt_rd_word  (ar_word),
      .cnt_rd_hit       (cnt_rd_hit),
      .cnt_rd_data      (cnt_rd_data)
  );

  // READ CHANNEL
  // The address is registered, and the data is selected and registered in the next cycle.
  reg                ar_pending;
  reg  [     DW-1:0] read_data;
  wire               ar_fire;
  wire               ar_sess_hit;
  wire [SESS_AW-1:0] ar_sess;
  wire [        3:0] ar_offset;

  assign s_axil_arready = up & ~ar_pending & ~s_axil_rvalid;
  assign ar_fire = s_axil_arvalid & s_axil_arready;
  assign s_axil_rresp = RESP_OKAY;
  assign ar_sess_hit = ar_word >= A_SESSION && ar_word < A_SESSION_END;
  assign ar_sess = ar_word[4+:SESS_AW];
  assign ar_offset = ar_word[3:0];
  assign ev_pop = ar_pending && ar_word == A_EVENT && ev_count != 0;

  // SESSION READ-BACK
  // Every session selects its word by offset, and the session is selected after.
  wire [NS*DW-1:0] sess_read;

  generate
    for (sess_g = 0; sess_g < NS; sess_g = sess_g + 1) begin : g_sess_read
      reg [DW-1:0] word;

      always @(*) begin
        word = {DW{1'b0}};
        case (ar_offset)
          S_CFG:           word[OE_SR_CFG_SEND_EN] = csr_send_en[sess_g];
          S_REMOTE_MAC_HI: word[MAC_HI_W-1:0] = csr_remote_mac[sess_g*48+MAC_LO_W+:MAC_HI_W];
          S_REMOTE_MAC_LO: word = csr_remote_mac[sess_g*48+:MAC_LO_W];
          S_REMOTE_IP:     word = csr_remote_ip[sess_g*32+:32];
          S_PORTS: begin
            word = {csr_local_port[sess_g*PORT_W+:PORT_W], csr_remote_port[sess_g*PORT_W+:PORT_W]};
          end
          S_ISS:           word = csr_iss[sess_g*32+:32];
          S_RCV_WND:       word[15:0] = csr_rcv_wnd[sess_g*16+:16];
          S_INFLIGHT:      word[15:0] = csr_inflight[sess_g*16+:16];
          S_STATE:         word[OE_ST_W-1:0] = ctl_state[sess_g*OE_ST_W+:OE_ST_W];
          S_SND_UNA:       word = ctl_snd_una[sess_g*32+:32];
          S_SND_NXT:       word = frm_snd_nxt[sess_g*32+:32];
          S_RCV_NXT:       word = ctl_rcv_nxt[sess_g*32+:32];
          S_WINDOW:        word = {ctl_peer_mss[sess_g*16+:16], ctl_snd_wnd[sess_g*16+:16]};
          default:         ;
        endcase
      end

      assign sess_read[sess_g*DW+:DW] = word;
    end
  endgenerate

  always @(*) begin
    read_data = {DW{1'b0}};
    if (ar_sess_hit) begin
      read_data = sess_read[{ar_sess, 5'd0}+:DW];
    end else if (cnt_rd_hit) begin
      read_data = cnt_rd_data;
    end else begin
      case (ar_word)
        A_ID:           read_data = OE_ID_VALUE;
        A_CONTROL: begin
          read_data[OE_CTRL_TX_EN] = csr_tx_en;
          read_data[OE_CTRL_RX_EN] = csr_rx_en;
        end
        A_STATUS: begin
          read_data[OE_STAT_EVENT]   = ev_count != 0;
          read_data[OE_STAT_EV_LOST] = ev_lost;
          read_data[OE_STAT_PARITY]  = parity_seen;
        end
        A_PARITY: begin
          read_data[PAR_ADDR_LSB+:PAR_ADDR_W]  = parity_addr;
          read_data[OE_PAR_RAM_LSB+:PAR_RAM_W] = parity_ram;
        end
        A_LOCAL_MAC_HI: read_data[MAC_HI_W-1:0] = csr_local_mac[MAC_LO_W+:MAC_HI_W];
        A_LOCAL_MAC_LO: read_data = csr_local_mac[0+:MAC_LO_W];
        A_LOCAL_IP:     read_data = csr_local_ip;
        A_IP_CFG: begin
          read_data[7:0] = csr_ttl;
          read_data[IPCFG_DSCP_LSB+:DSCP_W] = csr_dscp;
        end
        A_SPEC_DELAY:   read_data[7:0] = csr_spec_delay;
        A_ACK_DELAY:    read_data[15:0] = csr_ack_delay;
        A_PRESCALE:     read_data[15:0] = csr_prescale;
        A_RTO_INIT:     read_data[15:0] = csr_rto_init;
        A_RTO_MIN:      read_data[15:0] = csr_rto_min;
        A_RTO_MAX:      read_data[15:0] = csr_rto_max;
        A_RETRY_MAX:    read_data[3:0] = csr_retry_max;
        A_TIME_WAIT:    read_data[15:0] = csr_time_wait;
        A_MAC_RATE:     read_data[15:0] = csr_mac_rate;
        A_LOCAL_MSS:    read_data[15:0] = csr_local_mss;
        A_EVENT: begin
          if (ev_count != 0) begin
            read_data[OE_EVW_VALID] = 1'b1;
            read_data[OE_EVW_SESS_LSB+:OE_SESS_W] = ev_head[OE_EV_W+:OE_SESS_W];
            read_data[OE_EVW_CODE_LSB+:OE_EV_W] = ev_head[0+:OE_EV_W];
          end
        end
        A_IRQ_ENABLE:   read_data[0] = irq_enable;
        default:        ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending    <= 1'b0;
      ar_word       <= {WORD_AW{1'b0}};
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= {DW{1'b0}};
    end else begin
      if (ar_fire) begin
        ar_pending <= 1'b1;
        ar_word    <= s_axil_araddr[OE_AXIL_AW-1:2];
      end else if (ar_pending) begin
        ar_pending    <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= read_data;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule

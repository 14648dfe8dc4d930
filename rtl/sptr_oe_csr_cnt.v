// Order-entry engine counter bank: outcome, drop cause, host, pairing and per-session counters.
module sptr_oe_csr_cnt #(
    parameter SESS_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input wire       frm_cnt_valid,
    input wire [3:0] frm_cnt_outcome,
    // A session field has 4 bits on every port, of which SESS_AW are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] frm_cnt_sess,
    input wire       frm_cnt_rtx,
    input wire [3:0] frm_cnt_rtx_sess,
    input wire       frm_cnt_host,
    input wire       frm_cnt_pairing,
    input wire       rx_cnt_drop,
    input wire [3:0] rx_cnt_drop_cause,
    input wire       rx_cnt_seg,
    input wire [3:0] rx_cnt_seg_sess,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire       rx_cnt_host,
    input wire       ctl_cnt_drop_seg,
    input wire       hrx_cnt_full,
    input wire       htx_cnt_drop,

    input  wire [ 9:0] csr_cnt_rd_word,
    output reg         cnt_rd_hit,
    output reg  [31:0] cnt_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_oe_defs.vh"
  `include "sptr_oe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = 1 << SESS_AW;
  localparam CNT_W = OE_AXIL_DW;
  localparam WORD_AW = OE_AXIL_AW - 2;
  localparam SESS_FIELDS = 4;  // word slots per session block, the fourth unused

  // WORD ADDRESSES
  localparam [WORD_AW-1:0] A_OUTCOME = OE_REG_CNT_OUTCOME[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_DROP = OE_REG_CNT_DROP[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_HOST_RX = OE_REG_CNT_HOST_RX[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_HOST_TX = OE_REG_CNT_HOST_TX[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_PAIRING = OE_REG_CNT_PAIRING[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_HOST_TX_DROP = OE_REG_CNT_HOST_TX_DROP[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_SESSION = OE_REG_CNT_SESSION[OE_AXIL_AW-1:2];
  localparam [WORD_AW-1:0] A_OUTCOME_END = A_OUTCOME + OE_OUT_COUNT[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_DROP_END = A_DROP + OE_DROP_COUNT[WORD_AW-1:0];
  localparam [WORD_AW-1:0] A_SESSION_END = A_SESSION + SESS_FIELDS[WORD_AW-1:0] * NS[WORD_AW-1:0];
  localparam [1:0] F_SENT = OE_CNT_SESS_SENT[3:2];
  localparam [1:0] F_RTX = OE_CNT_SESS_RTX[3:2];
  localparam [1:0] F_RCVD = OE_CNT_SESS_RCVD[3:2];

  // PULSE DECODE
  // Pulses are decoded into one hit per counter and registered, so that the increment has a
  // stage of its own.
  reg     [ OE_OUT_COUNT-1:0] outcome_hit;
  reg     [OE_DROP_COUNT-1:0] drop_hit;
  reg                         host_rx_hit;
  reg                         host_tx_hit;
  reg                         pairing_hit;
  reg                         host_drop_hit;
  reg     [           NS-1:0] sent_hit;
  reg     [           NS-1:0] rtx_hit;
  reg     [           NS-1:0] rcvd_hit;
  integer                     code;
  integer                     sess;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_hit   <= {OE_OUT_COUNT{1'b0}};
      drop_hit      <= {OE_DROP_COUNT{1'b0}};
      host_rx_hit   <= 1'b0;
      host_tx_hit   <= 1'b0;
      pairing_hit   <= 1'b0;
      host_drop_hit <= 1'b0;
      sent_hit      <= {NS{1'b0}};
      rtx_hit       <= {NS{1'b0}};
      rcvd_hit      <= {NS{1'b0}};
    end else begin
      for (code = 0; code < OE_OUT_COUNT; code = code + 1) begin
        outcome_hit[code] <= frm_cnt_valid && frm_cnt_outcome == code[OE_OUT_W-1:0];
      end
      for (code = 0; code < OE_DROP_COUNT; code = code + 1) begin
        drop_hit[code] <= (rx_cnt_drop && rx_cnt_drop_cause == code[OE_DROP_W-1:0]) ||
            (ctl_cnt_drop_seg && code[OE_DROP_W-1:0] == OE_DROP_SEGMENT) ||
            (hrx_cnt_full && code[OE_DROP_W-1:0] == OE_DROP_HOST_FULL);
      end
      host_rx_hit   <= rx_cnt_host;
      host_tx_hit   <= frm_cnt_host;
      pairing_hit   <= frm_cnt_pairing;
      host_drop_hit <= htx_cnt_drop;
      for (sess = 0; sess < NS; sess = sess + 1) begin
        sent_hit[sess] <= frm_cnt_valid && frm_cnt_outcome == OE_OUT_SENT &&
            frm_cnt_sess[SESS_AW-1:0] == sess[SESS_AW-1:0];
        rtx_hit[sess] <= frm_cnt_rtx && frm_cnt_rtx_sess[SESS_AW-1:0] == sess[SESS_AW-1:0];
        rcvd_hit[sess] <= rx_cnt_seg && rx_cnt_seg_sess[SESS_AW-1:0] == sess[SESS_AW-1:0];
      end
    end
  end

  // COUNTERS
  // Every counter has its own incrementer, because up to nine sources can pulse in one cycle.
  reg [OE_OUT_COUNT*CNT_W-1:0] outcome_count;
  reg [OE_DROP_COUNT*CNT_W-1:0] drop_count;
  reg [CNT_W-1:0] host_rx_count;
  reg [CNT_W-1:0] host_tx_count;
  reg [CNT_W-1:0] pairing_count;
  reg [CNT_W-1:0] host_drop_count;
  reg [NS*CNT_W-1:0] sent_count;
  reg [NS*CNT_W-1:0] rtx_count;
  reg [NS*CNT_W-1:0] rcvd_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_count   <= {(OE_OUT_COUNT * CNT_W) {1'b0}};
      drop_count      <= {(OE_DROP_COUNT * CNT_W) {1'b0}};
      host_rx_count   <= {CNT_W{1'b0}};
      host_tx_count   <= {CNT_W{1'b0}};
      pairing_count   <= {CNT_W{1'b0}};
      host_drop_count <= {CNT_W{1'b0}};
      sent_count      <= {(NS * CNT_W) {1'b0}};
      rtx_count       <= {(NS * CNT_W) {1'b0}};
      rcvd_count      <= {(NS * CNT_W) {1'b0}};
    end else begin
      for (code = 0; code < OE_OUT_COUNT; code = code + 1) begin
        if (outcome_hit[code]) begin
          outcome_count[code*CNT_W+:CNT_W] <= outcome_count[code*CNT_W+:CNT_W] + 1'b1;
        end
      end
      for (code = 0; code < OE_DROP_COUNT; code = code + 1) begin
        if (drop_hit[code]) begin
          drop_count[code*CNT_W+:CNT_W] <= drop_count[code*CNT_W+:CNT_W] + 1'b1;
        end
      end
      if (host_rx_hit) begin
        host_rx_count <= host_rx_count + 1'b1;
      end
      if (host_tx_hit) begin
        host_tx_count <= host_tx_count + 1'b1;
      end
      if (pairing_hit) begin
        pairing_count <= pairing_count + 1'b1;
      end
      if (host_drop_hit) begin
        host_drop_count <= host_drop_count + 1'b1;
      end
      for (sess = 0; sess < NS; sess = sess + 1) begin
        if (sent_hit[sess]) begin
          sent_count[sess*CNT_W+:CNT_W] <= sent_count[sess*CNT_W+:CNT_W] + 1'b1;
        end
        if (rtx_hit[sess]) begin
          rtx_count[sess*CNT_W+:CNT_W] <= rtx_count[sess*CNT_W+:CNT_W] + 1'b1;
        end
        if (rcvd_hit[sess]) begin
          rcvd_count[sess*CNT_W+:CNT_W] <= rcvd_count[sess*CNT_W+:CNT_W] + 1'b1;
        end
      end
    end
  end

  // READ SELECT
  // Indexed views are padded to 16 entries, so no select passes the end.
  localparam VIEW_N = 16;

  wire [VIEW_N*CNT_W-1:0] outcome_view;
  wire [VIEW_N*CNT_W-1:0] drop_view;
  wire [VIEW_N*CNT_W-1:0] sent_view;
  wire [VIEW_N*CNT_W-1:0] rtx_view;
  wire [VIEW_N*CNT_W-1:0] rcvd_view;
  wire [             3:0] rd_index;
  wire [             3:0] rd_sess;
  wire [             1:0] rd_field;

  assign outcome_view = {{((VIEW_N - OE_OUT_COUNT) * CNT_W) {1'b0}}, outcome_count};
  assign drop_view = {{((VIEW_N - OE_DROP_COUNT) * CNT_W) {1'b0}}, drop_count};
  generate
    if (NS < VIEW_N) begin : g_sess_pad
      assign sent_view = {{((VIEW_N - NS) * CNT_W) {1'b0}}, sent_count};
      assign rtx_view  = {{((VIEW_N - NS) * CNT_W) {1'b0}}, rtx_count};
      assign rcvd_view = {{((VIEW_N - NS) * CNT_W) {1'b0}}, rcvd_count};
    end else begin : g_sess_full
      assign sent_view = sent_count;
      assign rtx_view  = rtx_count;
      assign rcvd_view = rcvd_count;
    end
  endgenerate
  assign rd_index = csr_cnt_rd_word[3:0];
  assign rd_sess  = csr_cnt_rd_word[5:2];
  assign rd_field = csr_cnt_rd_word[1:0];

  always @(*) begin
    cnt_rd_hit  = 1'b0;
    cnt_rd_data = {CNT_W{1'b0}};
    if (csr_cnt_rd_word >= A_OUTCOME && csr_cnt_rd_word < A_OUTCOME_END) begin
      cnt_rd_hit  = 1'b1;
      cnt_rd_data = outcome_view[{rd_index, 5'd0}+:CNT_W];
    end
    if (csr_cnt_rd_word >= A_DROP && csr_cnt_rd_word < A_DROP_END) begin
      cnt_rd_hit  = 1'b1;
      cnt_rd_data = drop_view[{rd_index, 5'd0}+:CNT_W];
    end
    if (csr_cnt_rd_word == A_HOST_RX) begin
      cnt_rd_hit  = 1'b1;
      cnt_rd_data = host_rx_count;
    end
    if (csr_cnt_rd_word == A_HOST_TX) begin
      cnt_rd_hit  = 1'b1;
      cnt_rd_data = host_tx_count;
    end
    if (csr_cnt_rd_word == A_PAIRING) begin
      cnt_rd_hit  = 1'b1;
      cnt_rd_data = pairing_count;
    end
    if (csr_cnt_rd_word == A_HOST_TX_DROP) begin
      cnt_rd_hit  = 1'b1;
      cnt_rd_data = host_drop_count;
    end
    if (csr_cnt_rd_word >= A_SESSION && csr_cnt_rd_word < A_SESSION_END) begin
      case (rd_field)
        F_SENT: begin
          cnt_rd_hit  = 1'b1;
          cnt_rd_data = sent_view[{rd_sess, 5'd0}+:CNT_W];
        end
        F_RTX: begin
          cnt_rd_hit  = 1'b1;
          cnt_rd_data = rtx_view[{rd_sess, 5'd0}+:CNT_W];
        end
        F_RCVD: begin
          cnt_rd_hit  = 1'b1;
          cnt_rd_data = rcvd_view[{rd_sess, 5'd0}+:CNT_W];
        end
        default: ;
      endcase
    end
  end

endmodule

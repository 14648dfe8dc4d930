// Framer resolver: status records, descriptor fates, verdict takes and snd_nxt.
module sptr_oe_txfrm_res #(
    parameter SESS_AW = 4,
    parameter DESC_AW = 6
) (
    input wire clk,
    input wire rst_n,

    input wire               fin_valid,
    input wire [        1:0] fin_cls,
    input wire [        2:0] fin_kind,
    input wire [SESS_AW-1:0] fin_sess,
    input wire               fin_spec,
    input wire [       15:0] fin_tag,
    input wire [        9:0] fin_len,
    input wire [DESC_AW-1:0] fin_desc,
    input wire [       31:0] fin_seq,
    input wire [       31:0] fin_ack,
    input wire [       31:0] fin_syn_next,
    input wire [       15:0] fin_sum,
    input wire               fin_first_fin,
    input wire               fin_commit,
    input wire [        3:0] fin_outcome,

    input wire               sched_go,
    input wire [        1:0] sched_cls,
    input wire [        3:0] sched_sess,
    input wire               sched_spec,
    input wire [       15:0] sched_tag,
    input wire [        9:0] sched_len,
    input wire [DESC_AW-1:0] sched_desc,
    input wire [       15:0] sched_sum,
    input wire               sched_res,
    input wire [        3:0] sched_res_outcome,

    output wire                     frm_msg_open,
    output wire                     frm_fate_valid,
    output wire                     frm_fate_commit,
    output wire                     frm_sts_room,
    output reg  [(32<<SESS_AW)-1:0] frm_snd_nxt,

    output wire vrd_take,

    output wire        m_sts_tvalid,
    input  wire        m_sts_tready,
    output wire [63:0] m_sts_tdata,

    output wire                    frm_sent,
    output wire [             3:0] frm_sent_sess,
    output wire [             1:0] frm_sent_cls,
    output wire [             2:0] frm_sent_kind,
    output wire [            31:0] frm_sent_ack,
    output wire [            31:0] frm_sent_end,
    output reg  [(1<<SESS_AW)-1:0] frm_fin_sent,

    output reg [((DESC_AW+1)<<SESS_AW)-1:0] frm_res_count,

    input  wire                       rcl_fate_rd,
    input  wire [SESS_AW+DESC_AW-1:0] rcl_fate_addr,
    output wire [               58:0] fate_rd_data,
    output wire                       fate_rd_perr,
    input  wire                       rtx_fate_rd,
    input  wire [SESS_AW+DESC_AW-1:0] rtx_fate_addr,
    output wire [               58:0] rtx_fate_data,
    output wire                       rtx_fate_perr,

    output wire       frm_ev_valid,
    output wire [3:0] frm_ev_sess,
    output wire [3:0] frm_ev_code,

    output wire       frm_cnt_valid,
    output wire [3:0] frm_cnt_outcome,
    output wire [3:0] frm_cnt_sess,
    output wire       frm_cnt_pairing,
    output wire       frm_cnt_rtx,
    output wire [3:0] frm_cnt_rtx_sess,

    output wire       frm_rtx_perr,
    output wire [3:0] frm_rtx_perr_sess,
    output wire       frm_rtx_done,
    output wire [3:0] frm_rtx_done_sess
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam CNT_W = DESC_AW + 1;
  localparam STS_AW = 2;
  localparam STS_DEPTH = 1 << STS_AW;
  localparam [STS_AW:0] STS_FULL = STS_DEPTH;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  `include "sptr_oe_sess_port.vh"

  // LAST BEAT
  // The fate and context of the frame whose last beat is loaded, or that is withdrawn, are held
  // for the next cycle, its T.
  reg               t_valid_q;
  reg [        1:0] t_cls_q;
  reg [        2:0] t_kind_q;
  reg [SESS_AW-1:0] t_sess_q;
  reg               t_spec_q;
  reg [       15:0] t_tag_q;
  reg [        9:0] t_len_q;
  reg [DESC_AW-1:0] t_desc_q;
  reg [       31:0] t_seq_q;
  reg [       31:0] t_ack_q;
  reg [       31:0] t_next_q;
  reg [       31:0] t_syn_next_q;
  reg [       31:0] t_snd_nxt_q;
  reg [       15:0] t_sum_q;
  reg               t_fin_first_q;
  reg               t_commit_q;
  reg [        3:0] t_outcome_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid_q <= 1'b0;
    end else begin
      t_valid_q <= fin_valid;
    end
  end

  always @(posedge clk) begin
    if (fin_valid) begin
      t_cls_q       <= fin_cls;
      t_kind_q      <= fin_kind;
      t_sess_q      <= fin_sess;
      t_spec_q      <= fin_spec;
      t_tag_q       <= fin_tag;
      t_len_q       <= fin_len;
      t_desc_q      <= fin_desc;
      t_seq_q       <= fin_seq;
      t_ack_q       <= fin_ack;
      t_next_q      <= fin_seq + {22'd0, fin_len} + {31'd0, fin_first_fin};
      t_syn_next_q  <= fin_syn_next;
      t_snd_nxt_q   <= frm_snd_nxt[{fin_sess, 5'd0}+:32];
      t_sum_q       <= fin_sum;
      t_fin_first_q <= fin_first_fin;
      t_commit_q    <= fin_commit;
      t_outcome_q   <= fin_outcome;
    end
  end

  wire t_msg;
  wire t_ctl;
  wire t_rtx;
  wire t_syn;
  wire t_fin;
  wire t_fin_first;

  assign t_msg = t_valid_q && t_cls_q == OE_CLS_MSG;
  assign t_ctl = t_valid_q && t_cls_q == OE_CLS_CTL;
  assign t_rtx = t_valid_q && t_cls_q == OE_CLS_RTX;
  assign t_syn = t_ctl && t_kind_q == OE_CTL_SYN;
  assign t_fin = t_ctl && t_kind_q == OE_CTL_FIN;
  assign t_fin_first = t_fin && t_fin_first_q;

  assign frm_fate_valid = t_msg;
  assign frm_fate_commit = t_commit_q;

  // RESOLUTION RECORD
  // A message resolves at the T of its frame, in the cycle after its frame is withdrawn, or by
  // a resolution of the scheduler. The last comes only while no message frame is open, so it
  // meets neither of the others.
  wire                rec_valid;
  wire [ SESS_AW-1:0] rec_sess;
  wire [        15:0] rec_tag;
  wire [OE_OUT_W-1:0] rec_outcome;
  wire                rec_spec;
  wire [         9:0] rec_len;
  wire [ DESC_AW-1:0] rec_desc;
  wire [        15:0] rec_sum;
  wire                rec_sent;
  wire [        31:0] rec_seq;
  wire                rec_refused;
  wire                rec_has_desc;

  assign rec_valid = t_msg || sched_res;
  assign rec_sess = t_msg ? t_sess_q : sched_sess[SESS_AW-1:0];
  assign rec_tag = t_msg ? t_tag_q : sched_tag;
  assign rec_outcome = t_msg ? t_outcome_q : sched_res_outcome;
  assign rec_spec = t_msg ? t_spec_q : sched_spec;
  assign rec_len = t_msg ? t_len_q : sched_len;
  assign rec_desc = t_msg ? t_desc_q : sched_desc;
  assign rec_sum = t_msg ? t_sum_q : sched_sum;
  assign rec_sent = t_msg && t_commit_q;
  assign rec_seq = rec_sent ? t_seq_q : 32'd0;
  assign rec_refused = rec_outcome == OE_OUT_STATE || rec_outcome == OE_OUT_LENGTH ||
      rec_outcome == OE_OUT_SPACE;
  assign rec_has_desc = rec_valid && !rec_refused;

  assign vrd_take = rec_valid && rec_spec;

  // DESCRIPTOR FATES
  // Two copies written together, one read port each for the reclaimer and the walker.
  wire [SESS_AW+DESC_AW-1:0] fate_wr_addr;
  wire [      OE_FATE_W-1:0] fate_wr_fields;
  wire [        OE_FATE_W:0] fate_wr_data;
  wire [        OE_FATE_W:0] fate_rcl_word;
  wire [        OE_FATE_W:0] fate_rtx_word;

  assign fate_wr_addr   = {rec_sess, rec_desc};
  assign fate_wr_fields = {rec_sum, rec_sent, rec_len, rec_seq};
  assign fate_wr_data   = {^fate_wr_fields, fate_wr_fields};

  sptr_ram_2p #(
      .DEPTH(1 << (SESS_AW + DESC_AW)),
      .WIDTH(OE_FATE_W + 1)
  ) u_fate_rcl (
      .clk    (clk),
      .wr_en  (rec_has_desc),
      .wr_addr(fate_wr_addr),
      .wr_data(fate_wr_data),
      .rd_en  (rcl_fate_rd),
      .rd_addr(rcl_fate_addr),
      .rd_data(fate_rcl_word)
  );

  sptr_ram_2p #(
      .DEPTH(1 << (SESS_AW + DESC_AW)),
      .WIDTH(OE_FATE_W + 1)
  ) u_fate_rtx (
      .clk    (clk),
      .wr_en  (rec_has_desc),
      .wr_addr(fate_wr_addr),
      .wr_data(fate_wr_data),
      .rd_en  (rtx_fate_rd),
      .rd_addr(rtx_fate_addr),
      .rd_data(fate_rtx_word)
  );

  assign fate_rd_data  = fate_rcl_word[OE_FATE_W-1:0];
  assign fate_rd_perr  = ^fate_rcl_word;
  assign rtx_fate_data = fate_rtx_word[OE_FATE_W-1:0];
  assign rtx_fate_perr = ^fate_rtx_word;

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      localparam [SESS_AW-1:0] SESS_ID = sess_index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          frm_res_count[CNT_W*sess_index+:CNT_W] <= {CNT_W{1'b0}};
        end else if (rec_has_desc && rec_sess == SESS_ID) begin
          frm_res_count[CNT_W*sess_index+:CNT_W] <= frm_res_count[CNT_W*sess_index+:CNT_W] +
              CNT_ONE;
        end
      end

      // SND_NXT
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          frm_snd_nxt[32*sess_index+:32] <= 32'd0;
        end else if (t_sess_q == SESS_ID) begin
          if (rec_sent || t_fin_first) begin
            frm_snd_nxt[32*sess_index+:32] <= t_next_q;
          end else if (t_syn) begin
            frm_snd_nxt[32*sess_index+:32] <= t_syn_next_q;
          end
        end
      end

      // FIN SENT SINCE THE SYN
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          frm_fin_sent[sess_index] <= 1'b0;
        end else if (t_sess_q == SESS_ID) begin
          if (t_fin) begin
            frm_fin_sent[sess_index] <= 1'b1;
          end else if (t_syn) begin
            frm_fin_sent[sess_index] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // STATUS QUEUE
  reg  [      63:0] sts_word    [0:STS_DEPTH-1];
  reg  [STS_AW-1:0] sts_wr_q;
  reg  [STS_AW-1:0] sts_rd_q;
  reg  [  STS_AW:0] sts_count_q;
  wire              sts_pop;
  wire [      63:0] sts_record;

  assign sts_record = {rec_seq, 7'd0, rec_spec, rec_outcome, sess_port(rec_sess), rec_tag};
  assign sts_pop = m_sts_tvalid && m_sts_tready;
  assign m_sts_tvalid = sts_count_q != {(STS_AW + 1) {1'b0}};
  assign m_sts_tdata = sts_word[sts_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_wr_q    <= {STS_AW{1'b0}};
      sts_rd_q    <= {STS_AW{1'b0}};
      sts_count_q <= {(STS_AW + 1) {1'b0}};
    end else begin
      if (rec_valid) begin
        sts_wr_q <= sts_wr_q + {{(STS_AW - 1) {1'b0}}, 1'b1};
      end
      if (sts_pop) begin
        sts_rd_q <= sts_rd_q + {{(STS_AW - 1) {1'b0}}, 1'b1};
      end
      sts_count_q <= sts_count_q + {{STS_AW{1'b0}}, rec_valid} - {{STS_AW{1'b0}}, sts_pop};
    end
  end

  always @(posedge clk) begin
    if (rec_valid) begin
      sts_word[sts_wr_q] <= sts_record;
    end
  end

  // OWED RECORDS
  // Every message frame launched and not yet at its T owes one record.
  reg  [1:0] owed_q;
  wire       msg_go;

  assign msg_go = sched_go && sched_cls == OE_CLS_MSG;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 2'd0;
    end else begin
      owed_q <= owed_q + {1'b0, msg_go} - {1'b0, t_msg};
    end
  end

  assign frm_msg_open = owed_q != 2'd0;
  assign frm_sts_room = sts_count_q + {1'b0, owed_q} < STS_FULL;

  // TO SESSION CONTROL
  assign frm_sent = rec_sent || t_ctl;
  assign frm_sent_sess = sess_port(t_sess_q);
  assign frm_sent_cls = t_cls_q;
  assign frm_sent_kind = t_kind_q;
  assign frm_sent_ack = t_ack_q;
  assign frm_sent_end = (t_msg || t_fin_first) ? t_next_q : t_syn ? t_syn_next_q : t_snd_nxt_q;

  // EVENTS AND COUNTERS
  wire rec_pairing;
  wire rec_parity;

  assign rec_pairing = rec_valid && rec_outcome == OE_OUT_PAIRING;
  assign rec_parity = rec_valid && rec_outcome == OE_OUT_PARITY;

  assign frm_ev_valid = rec_pairing || rec_parity;
  assign frm_ev_sess = sess_port(rec_sess);
  assign frm_ev_code = rec_parity ? OE_EV_PARITY : OE_EV_PAIRING;

  assign frm_cnt_valid = rec_valid;
  assign frm_cnt_outcome = rec_outcome;
  assign frm_cnt_sess = sess_port(rec_sess);
  assign frm_cnt_pairing = rec_pairing;

  // RETRANSMISSIONS
  // Every retransmission is reported done at its T, or in the cycle after it is withdrawn. One
  // that read a bad word went out with a bad FCS, so it is not counted as sent and asks for the
  // session reset instead. A withdrawn one (CLOSED) did neither.
  assign frm_cnt_rtx = t_rtx && t_outcome_q == OE_OUT_SENT;
  assign frm_cnt_rtx_sess = sess_port(t_sess_q);
  assign frm_rtx_perr = t_rtx && t_outcome_q == OE_OUT_PARITY;
  assign frm_rtx_perr_sess = sess_port(t_sess_q);
  assign frm_rtx_done = t_rtx;
  assign frm_rtx_done_sess = sess_port(t_sess_q);

endmodule

// Assertions bound into sptr_oe_txfrm_res.
module sptr_oe_txfrm_res_checker #(
    parameter SESS_AW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic               t_msg,
    input logic               t_ctl,
    input logic               t_rtx,
    input logic               t_syn,
    input logic               t_fin,
    input logic               t_fin_first,
    input logic [        2:0] t_kind_q,
    input logic [SESS_AW-1:0] t_sess_q,
    input logic [       31:0] t_seq_q,
    input logic [        9:0] t_len_q,
    input logic               t_commit_q,
    input logic [        3:0] t_outcome_q,
    input logic               t_spec_q,
    input logic               sched_res,
    input logic               sched_go,
    input logic               msg_go,
    input logic [        1:0] owed_q,
    input logic [        2:0] sts_count_q,
    input logic               rec_valid,
    input logic               sts_pop,
    input logic               frm_sts_room,
    input logic               m_sts_tvalid,
    input logic               m_sts_tready,
    input logic [       63:0] m_sts_tdata,
    input logic               vrd_take,
    input logic               rec_spec,
    input logic               frm_sent,
    input logic [       31:0] frm_sent_end,
    input logic               frm_fate_valid,
    input logic               frm_rtx_done,
    input logic               frm_rtx_perr,
    input logic               frm_cnt_rtx,

    input logic [(32<<SESS_AW)-1:0] frm_snd_nxt,
    input logic [ (1<<SESS_AW)-1:0] frm_fin_sent
);

  `include "sptr_oe_defs.vh"

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // RESOLUTIONS
  a_res_not_at_t :
  assert property (!(t_msg && sched_res));
  a_res_no_open_frame :
  assert property (sched_res |-> owed_q == 2'd0);
  a_commit_is_sent :
  assert property (t_msg |-> t_commit_q == (t_outcome_q == OE_OUT_SENT));
  a_plain_commits :
  assert property (t_msg && !t_spec_q |-> t_commit_q || t_outcome_q == OE_OUT_PARITY ||
      t_outcome_q == OE_OUT_CLOSED);
  a_take_per_spec :
  assert property (vrd_take == (rec_valid && rec_spec));
  a_sent_with_fate :
  assert property (frm_fate_valid && t_commit_q |-> frm_sent);
  a_sent_source :
  assert property (frm_sent |-> t_msg && t_commit_q || t_ctl);

  // SND_NXT
  a_snd_nxt_at_t :
  assert property (!$stable(frm_snd_nxt) |-> $past(t_msg && t_commit_q || t_ctl));

  // CONTROL FRAMES
  // snd_nxt of a session holds from a frame's first beat to its T, so these compare the
  // sequence number sent with the value at T.
  logic [31:0] t_snd_nxt;

  assign t_snd_nxt = frm_snd_nxt[32*t_sess_q+:32];

  a_fin_first_once :
  assert property (t_fin_first |-> !frm_fin_sent[t_sess_q]);
  a_fin_first_seq :
  assert property (t_fin_first |-> t_seq_q == t_snd_nxt);
  a_fin_first_advances :
  assert property (t_fin_first |=> frm_snd_nxt[32*$past(t_sess_q)+:32] == $past(t_seq_q) + 32'd1);
  a_fin_again_seq :
  assert property (t_fin && !t_fin_first |-> frm_fin_sent[t_sess_q] &&
      t_seq_q == t_snd_nxt - 32'd1);
  a_fin_again_holds :
  assert property (t_fin && !t_fin_first |=> $stable(frm_snd_nxt));
  a_rst_seq :
  assert property (t_ctl && t_kind_q == OE_CTL_RST |-> t_seq_q == t_snd_nxt);
  a_fin_flag_cleared_by_syn :
  assert property (t_syn |=> !frm_fin_sent[$past(t_sess_q)]);
  a_sent_end_msg :
  assert property (frm_sent && t_msg |-> frm_sent_end == t_seq_q + {22'd0, t_len_q});
  a_sent_end_fin :
  assert property (frm_sent && t_fin_first |-> frm_sent_end == t_seq_q + 32'd1);

  // RETRANSMISSIONS
  a_rtx_no_record :
  assert property (t_rtx |-> !frm_sent && !frm_fate_valid);
  a_rtx_done_each :
  assert property (frm_rtx_done == t_rtx);
  a_rtx_perr_or_count :
  assert property (t_rtx && t_outcome_q != OE_OUT_CLOSED |-> frm_rtx_perr != frm_cnt_rtx);
  a_rtx_withdrawn_quiet :
  assert property (t_rtx && t_outcome_q == OE_OUT_CLOSED |-> !frm_rtx_perr && !frm_cnt_rtx);

  // WITHDRAWN MESSAGES
  a_withdrawn_keeps_snd_nxt :
  assert property (t_msg && t_outcome_q == OE_OUT_CLOSED |=> $stable(frm_snd_nxt));
  a_rtx_keep_snd_nxt :
  assert property (t_rtx |=> $stable(frm_snd_nxt));

  // OWED RECORDS
  a_owed_no_overflow :
  assert property (msg_go |-> owed_q < 2'd2 || t_msg);
  a_owed_no_underflow :
  assert property (t_msg |-> owed_q != 2'd0);

  // STATUS QUEUE
  a_sts_no_overflow :
  assert property (rec_valid |-> sts_count_q < 3'd4 || sts_pop);
  a_sts_room_held :
  assert property (sts_count_q + {1'b0, owed_q} <= 3'd4);
  a_sts_hold :
  assert property (m_sts_tvalid && !m_sts_tready |=> m_sts_tvalid && $stable(m_sts_tdata));
  a_sts_launch_room :
  assert property (msg_go || sched_res |-> $past(frm_sts_room));

endmodule

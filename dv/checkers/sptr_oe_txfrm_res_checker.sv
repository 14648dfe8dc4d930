// Assertions bound into sptr_oe_txfrm_res.
module sptr_oe_txfrm_res_checker #(
    parameter SESS_AW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic        t_msg,
    input logic        t_ctl,
    input logic        t_commit_q,
    input logic [ 3:0] t_outcome_q,
    input logic        t_spec_q,
    input logic        sched_res,
    input logic        sched_go,
    input logic        msg_go,
    input logic [ 1:0] owed_q,
    input logic [ 2:0] sts_count_q,
    input logic        rec_valid,
    input logic        sts_pop,
    input logic        frm_sts_room,
    input logic        m_sts_tvalid,
    input logic        m_sts_tready,
    input logic [63:0] m_sts_tdata,
    input logic        vrd_take,
    input logic        rec_spec,
    input logic        frm_sent,
    input logic        frm_fate_valid,

    input logic [(32<<SESS_AW)-1:0] frm_snd_nxt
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
  assert property (t_msg && !t_spec_q |-> t_commit_q || t_outcome_q == OE_OUT_PARITY);
  a_take_per_spec :
  assert property (vrd_take == (rec_valid && rec_spec));
  a_sent_with_fate :
  assert property (frm_fate_valid && t_commit_q |-> frm_sent);
  a_sent_source :
  assert property (frm_sent |-> t_msg && t_commit_q || t_ctl);

  // SND_NXT
  a_snd_nxt_at_t :
  assert property (!$stable(frm_snd_nxt) |-> $past(t_msg && t_commit_q || t_ctl));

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

// Assertions on the engine's counter bank: pulses in range, one step per pulse.
module sptr_oe_csr_cnt_checker #(
    parameter SESS_AW = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       frm_cnt_valid,
    input logic [                3:0] frm_cnt_outcome,
    input logic [                3:0] frm_cnt_sess,
    input logic                       frm_cnt_rtx,
    input logic [                3:0] frm_cnt_rtx_sess,
    input logic                       rx_cnt_drop,
    input logic [                3:0] rx_cnt_drop_cause,
    input logic                       rx_cnt_seg,
    input logic [                3:0] rx_cnt_seg_sess,
    input logic [          10*32-1:0] outcome_count,
    input logic [                9:0] outcome_hit,
    input logic [(1<<SESS_AW)*32-1:0] sent_count,
    input logic [   (1<<SESS_AW)-1:0] sent_hit
);

  `include "sptr_oe_defs.vh"

  localparam int NS = 1 << SESS_AW;

  // PULSES IN RANGE
  // The SEGMENT cause comes from ctl alone.
  a_outcome_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_cnt_valid |-> frm_cnt_outcome < OE_OUT_COUNT && (frm_cnt_sess >> SESS_AW) == 0);

  a_drop_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_cnt_drop |-> rx_cnt_drop_cause < OE_DROP_SEGMENT);

  a_rtx_sess_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_cnt_rtx |-> (frm_cnt_rtx_sess >> SESS_AW) == 0);

  a_seg_sess_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_cnt_seg |-> (rx_cnt_seg_sess >> SESS_AW) == 0);

  // ONE STEP PER PULSE
  a_outcome_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(outcome_hit));

  for (genvar code = 0; code < OE_OUT_COUNT; code++) begin : g_outcome
    a_outcome_step :
    assert property (@(posedge clk) disable iff (!rst_n) outcome_count[code*32+:32] == $past(
        outcome_count[code*32+:32]
    ) + 32'($past(
        outcome_hit[code]
    )));
  end

  for (genvar sess = 0; sess < NS; sess++) begin : g_sent
    a_sent_step :
    assert property (@(posedge clk) disable iff (!rst_n) sent_count[sess*32+:32] == $past(
        sent_count[sess*32+:32]
    ) + 32'($past(
        sent_hit[sess]
    )));
  end

endmodule

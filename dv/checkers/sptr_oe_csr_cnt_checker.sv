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
    input logic [           9*32-1:0] drop_count,
    input logic [                8:0] drop_hit,
    input logic [               31:0] host_rx_count,
    input logic                       host_rx_hit,
    input logic [               31:0] host_tx_count,
    input logic                       host_tx_hit,
    input logic [               31:0] pairing_count,
    input logic                       pairing_hit,
    input logic [               31:0] host_drop_count,
    input logic                       host_drop_hit,
    input logic [(1<<SESS_AW)*32-1:0] sent_count,
    input logic [   (1<<SESS_AW)-1:0] sent_hit,
    input logic [(1<<SESS_AW)*32-1:0] rtx_count,
    input logic [   (1<<SESS_AW)-1:0] rtx_hit,
    input logic [(1<<SESS_AW)*32-1:0] rcvd_count,
    input logic [   (1<<SESS_AW)-1:0] rcvd_hit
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

  // DECODE
  a_outcome_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(outcome_hit));

  a_sent_is_outcome_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sent_hit
  ) && ((sent_hit != 0) == outcome_hit[OE_OUT_SENT]));

  a_rtx_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rtx_hit));

  a_rcvd_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rcvd_hit));

  // ONE STEP PER PULSE
  // Every counter moves by exactly its registered hit and wraps at 2^32.
  for (genvar code = 0; code < OE_OUT_COUNT; code++) begin : g_outcome
    a_outcome_step :
    assert property (@(posedge clk) disable iff (!rst_n) outcome_count[code*32+:32] == 32'($past(
        outcome_count[code*32+:32]
    ) + $past(
        outcome_hit[code]
    )));
  end

  for (genvar cause = 0; cause < OE_DROP_COUNT; cause++) begin : g_drop
    a_drop_step :
    assert property (@(posedge clk) disable iff (!rst_n) drop_count[cause*32+:32] == 32'($past(
        drop_count[cause*32+:32]
    ) + $past(
        drop_hit[cause]
    )));
  end

  a_host_rx_step :
  assert property (@(posedge clk) disable iff (!rst_n) host_rx_count == 32'($past(
      host_rx_count
  ) + $past(
      host_rx_hit
  )));

  a_host_tx_step :
  assert property (@(posedge clk) disable iff (!rst_n) host_tx_count == 32'($past(
      host_tx_count
  ) + $past(
      host_tx_hit
  )));

  a_host_drop_step :
  assert property (@(posedge clk) disable iff (!rst_n) host_drop_count == 32'($past(
      host_drop_count
  ) + $past(
      host_drop_hit
  )));

  a_pairing_step :
  assert property (@(posedge clk) disable iff (!rst_n) pairing_count == 32'($past(
      pairing_count
  ) + $past(
      pairing_hit
  )));

  for (genvar sess = 0; sess < NS; sess++) begin : g_sess
    a_sent_step :
    assert property (@(posedge clk) disable iff (!rst_n) sent_count[sess*32+:32] == 32'($past(
        sent_count[sess*32+:32]
    ) + $past(
        sent_hit[sess]
    )));

    a_rtx_step :
    assert property (@(posedge clk) disable iff (!rst_n) rtx_count[sess*32+:32] == 32'($past(
        rtx_count[sess*32+:32]
    ) + $past(
        rtx_hit[sess]
    )));

    a_rcvd_step :
    assert property (@(posedge clk) disable iff (!rst_n) rcvd_count[sess*32+:32] == 32'($past(
        rcvd_count[sess*32+:32]
    ) + $past(
        rcvd_hit[sess]
    )));
  end

endmodule

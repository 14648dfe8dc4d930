// Assertions bound into sptr_rx.
module sptr_rx_checker #(
    parameter DUE_LINE_LEN = 43
) (
    input logic clk,
    input logic rst_n,

    input logic        s_ord_tvalid,
    input logic        s_ord_tready,
    input logic [63:0] s_ord_tdata,
    input logic [ 7:0] s_ord_tkeep,
    input logic        s_ord_tlast,
    input logic        core_ready,
    input logic        csr_seq_wr,
    input logic [31:0] csr_seq_wdata,
    input logic [31:0] rx_seq_last,

    input logic rx_lkp_valid,
    input logic rx_job_announce,
    input logic rx_job_valid,

    input logic        rx_desc_valid,
    input logic [ 5:0] rx_desc_ring,
    input logic [ 3:0] rx_desc_beats,
    input logic [ 1:0] rx_desc_verdict,
    input logic        rx_desc_job,
    input logic [31:0] rx_desc_seq,
    input logic        tx_desc_pop,
    input logic        rx_due,
    input logic        tx_ring_release,
    input logic [ 3:0] tx_ring_release_beats,

    input logic                    port_in_msg,
    input logic [             3:0] port_count,
    input logic [             6:0] ring_free,
    input logic [             6:0] desc_free,
    input logic                    beat_stored,
    input logic                    msg_end,
    input logic                    msg_ok,
    input logic [             3:0] in_index_r,
    input logic                    in_last_r,
    input logic                    push_valid,
    input logic [             6:0] desc_stored,
    input logic                    desc_rd_en,
    input logic [DUE_LINE_LEN-1:0] due_line,
    input logic [DUE_LINE_LEN-1:0] due_inject
);

  // Shared localparam files, of which the checker uses a part.
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_stage.vh"

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INPUT STREAM
  // The sender's own rules, checked so that a broken environment is reported here.
  a_in_valid_held :
  assert property (s_ord_tvalid && !s_ord_tready |=> s_ord_tvalid);
  logic [BEAT_W+KEEP_W:0] in_payload;
  assign in_payload = {s_ord_tdata, s_ord_tkeep, s_ord_tlast};
  a_in_payload_stable :
  assert property (s_ord_tvalid && !s_ord_tready |=> $stable(in_payload));

  // READY
  a_ready_in_msg :
  assert property (port_in_msg |-> s_ord_tready);
  a_ready_not_before_core :
  assert property (!core_ready && !port_in_msg |=> !s_ord_tready);

  // The same rule from the port alone.
  logic open_message;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_message <= 1'b0;
    end else if (s_ord_tvalid && s_ord_tready) begin
      open_message <= !s_ord_tlast;
    end
  end
  a_ready_falls_between :
  assert property (open_message |-> s_ord_tready);

  // CREDITS
  a_ring_credit_range :
  assert property (ring_free <= RING_DEPTH);
  a_desc_credit_range :
  assert property (desc_free <= DESC_DEPTH);

  // RING OCCUPANCY
  // Beats written and not yet released never exceed the ring, and the space reserved for
  // the open message is always there.
  int ring_held;
  int ring_returned;
  assign ring_returned = tx_ring_release ? int'(tx_ring_release_beats) : 0;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_held <= 0;
    end else begin
      ring_held <= ring_held + int'(beat_stored) - ring_returned;
    end
  end
  a_ring_no_overflow :
  assert property (ring_held <= RING_DEPTH);
  a_ring_no_underflow :
  assert property (ring_held >= 0);
  a_ring_within_credit :
  assert property (ring_held <= RING_DEPTH - int'(ring_free));
  // Credits match the messages and beats they cover.
  a_desc_credit :
  assert property (DESC_DEPTH - int'(desc_free) ==
      int'(port_in_msg && port_count < ORDER_BEATS) + int'(msg_end) + int'(push_valid) +
      int'(desc_stored) + int'(rx_desc_valid));
  a_ring_credit_exact :
  assert property (RING_DEPTH - int'(ring_free) ==
      (port_in_msg ? ORDER_BEATS - int'(port_count) : 0) + int'(beat_stored) + ring_held);

  a_release_beats :
  assert property (tx_ring_release |->
      tx_ring_release_beats >= 1 && tx_ring_release_beats <= ORDER_BEATS);

  // DESCRIPTOR QUEUE
  a_desc_no_overflow :
  assert property (desc_stored <= DESC_DEPTH);
  a_desc_push_room :
  assert property (push_valid |-> desc_stored < DESC_DEPTH || desc_rd_en);
  a_desc_pop_valid :
  assert property (tx_desc_pop |-> rx_desc_valid);
  logic [RING_AW+4+RXV_W+SEQ_W:0] desc_head;
  assign desc_head = {rx_desc_ring, rx_desc_beats, rx_desc_verdict, rx_desc_job, rx_desc_seq};
  a_desc_head_stable :
  assert property (rx_desc_valid && !tx_desc_pop |=> rx_desc_valid && $stable(desc_head));
  a_desc_beats :
  assert property (rx_desc_valid |-> rx_desc_beats >= 1 && rx_desc_beats <= ORDER_BEATS);
  a_desc_job_ok :
  assert property (rx_desc_valid |-> rx_desc_job == (rx_desc_verdict == RXV_OK));
  a_desc_job_full :
  assert property (rx_desc_valid && rx_desc_job |-> rx_desc_beats == ORDER_BEATS);

  // LOOKUP AND JOB
  logic beat1_accept;
  assign beat1_accept = s_ord_tvalid && s_ord_tready && port_count == 1;
  a_lookup_time :
  assert property (beat1_accept |-> ##LKP_OFS rx_lkp_valid);
  a_lookup_only :
  assert property (rx_lkp_valid |-> $past(beat1_accept, LKP_OFS));
  a_announce_full_order :
  assert property (rx_job_announce |-> msg_end && in_last_r && in_index_r == ORDER_BEATS - 1);
  a_job_after_announce :
  assert property (rx_job_valid == $past(rx_job_announce, JOB_OFS - ANNOUNCE_OFS));
  a_job_spacing :
  assert property (rx_job_announce |=> !rx_job_announce [* ORDER_BEATS - 1]);
  a_seq_update :
  assert property (!csr_seq_wr && !msg_ok |=> $stable(rx_seq_last));
  a_seq_write :
  assert property (csr_seq_wr |=> rx_seq_last == $past(csr_seq_wdata));

  // DUE
  // Dues are strictly increasing, so an injected pulse never meets one already in the line.
  a_due_no_collision :
  assert property (msg_end |-> ((due_line >> 1) & due_inject) == 0);
  // Due pulse TX_LEAD cycles before due = anchor + DUE_BASE - min(beats, 8), from the port.
  logic [DUE_BASE-2:0] port_due_line;
  logic                port_anchor;
  assign port_anchor = s_ord_tvalid && s_ord_tready && port_count < ORDER_BEATS &&
      (s_ord_tlast || port_count == ORDER_BEATS - 1);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_due_line <= '0;
    end else begin
      port_due_line <= (port_due_line >> 1) |
          (port_anchor ? ({{(DUE_BASE - 2) {1'b0}}, 1'b1} << (DUE_BASE - 2 - port_count)) : '0);
    end
  end
  a_due_pulse :
  assert property (rx_due == port_due_line[TX_LEAD]);

  int pushes_minus_dues;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushes_minus_dues <= 0;
    end else begin
      pushes_minus_dues <= pushes_minus_dues + int'(msg_end) - int'(rx_due);
    end
  end
  a_due_per_message :
  assert property (pushes_minus_dues >= 0);

endmodule

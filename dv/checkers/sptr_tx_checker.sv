// Assertions bound into sptr_tx.
module sptr_tx_checker #(
    parameter LQ_DEPTH = 4,
    parameter GATE_X   = 0
) (
    input logic clk,
    input logic rst_n,

    input logic         m_pass_tvalid,
    input logic         m_pass_tready,
    input logic [ 63:0] m_pass_tdata,
    input logic [  7:0] m_pass_tkeep,
    input logic         m_pass_tlast,
    input logic         m_rej_tvalid,
    input logic         m_rej_tready,
    input logic [255:0] m_rej_tdata,
    input logic [ 31:0] m_rej_tkeep,
    input logic         m_rej_tlast,

    input logic       rx_desc_valid,
    input logic       rx_desc_job,
    input logic       tx_desc_pop,
    input logic       rx_due,
    input logic       tx_ring_release,
    input logic [3:0] tx_ring_release_beats,
    input logic       chk_dec_valid,
    input logic       tx_cnt_valid,
    input logic [4:0] tx_cnt_code,

    input logic [3:0] dec_count,
    input logic       dec_pop,
    input logic [2:0] lq_count,
    input logic [2:0] rq_count,
    input logic       rq_push,
    input logic       rq_pop,
    input logic [1:0] buf_count,
    input logic       buf_push,
    input logic       buf_pop,
    input logic [7:0] due_count,
    input logic       due_ready,
    input logic       launch,
    input logic       launch_pass,
    input logic       launch_rej,
    input logic       src_first,
    input logic       final_accept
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

  // PASS STREAM
  a_pass_valid_held :
  assert property (m_pass_tvalid && !m_pass_tready |=> m_pass_tvalid);
  logic [BEAT_W:0] pass_payload;
  assign pass_payload = {m_pass_tdata, m_pass_tlast};
  a_pass_payload_stable :
  assert property (m_pass_tvalid && !m_pass_tready |=> $stable(pass_payload));
  a_pass_keep :
  assert property (m_pass_tkeep == {KEEP_W{1'b1}});
  a_pass_no_gap :
  assert property (m_pass_tvalid && m_pass_tready && !m_pass_tlast |=> m_pass_tvalid);

  int pass_beat;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_beat <= 0;
    end else if (m_pass_tvalid && m_pass_tready) begin
      pass_beat <= m_pass_tlast ? 0 : pass_beat + 1;
    end
  end
  a_pass_eight_beats :
  assert property (m_pass_tvalid |-> m_pass_tlast == (pass_beat == ORDER_BEATS - 1));

  // PASS CRC
  // Only messages with a good CRC pass, and a stamped handle comes with a patched CRC, so
  // every passed order must carry the CRC-32 of its bytes 0 to 59.
  function automatic logic [31:0] crc32_of(input logic [8*60-1:0] bytes);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 60; i++) begin
      for (int b = 0; b < 8; b++) begin
        crc = (crc[0] ^ bytes[8*i+b]) ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  logic [BEAT_W*ORDER_BEATS-1:0] pass_message;
  logic [BEAT_W*ORDER_BEATS-1:0] pass_whole;
  always_ff @(posedge clk) begin
    if (m_pass_tvalid && m_pass_tready) begin
      pass_message[BEAT_W*pass_beat+:BEAT_W] <= m_pass_tdata;
    end
  end
  always_comb begin
    pass_whole = pass_message;
    pass_whole[BEAT_W*(ORDER_BEATS-1)+:BEAT_W] = m_pass_tdata;
  end
  a_pass_crc :
  assert property (m_pass_tvalid && m_pass_tready && m_pass_tlast |->
      pass_whole[8*60+:32] == crc32_of(
      pass_whole[8*60-1:0]
  ))
  else
    $error(
        "passed order leaves with CRC %h, its bytes give %h",
        pass_whole[8*60+:32],
        crc32_of(
            pass_whole[8*60-1:0]
        )
    );

  // In Gate-X the stamped handle field has bits 15:14 clear.
  a_pass_handle_field :
  assert property (GATE_X != 0 && m_pass_tvalid && pass_beat == HANDLE_BEAT |->
      m_pass_tdata[B5_HANDLE_LSB+HANDLE_W+:HANDLE_FIELD_W-HANDLE_W] == '0);

  // REJECT STREAM
  a_rej_valid_held :
  assert property (m_rej_tvalid && !m_rej_tready |=> m_rej_tvalid);
  a_rej_payload_stable :
  assert property (m_rej_tvalid && !m_rej_tready |=> $stable(m_rej_tdata));
  a_rej_keep :
  assert property (m_rej_tkeep == {REC_KEEP_W{1'b1}} && m_rej_tlast);

  // ORDER OF RECORDS
  // One record is offered at a time, and the next only after the last one was accepted.
  a_one_port :
  assert property (!(m_pass_tvalid && m_rej_tvalid));
  logic pass_clear;
  logic rej_clear;
  assign pass_clear = (pass_beat == 0 && !m_pass_tvalid) ||
      (m_pass_tvalid && m_pass_tready && m_pass_tlast);
  assign rej_clear = !m_rej_tvalid || m_rej_tready;
  a_rej_after_pass :
  assert property ($rose(m_rej_tvalid) |-> $past(pass_clear));
  a_pass_after_rej :
  assert property ($rose(m_pass_tvalid) && pass_beat == 0 |-> $past(rej_clear));
  a_launch_due :
  assert property (launch |-> due_ready);
  a_launch_pass_first :
  assert property (launch_pass |-> src_first);
  a_launch_one :
  assert property (!(launch_pass && launch_rej));

  // DECISION FIFO
  a_dec_no_overflow :
  assert property (chk_dec_valid |-> dec_count < DEC_DEPTH || dec_pop);
  a_dec_no_underflow :
  assert property (dec_pop |-> dec_count != 0);

  // A popped descriptor waits in the head register until its join, so at most one popped
  // job is still without its decision.
  int jobs_popped;
  int decisions_taken;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_popped     <= 0;
      decisions_taken <= 0;
    end else begin
      jobs_popped     <= jobs_popped + int'(tx_desc_pop && rx_desc_job);
      decisions_taken <= decisions_taken + int'(dec_pop);
    end
  end
  a_dec_per_job :
  assert property (jobs_popped - decisions_taken inside {0, 1});

  // QUEUES
  a_pop_valid :
  assert property (tx_desc_pop |-> rx_desc_valid);
  a_lq_no_overflow :
  assert property (lq_count <= LQ_DEPTH);
  a_rq_no_overflow :
  assert property (rq_push |-> rq_count < LQ_DEPTH || rq_pop);
  a_rq_no_underflow :
  assert property (rq_pop |-> rq_count != 0);
  a_buf_no_overflow :
  assert property (buf_push |-> buf_count < 2 || buf_pop);
  a_buf_no_underflow :
  assert property (buf_pop |-> buf_count != 0);
  a_due_no_underflow :
  assert property (launch |-> due_count != 0);
  a_due_no_overflow :
  assert property (due_count < 8'd255);

  // NOT BEFORE DUE
  // A launch is one cycle before the offer, so its due pulse is at least TX_LEAD - 1 old.
  int dues_seen;
  int launches_done;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dues_seen     <= 0;
      launches_done <= 0;
    end else begin
      dues_seen     <= dues_seen + int'(rx_due);
      launches_done <= launches_done + int'(launch);
    end
  end
  a_launch_not_early :
  assert property (launch |-> launches_done < $past(dues_seen, TX_LEAD - 2));

  // ONE RECORD PER DESCRIPTOR
  int popped_minus_done;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_minus_done <= 0;
    end else begin
      popped_minus_done <= popped_minus_done + int'(tx_desc_pop) - int'(final_accept);
    end
  end
  // Open records sit in the head register, the launch queue or the output register.
  a_record_per_descriptor :
  assert property (popped_minus_done >= 0 && popped_minus_done <= LQ_DEPTH + 2);

  // Records leave in message order, so a reject carries the count of records before it.
  int unsigned records_done;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_done <= 0;
    end else begin
      records_done <= records_done + int'(final_accept);
    end
  end
  a_rej_in_order :
  assert property (m_rej_tvalid |-> m_rej_tdata[REC_INGR_LSB+:INGRESS_W] == records_done[15:0]);

  // With both output ports ready since reset, a record is offered exactly in its due cycle.
  logic ports_always_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_always_ready <= 1'b1;
    end else if (!m_pass_tready || !m_rej_tready) begin
      ports_always_ready <= 1'b0;
    end
  end
  // The due pulses are kept in a line of our own, cleared by reset, because $past would
  // reach back before the reset and see the start state.
  logic [TX_LEAD-1:0] due_history;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_history <= '0;
    end else begin
      due_history <= {due_history[TX_LEAD-2:0], rx_due};
    end
  end
  a_offer_at_due :
  assert property (ports_always_ready |->
      (m_rej_tvalid || (m_pass_tvalid && pass_beat == 0)) == due_history[TX_LEAD-1]);

  // COMPLETION
  a_release_at_accept :
  assert property (tx_ring_release == final_accept);
  a_count_after_release :
  assert property (tx_cnt_valid == $past(tx_ring_release));
  a_pass_release_beats :
  assert property (tx_ring_release && m_pass_tvalid |-> tx_ring_release_beats == ORDER_BEATS);
  a_count_code :
  assert property (tx_cnt_valid |-> (tx_cnt_code == RSN_PASS) == $past(m_pass_tvalid));
  a_count_reason :
  assert property (tx_cnt_valid && $past(
      m_rej_tvalid
  ) |-> tx_cnt_code == $past(
      m_rej_tdata[REC_REASON_LSB+:5]
  ));
  a_rej_release_beats :
  assert property (tx_ring_release && m_rej_tvalid |->
      tx_ring_release_beats == m_rej_tdata[REC_BEATS_LSB+:4]);

endmodule

// Assertions bound into sptr_oe_txfrm_pay.
module sptr_oe_txfrm_pay_checker (
    input logic clk,
    input logic rst_n,

    input logic       sbuf_wr_phase,
    input logic       frm_sbuf_re,
    input logic       sbuf_rd_valid,
    input logic       issue,
    input logic       arrive,
    input logic       read2_q,
    input logic       queue_pop,
    input logic       pay_pop,
    input logic       pay_valid,
    input logic [2:0] queue_count_q,
    input logic [1:0] slot_ready,
    input logic [1:0] slot_new,
    input logic [1:0] pending_q,
    input logic       fetch_slot_q,
    input logic       read1_q,
    input logic       pay_flush
);

  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // SEND BUFFER READS
  a_read_phase :
  assert property (frm_sbuf_re |-> !sbuf_wr_phase);
  a_read_returns :
  assert property (issue |-> ##2 sbuf_rd_valid);
  a_data_is_ours :
  assert property (sbuf_rd_valid |-> read2_q);
  a_read_ready_slot :
  assert property (issue |-> slot_ready[fetch_slot_q] && pending_q[fetch_slot_q]);

  // WORD QUEUE
  a_queue_no_overflow :
  assert property (arrive |-> queue_count_q < 3'd4 || queue_pop);
  a_queue_no_underflow :
  assert property (pay_pop |-> pay_valid);
  a_queue_count :
  assert property (queue_count_q <= 3'd4);

  // FETCH ORDER
  a_new_slot_idle :
  assert property (slot_new != 2'b00 |-> (pending_q & slot_new) == 2'b00);

  // FLUSH
  // The queue is flushed for a withdrawn frame once nothing of it is fetched or in flight and
  // nothing else is queued behind it.
  a_flush_quiet :
  assert property (pay_flush |-> pending_q == 2'b00 && !read1_q && !read2_q && !pay_pop &&
      slot_new == 2'b00);

endmodule

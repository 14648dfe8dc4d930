// Assertions bound into sptr_oe_rxdel.
module sptr_oe_rxdel_checker #(
    parameter RBUF_AW = 10
) (
    input logic clk,
    input logic rst_n,

    input logic               dlv_valid,
    input logic [        3:0] dlv_sess,
    input logic [       10:0] dlv_len,
    input logic [RBUF_AW-1:0] dlv_end,

    input logic               rbuf_wr_phase,
    input logic               rbuf_rd_en,
    input logic [RBUF_AW-1:0] rbuf_head,

    input logic        m_rx_tvalid,
    input logic        m_rx_tready,
    input logic [63:0] m_rx_tdata,
    input logic [ 7:0] m_rx_tkeep,
    input logic        m_rx_tlast,
    input logic [ 3:0] m_rx_tdest,
    input logic        m_rx_tuser,

    input logic               rxdel_par_valid,

    input logic [RBUF_AW-2:0] cmd_stored,
    input logic               cmd_take,
    input logic               head_valid,
    input logic [        2:0] pq_count,
    input logic               pq_push,
    input logic               pq_pop,
    input logic [        2:0] wf_count,
    input logic               wf_push,
    input logic [        1:0] wf_pops
);

  localparam int CMD_DEPTH = 1 << (RBUF_AW - 2);
  localparam int QUEUE_DEPTH = 4;

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // OUTPUT STREAM
  a_out_valid_held :
  assert property (m_rx_tvalid && !m_rx_tready |=> m_rx_tvalid);
  logic [76:0] out_payload;
  assign out_payload = {m_rx_tdata, m_rx_tkeep, m_rx_tlast, m_rx_tdest};
  a_out_payload_stable :
  assert property (m_rx_tvalid && !m_rx_tready |=> $stable(out_payload));
  a_out_keep_full :
  assert property (m_rx_tvalid && !m_rx_tlast |-> m_rx_tkeep == 8'hFF);
  a_out_user_on_last :
  assert property (m_rx_tvalid && m_rx_tuser |-> m_rx_tlast);
  a_out_user_stable :
  assert property (m_rx_tvalid && !m_rx_tready |=> $stable(m_rx_tuser));
  a_out_keep_last :
  assert property (m_rx_tvalid && m_rx_tlast |->
      m_rx_tkeep != 8'h00 && ((m_rx_tkeep + 8'd1) & m_rx_tkeep) == 8'h00);

  // RECEIVE BUFFER
  a_rd_phase :
  assert property (rbuf_rd_en |-> !rbuf_wr_phase);

  // COMMAND FIFO AND QUEUES
  a_cmd_no_overflow :
  assert property (dlv_valid |-> int'(cmd_stored) < CMD_DEPTH);
  a_cmd_take :
  assert property (cmd_take |-> head_valid);
  a_pq_no_overflow :
  assert property (pq_push |-> int'(pq_count) < QUEUE_DEPTH);
  a_pq_no_underflow :
  assert property (pq_pop |-> pq_count != 3'd0);
  a_wf_range :
  assert property (int'(wf_count) <= QUEUE_DEPTH);
  a_wf_no_overflow :
  assert property (wf_push |-> int'(wf_count) - int'(wf_pops) < QUEUE_DEPTH);
  a_wf_no_underflow :
  assert property (int'(wf_pops) <= int'(wf_count));

  // PACKETS AGAINST COMMANDS
  // Every command with bytes becomes one packet with its length and session, in order, and
  // the ring head moves only to command ends, in order.
  typedef struct {
    int len;
    logic [3:0] sess;
  } pkt_t;
  pkt_t pkt_q[$];
  logic [RBUF_AW-1:0] end_q[$];
  int out_bytes;
  int out_count;
  bit par_seen;  // a parity report since the last packet's last beat left

  assign out_count = $countones(m_rx_tkeep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_q.delete();
      end_q.delete();
      out_bytes <= 0;
      par_seen  <= 1'b0;
    end else begin
      if (rxdel_par_valid) par_seen <= 1'b1;
      if (dlv_valid) begin
        end_q.push_back(dlv_end);
        if (dlv_len != 11'd0) begin
          pkt_q.push_back('{int'(dlv_len), dlv_sess});
        end
      end
      if (rbuf_head != $past(rbuf_head)) begin
        while (end_q.size() != 0 && end_q[0] != rbuf_head) void'(end_q.pop_front());
        a_head_at_end :
        assert (end_q.size() != 0)
        else $error("receive buffer head moved to %0d, no command ends there", rbuf_head);
        if (end_q.size() != 0) void'(end_q.pop_front());
      end
      if (m_rx_tvalid && m_rx_tready) begin
        if (m_rx_tlast) begin
          a_user_reported :
          assert (!m_rx_tuser || par_seen || rxdel_par_valid)
          else $error("m_rx packet flagged with no parity report");
          par_seen <= 1'b0;
          a_packet_expected :
          assert (pkt_q.size() != 0)
          else $error("m_rx packet without a command");
          if (pkt_q.size() != 0) begin
            a_packet_length :
            assert (out_bytes + out_count == pkt_q[0].len && m_rx_tdest == pkt_q[0].sess)
            else
              $error(
                  "m_rx packet of %0d bytes to %0d, command %0d bytes to %0d",
                  out_bytes + out_count,
                  m_rx_tdest,
                  pkt_q[0].len,
                  pkt_q[0].sess
              );
            void'(pkt_q.pop_front());
          end
          out_bytes <= 0;
        end else begin
          out_bytes <= out_bytes + out_count;
        end
      end
    end
  end

endmodule

// Assertions bound into sptr_oe_hostrx.
module sptr_oe_hostrx_checker #(
    parameter HOST_AW = 8
) (
    input logic clk,
    input logic rst_n,

    input logic rx_host_end,
    input logic rx_host_commit,

    input logic        m_host_tvalid,
    input logic        m_host_tready,
    input logic [63:0] m_host_tdata,
    input logic [ 7:0] m_host_tkeep,
    input logic        m_host_tlast,
    input logic        m_host_tuser,

    input logic hrx_cnt_frame,
    input logic hrx_cnt_full,
    input logic hrx_perr_valid,
    input logic hrx_ev_valid,

    input logic             in_valid,
    input logic             in_last,
    input logic [     63:0] in_data,
    input logic [      7:0] in_keep,
    input logic             frame_keep,
    input logic             full_now,
    input logic             word_write,
    input logic [HOST_AW:0] tail,
    input logic [HOST_AW:0] head,
    input logic [HOST_AW:0] rd_ptr,
    input logic [      2:0] q_count,
    input logic             q_push,
    input logic             q_pop,
    input logic             len_drop,
    input logic [      1:0] ev_owed
);

  localparam int CAPACITY = 1 << HOST_AW;
  localparam int Q_DEPTH = 4;

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // FATE ALIGNMENT
  // The parser's verdict meets the delayed last beat of its frame.
  a_end_on_last :
  assert property (rx_host_end |-> in_valid && in_last);
  a_last_has_end :
  assert property (in_valid && in_last |-> rx_host_end);
  a_keep_only_committed :
  assert property (frame_keep |-> rx_host_end && rx_host_commit && !full_now);
  a_full_count :
  assert property (rx_host_end && rx_host_commit && full_now |=> hrx_cnt_full);

  // POINTERS AND QUEUE
  a_used_bound :
  assert property (int'((HOST_AW + 1)'(tail - head)) <= CAPACITY);
  a_write_in_room :
  assert property (word_write |-> int'((HOST_AW + 1)'(tail - head)) < CAPACITY);
  a_read_behind_tail :
  assert property ((HOST_AW + 1)'(rd_ptr - head) <= (HOST_AW + 1)'(tail - head));
  a_q_bound :
  assert property (int'(q_count) <= Q_DEPTH);
  a_q_no_overflow :
  assert property (q_push |-> int'(q_count) - int'(q_pop) < Q_DEPTH);
  a_q_no_underflow :
  assert property (q_pop |-> q_count != 3'd0);

  // OUTPUT STREAM
  a_out_valid_held :
  assert property (m_host_tvalid && !m_host_tready |=> m_host_tvalid);
  logic [73:0] out_payload;
  assign out_payload = {m_host_tdata, m_host_tkeep, m_host_tlast, m_host_tuser};
  a_out_payload_stable :
  assert property (m_host_tvalid && !m_host_tready |=> $stable(out_payload));
  a_out_keep_full :
  assert property (m_host_tvalid && !m_host_tlast |-> m_host_tkeep == 8'hFF);
  a_out_keep_last :
  assert property (m_host_tvalid && m_host_tlast |->
      m_host_tkeep != 8'h00 && ((m_host_tkeep + 8'd1) & m_host_tkeep) == 8'h00);
  a_user_on_last :
  assert property (m_host_tvalid && m_host_tuser |-> m_host_tlast);
  a_frame_count :
  assert property (hrx_cnt_frame == $past(m_host_tvalid && m_host_tready && m_host_tlast));
  // A flagged frame raises its event in the next cycle; a dropped run's event may wait behind it.
  a_event :
  assert property (m_host_tvalid && m_host_tready && m_host_tlast && m_host_tuser |=> hrx_ev_valid);
  a_event_cause :
  assert property (hrx_ev_valid |-> $past(
      m_host_tvalid && m_host_tready && m_host_tlast && m_host_tuser
  ) || $past(
      len_drop
  ) || $past(
      ev_owed != 2'd0
  ));
  a_drop_reported :
  assert property (len_drop |=> hrx_perr_valid);

  // FRAMES IN ORDER
  // Every kept frame leaves whole and in order, byte for byte, and nothing else leaves. A
  // frame flagged by m_host_tuser is compared too, unless a parity error was reported.
  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
  } beat_t;
  beat_t frame_q[$];
  beat_t kept_q[$];
  bit perr_seen;

  function automatic logic [63:0] masked(logic [63:0] data, logic [7:0] keep);
    for (int lane = 0; lane < 8; lane++) if (!keep[lane]) data[8*lane+:8] = 8'h00;
    return data;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q.delete();
      kept_q.delete();
      perr_seen <= 1'b0;
    end else begin
      if (hrx_perr_valid) perr_seen <= 1'b1;
      if (in_valid) begin
        frame_q.push_back('{in_data, in_keep, in_last});
        if (in_last) begin
          if (frame_keep) begin
            foreach (frame_q[i]) kept_q.push_back(frame_q[i]);
          end
          frame_q.delete();
        end
      end
      if (m_host_tvalid && m_host_tready) begin
        a_beat_expected :
        assert (kept_q.size() != 0)
        else $error("m_host beat with no kept frame");
        if (kept_q.size() != 0) begin
          a_beat_match :
          assert (perr_seen || (m_host_tlast == kept_q[0].last && m_host_tkeep == kept_q[0].keep &&
                  masked(
              m_host_tdata, m_host_tkeep
          ) == masked(
              kept_q[0].data, kept_q[0].keep
          )))
          else
            $error(
                "m_host beat %h keep %b last %b, kept frame beat %h keep %b last %b",
                m_host_tdata,
                m_host_tkeep,
                m_host_tlast,
                kept_q[0].data,
                kept_q[0].keep,
                kept_q[0].last
            );
          void'(kept_q.pop_front());
        end
      end
    end
  end

endmodule

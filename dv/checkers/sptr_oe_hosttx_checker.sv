// Assertions bound into sptr_oe_hosttx.
module sptr_oe_hosttx_checker #(
    parameter HOST_AW = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        s_host_tvalid,
    input logic        s_host_tready,
    input logic [63:0] s_host_tdata,
    input logic [ 7:0] s_host_tkeep,
    input logic        s_host_tlast,

    input logic        host_valid,
    input logic [10:0] host_bytes,
    input logic        sched_go,
    input logic [ 1:0] sched_cls,

    input logic        htx_valid,
    input logic [63:0] htx_data,
    input logic [ 7:0] htx_keep,
    input logic        htx_last,
    input logic        htx_perr,
    input logic        htx_ready,

    input logic htx_cnt_drop,
    input logic htx_perr_valid,

    input logic             up,
    input logic [HOST_AW:0] tail,
    input logic [HOST_AW:0] head,
    input logic [HOST_AW:0] rd_ptr,
    input logic [      1:0] launched,
    input logic [      2:0] lead,
    input logic [      2:0] l_count,
    input logic             l_push,
    input logic             l_pop,
    input logic [      2:0] q_count,
    input logic             q_push,
    input logic             q_pop
);

  `include "sptr_oe_defs.vh"

  localparam int CAPACITY = 1 << HOST_AW;
  localparam int Q_DEPTH = 4;
  localparam int FRAME_MAX = 1514;

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic go_host;
  assign go_host = sched_go && sched_cls == OE_CLS_HOST;

  // RESET
  a_not_ready_first_cycle :
  assert property (!up |-> !s_host_tready);
  a_no_stream_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rst_n |-> !htx_valid && !host_valid);

  // INPUT STREAM
  a_in_keep_full :
  assert property (s_host_tvalid && !s_host_tlast |-> s_host_tkeep == 8'hFF);
  a_in_keep_last :
  assert property (s_host_tvalid && s_host_tlast |->
      s_host_tkeep != 8'h00 && ((s_host_tkeep + 8'd1) & s_host_tkeep) == 8'h00);

  // OFFER TO THE SCHEDULER
  a_go_offered :
  assert property (go_host |-> host_valid);
  a_drop_after_go :
  assert property (go_host |=> !host_valid);
  a_bytes_steady :
  assert property (host_valid && !go_host |=> host_valid && $stable(host_bytes));
  a_bytes_range :
  assert property (host_valid |-> host_bytes != 11'd0 && int'(host_bytes) <= FRAME_MAX);
  a_launched_bound :
  assert property (launched <= 2'd2);
  // The reader is at most one frame ahead of the launches, and at most two behind.
  a_lead_range :
  assert property (lead == 3'd1 || lead == 3'd0 || lead == 3'b111 || lead == 3'b110);
  a_l_bound :
  assert property (int'(l_count) <= 4);
  a_l_no_overflow :
  assert property (l_push |-> int'(l_count) - int'(l_pop) < 4);
  a_l_no_underflow :
  assert property (l_pop |-> l_count != 3'd0);

  // STREAM TO THE FRAMER
  // Once a launched frame's first beat is valid, a beat is valid every cycle to its last.
  a_stream_held :
  assert property (htx_valid && !htx_ready |=> htx_valid);
  logic [73:0] stream_payload;
  assign stream_payload = {htx_data, htx_keep, htx_last, htx_perr};
  a_stream_stable :
  assert property (htx_valid && !htx_ready |=> $stable(stream_payload));
  a_stream_unbroken :
  assert property (htx_valid && htx_ready && !htx_last |=> htx_valid);
  a_stream_launched :
  assert property (htx_valid |-> launched != 2'd0);
  a_stream_keep :
  assert property (htx_valid && !htx_last |-> htx_keep == 8'hFF);

  // POINTERS AND QUEUE
  a_used_bound :
  assert property (int'((HOST_AW + 1)'(tail - head)) <= CAPACITY);
  a_read_behind_tail :
  assert property ((HOST_AW + 1)'(rd_ptr - head) <= (HOST_AW + 1)'(tail - head));
  a_q_bound :
  assert property (int'(q_count) <= Q_DEPTH);
  a_q_no_overflow :
  assert property (q_push |-> int'(q_count) - int'(q_pop) < Q_DEPTH);
  a_q_no_underflow :
  assert property (q_pop |-> q_count != 3'd0);

  // FRAMES IN ORDER
  // Every frame of 1 to 1,514 bytes is offered with its length and streams byte for byte in
  // order; a longer one is counted as dropped. Without a parity report the stream carries no
  // parity flag.
  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
  } beat_t;
  beat_t frame_q[$];
  beat_t whole_q[$];
  int bytes_q[$];
  int frame_bytes;
  bit perr_seen;
  bit drop_due;

  a_long_dropped :
  assert property (htx_cnt_drop == drop_due);

  function automatic logic [63:0] masked(logic [63:0] data, logic [7:0] keep);
    for (int lane = 0; lane < 8; lane++) if (!keep[lane]) data[8*lane+:8] = 8'h00;
    return data;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q.delete();
      whole_q.delete();
      bytes_q.delete();
      frame_bytes <= 0;
      perr_seen   <= 1'b0;
      drop_due    <= 1'b0;
    end else begin
      drop_due <= 1'b0;
      if (htx_perr_valid) perr_seen <= 1'b1;
      if (s_host_tvalid && s_host_tready) begin
        frame_q.push_back('{s_host_tdata, s_host_tkeep, s_host_tlast});
        if (s_host_tlast) begin
          int total;
          total = frame_bytes + $countones(s_host_tkeep);
          if (total > FRAME_MAX) begin
            drop_due <= 1'b1;
          end else begin
            foreach (frame_q[i]) whole_q.push_back(frame_q[i]);
            bytes_q.push_back(total);
          end
          frame_q.delete();
          frame_bytes <= 0;
        end else begin
          frame_bytes <= frame_bytes + 8;
        end
      end
      if (go_host) begin
        a_go_expected :
        assert (bytes_q.size() != 0)
        else $error("host frame launched with none whole");
        if (bytes_q.size() != 0) begin
          a_go_bytes :
          assert (perr_seen || int'(host_bytes) == bytes_q[0])
          else $error("host frame offered with %0d bytes, %0d taken", host_bytes, bytes_q[0]);
          void'(bytes_q.pop_front());
        end
      end
      if (htx_valid && htx_ready) begin
        a_perr_reported :
        assert (!htx_perr || perr_seen)
        else $error("host beat flagged with no parity report");
        a_beat_expected :
        assert (whole_q.size() != 0)
        else $error("host beat streamed with no frame taken");
        if (whole_q.size() != 0) begin
          a_beat_match :
          assert (perr_seen || (htx_last == whole_q[0].last && htx_keep == whole_q[0].keep &&
                  masked(
              htx_data, htx_keep
          ) == masked(
              whole_q[0].data, whole_q[0].keep
          )))
          else
            $error(
                "host beat %h keep %b last %b, taken %h keep %b last %b",
                htx_data,
                htx_keep,
                htx_last,
                whole_q[0].data,
                whole_q[0].keep,
                whole_q[0].last
            );
          void'(whole_q.pop_front());
        end
      end
    end
  end

endmodule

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
    input logic        host_due,
    input logic        host_due_wait,
    input logic        sched_go,
    input logic [ 1:0] sched_cls,
    input logic        frm_queued,
    input logic [ 1:0] frm_queued_cls,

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
    input logic             q_pop,
    input logic             len_drop,
    input logic             offer_next_valid,
    input logic             ret_bad,
    input logic [HOST_AW:0] waiting,
    input logic [HOST_AW:0] seen_before     [8]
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
  // order; a longer one is counted as dropped. A length word that cannot be followed drops
  // every frame not yet offered whose last beat was taken two cycles or more before, and the
  // frames after them are offered and stream as usual. Once a word has failed parity the
  // stream is no longer compared.
  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    int          id;
  } beat_t;
  typedef struct {
    int     bytes;
    int     id;
    longint taken;
  } frame_t;
  beat_t  frame_q        [$];
  beat_t  whole_q        [$];
  frame_t offer_q        [$];  // whole frames without a go, oldest first
  int     frame_bytes;
  int     next_id;
  longint cycle;
  bit     word_perr_seen;
  bit     perr_seen;
  bit     drop_due;

  a_long_dropped :
  assert property (htx_cnt_drop == drop_due);

  function automatic logic [63:0] masked(logic [63:0] data, logic [7:0] keep);
    for (int lane = 0; lane < 8; lane++) if (!keep[lane]) data[8*lane+:8] = 8'h00;
    return data;
  endfunction

  // Offered frames survive a drop, and the frame whose length failed is the one behind them.
  int kept;
  assign kept = int'(host_valid && !go_host) + int'(offer_next_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q.delete();
      whole_q.delete();
      offer_q.delete();
      frame_bytes    <= 0;
      next_id        <= 0;
      cycle          <= 0;
      word_perr_seen <= 1'b0;
      perr_seen      <= 1'b0;
      drop_due       <= 1'b0;
    end else begin
      cycle    <= cycle + 1;
      drop_due <= 1'b0;
      if (htx_perr_valid) perr_seen <= 1'b1;
      if (ret_bad) word_perr_seen <= 1'b1;
      if (go_host) begin
        a_go_expected :
        assert (offer_q.size() != 0)
        else $error("host frame launched with none whole");
        if (offer_q.size() != 0) begin
          a_go_bytes :
          assert (int'(host_bytes) == offer_q[0].bytes)
          else $error("host frame offered with %0d bytes, %0d taken", host_bytes, offer_q[0].bytes);
          void'(offer_q.pop_front());
        end
      end
      if (len_drop) begin
        int dropped[$];
        dropped.delete();
        for (int i = kept; i < offer_q.size(); i++)
        if (offer_q[i].taken <= cycle - 2) dropped.push_back(offer_q[i].id);
        a_drop_takes_one :
        assert (dropped.size() != 0)
        else
          $error(
              "length drop with %0d of %0d frames offered and none to drop", kept, offer_q.size()
          );
        whole_q = whole_q.find(beat) with (!(beat.id inside {dropped}));
        offer_q = offer_q.find(frame) with (!(frame.id inside {dropped}));
      end
      if (s_host_tvalid && s_host_tready) begin
        frame_q.push_back('{s_host_tdata, s_host_tkeep, s_host_tlast, next_id});
        if (s_host_tlast) begin
          int total;
          total = frame_bytes + $countones(s_host_tkeep);
          if (total > FRAME_MAX) begin
            drop_due <= 1'b1;
          end else begin
            foreach (frame_q[i]) whole_q.push_back(frame_q[i]);
            offer_q.push_back('{total, next_id, cycle});
            next_id <= next_id + 1;
          end
          frame_q.delete();
          frame_bytes <= 0;
        end else begin
          frame_bytes <= frame_bytes + 8;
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
          assert (word_perr_seen || (htx_last == whole_q[0].last &&
              htx_keep == whole_q[0].keep && masked(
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

  // STARVATION COUNT PER FRAME
  // A frame waits from the cycle after its last beat is taken to its go, and counts every go
  // of another class in that time. It starts at one when such a frame was handed over and had
  // not offered its first beat as the wait began. The offered frame is due once its count
  // reaches 8, and the frame behind a HOST go is due but not yet offered only in the cycle
  // after the go. A dropped run takes the frames dropped above, which all began to wait
  // before the drop's cycle.
  localparam int GUARD = 8;
  int waits_q[$];
  bit start_q;
  bit higher_go;
  bit start_one;

  assign higher_go = sched_go && sched_cls != OE_CLS_HOST;
  assign start_one = frm_queued && frm_queued_cls != OE_CLS_HOST;

  bit head_due;
  always_comb head_due = waits_q.size() != 0 && waits_q[0] >= GUARD;

  a_due_offered :
  assert property (host_valid |-> host_due == head_due);
  a_due_wait :
  assert property (host_due_wait == (!host_valid && head_due));
  a_due_wait_after_go :
  assert property (host_due_wait |-> $past(go_host));

  // Entry k holds the frames still waiting that have seen more than k gos of other classes,
  // and the waiting count never runs short of the frames offered.
  int seen_expected[GUARD];
  always_comb begin
    for (int k = 0; k < GUARD; k++) begin
      seen_expected[k] = 0;
      foreach (waits_q[i]) if (waits_q[i] > k) seen_expected[k]++;
    end
  end

  // The two models drop the same frames: the one frame not yet waiting was taken last cycle.
  int offers_modelled;
  int waits_modelled;
  always_comb offers_modelled = offer_q.size();
  always_comb waits_modelled = waits_q.size();
  a_models_agree :
  assert property (offers_modelled == waits_modelled + int'(start_q));

  a_waiting_exact :
  assert property (int'(waiting) == waits_modelled);
  a_waiting_covers_offers :
  assert property (int'(waiting) >= int'(host_valid) + int'(offer_next_valid));
  a_waiting_on_go :
  assert property (go_host |-> waiting != '0);

  for (genvar k = 0; k < GUARD; k++) begin : g_seen
    a_seen_exact :
    assert property (int'(seen_before[k]) == seen_expected[k])
    else
      $error("host count entry %0d holds %0d, %0d expected", k, seen_before[k], seen_expected[k]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waits_q.delete();
      start_q <= 1'b0;
    end else begin
      start_q <= s_host_tvalid && s_host_tready && s_host_tlast && frame_bytes + $countones(
          s_host_tkeep
      ) <= FRAME_MAX;
      if (go_host) begin
        a_due_go_waiting :
        assert (waits_q.size() != 0)
        else $error("host go with no frame waiting");
        if (waits_q.size() != 0) void'(waits_q.pop_front());
      end
      if (len_drop) while (waits_q.size() > kept) void'(waits_q.pop_back());
      if (higher_go) foreach (waits_q[i]) waits_q[i] = waits_q[i] + 1;
      if (start_q) waits_q.push_back(int'(higher_go) + int'(start_one));
    end
  end

endmodule

// Formal harness of the frame path from the order port to the output ports.
module sptr_rxtx_formal (
    input logic        clk,
    input logic        s_ord_tvalid,
    input logic [63:0] s_ord_tdata,
    input logic [ 7:0] s_ord_tkeep,
    input logic        s_ord_tlast,
    input logic        m_pass_tready,
    input logic        m_rej_tready,
    input logic        core_ready,
    input logic        csr_seq_wr,
    input logic [31:0] csr_seq_wdata,
    input logic        chk_dec_pass,
    input logic [ 4:0] chk_dec_reason,
    input logic [63:0] chk_dec_principal,
    input logic [63:0] chk_dec_accrued
);

  `include "sptr_msg.vh"
  `include "sptr_stage.vh"

  localparam DUE_W = DUE_BASE - 1;  // longest anchor to due distance, 48 cycles
  localparam TAG_W = 5;

  // RESET
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // UNITS
  logic         s_ord_tready;
  logic [ 31:0] rx_seq_last;
  logic         rx_lkp_valid;
  logic [ 15:0] rx_lkp_acct;
  logic [ 15:0] rx_lkp_instr;
  logic         rx_job_announce;
  logic         rx_job_valid;
  logic [ 15:0] rx_job_acct;
  logic [ 15:0] rx_job_instr;
  logic         rx_job_side;
  logic [ 39:0] rx_job_qty;
  logic [ 31:0] rx_job_price;
  logic [ 31:0] rx_job_settle;
  logic         rx_desc_valid;
  logic [  5:0] rx_desc_ring;
  logic [  3:0] rx_desc_beats;
  logic [  1:0] rx_desc_verdict;
  logic         rx_desc_job;
  logic [ 15:0] rx_desc_ingress;
  logic [ 31:0] rx_desc_seq;
  logic [ 63:0] rx_desc_clid;
  logic         tx_desc_pop;
  logic         rx_due;
  logic         tx_ring_rd_en;
  logic [  5:0] tx_ring_rd_addr;
  logic [ 63:0] rx_ring_rd_data;
  logic         tx_ring_release;
  logic [  3:0] tx_ring_release_beats;
  logic         m_pass_tvalid;
  logic [ 63:0] m_pass_tdata;
  logic [  7:0] m_pass_tkeep;
  logic         m_pass_tlast;
  logic         m_rej_tvalid;
  logic [255:0] m_rej_tdata;
  logic [ 31:0] m_rej_tkeep;
  logic         m_rej_tlast;
  logic         chk_dec_valid;
  logic         tx_cnt_valid;
  logic [  4:0] tx_cnt_code;

  sptr_rx u_rx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_ord_tvalid         (s_ord_tvalid),
      .s_ord_tready         (s_ord_tready),
      .s_ord_tdata          (s_ord_tdata),
      .s_ord_tkeep          (s_ord_tkeep),
      .s_ord_tlast          (s_ord_tlast),
      .core_ready           (core_ready),
      .csr_seq_wr           (csr_seq_wr),
      .csr_seq_wdata        (csr_seq_wdata),
      .rx_seq_last          (rx_seq_last),
      .rx_lkp_valid         (rx_lkp_valid),
      .rx_lkp_acct          (rx_lkp_acct),
      .rx_lkp_instr         (rx_lkp_instr),
      .rx_job_announce      (rx_job_announce),
      .rx_job_valid         (rx_job_valid),
      .rx_job_acct          (rx_job_acct),
      .rx_job_instr         (rx_job_instr),
      .rx_job_side          (rx_job_side),
      .rx_job_qty           (rx_job_qty),
      .rx_job_price         (rx_job_price),
      .rx_job_settle        (rx_job_settle),
      .rx_desc_valid        (rx_desc_valid),
      .rx_desc_ring         (rx_desc_ring),
      .rx_desc_beats        (rx_desc_beats),
      .rx_desc_verdict      (rx_desc_verdict),
      .rx_desc_job          (rx_desc_job),
      .rx_desc_ingress      (rx_desc_ingress),
      .rx_desc_seq          (rx_desc_seq),
      .rx_desc_clid         (rx_desc_clid),
      .tx_desc_pop          (tx_desc_pop),
      .rx_due               (rx_due),
      .tx_ring_rd_en        (tx_ring_rd_en),
      .tx_ring_rd_addr      (tx_ring_rd_addr),
      .rx_ring_rd_data      (rx_ring_rd_data),
      .tx_ring_release      (tx_ring_release),
      .tx_ring_release_beats(tx_ring_release_beats)
  );

  sptr_tx u_tx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .m_pass_tvalid        (m_pass_tvalid),
      .m_pass_tready        (m_pass_tready),
      .m_pass_tdata         (m_pass_tdata),
      .m_pass_tkeep         (m_pass_tkeep),
      .m_pass_tlast         (m_pass_tlast),
      .m_rej_tvalid         (m_rej_tvalid),
      .m_rej_tready         (m_rej_tready),
      .m_rej_tdata          (m_rej_tdata),
      .m_rej_tkeep          (m_rej_tkeep),
      .m_rej_tlast          (m_rej_tlast),
      .rx_desc_valid        (rx_desc_valid),
      .rx_desc_ring         (rx_desc_ring),
      .rx_desc_beats        (rx_desc_beats),
      .rx_desc_verdict      (rx_desc_verdict),
      .rx_desc_job          (rx_desc_job),
      .rx_desc_ingress      (rx_desc_ingress),
      .rx_desc_seq          (rx_desc_seq),
      .rx_desc_clid         (rx_desc_clid),
      .tx_desc_pop          (tx_desc_pop),
      .rx_due               (rx_due),
      .tx_ring_rd_en        (tx_ring_rd_en),
      .tx_ring_rd_addr      (tx_ring_rd_addr),
      .rx_ring_rd_data      (rx_ring_rd_data),
      .tx_ring_release      (tx_ring_release),
      .tx_ring_release_beats(tx_ring_release_beats),
      .chk_dec_valid        (chk_dec_valid),
      .chk_dec_pass         (chk_dec_pass),
      .chk_dec_reason       (chk_dec_reason),
      .chk_dec_principal    (chk_dec_principal),
      .chk_dec_accrued      (chk_dec_accrued),
      .chk_dec_handle       (14'd0),
      .tx_cnt_valid         (tx_cnt_valid),
      .tx_cnt_code          (tx_cnt_code)
  );

  // DECISIONS
  // Every job is decided J_DEC_OUT cycles after its issue, in job order.
  logic [J_DEC_OUT:1] job_at;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_at <= '0;
    end else begin
      job_at <= {job_at[J_DEC_OUT-1:1], rx_job_valid};
    end
  end

  assign chk_dec_valid = job_at[J_DEC_OUT];

  // PORT VIEW
  logic       in_accept;
  logic       open_message;
  logic [3:0] in_beat;  // beats of the open message accepted so far, saturating at 8
  logic       in_anchor;
  logic [3:0] in_beats;  // stored beats of the message anchored now

  assign in_accept = s_ord_tvalid && s_ord_tready;
  assign in_anchor = in_accept && in_beat < 4'd8 && (s_ord_tlast || in_beat == 4'd7);
  assign in_beats  = in_beat + 4'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_message <= 1'b0;
      in_beat      <= 4'd0;
    end else if (in_accept) begin
      open_message <= !s_ord_tlast;
      in_beat      <= s_ord_tlast ? 4'd0 : (in_beat == 4'd8 ? in_beat : in_beat + 4'd1);
    end
  end

  // Message numbers, from the first beat of each message.
  logic [15:0] msg_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_number <= '0;
    end else if (in_accept && !open_message) begin
      msg_number <= msg_number + 16'd1;
    end
  end

  // The current message number of a beat at the port: the next one on a first beat.
  logic [15:0] beat_msg;
  assign beat_msg = open_message ? msg_number - 16'd1 : msg_number;

  // TAGS
  // Each stored beat carries its message number and beat number in its top byte (sequence
  // and price high bytes, reserved bytes, client ID and CRC), so the pass port can be
  // matched beat by beat.
  function automatic logic [7:0] tag_of(input logic [63:0] data);
    tag_of = data[63:56];
  endfunction

  // INPUT RULES
  logic        in_hold;
  logic [72:0] in_payload_q;

  always_ff @(posedge clk) begin
    in_hold      <= rst_n && s_ord_tvalid && !s_ord_tready;
    in_payload_q <= {s_ord_tdata, s_ord_tkeep, s_ord_tlast};
  end

  logic core_ready_q;
  always_ff @(posedge clk) core_ready_q <= rst_n && core_ready;

  always_comb begin
    if (rst_n) begin
      // stream rules of the sender
      if (in_hold) begin
        assume (s_ord_tvalid && {s_ord_tdata, s_ord_tkeep, s_ord_tlast} == in_payload_q);
      end
      // the sweeps end once
      assume (!core_ready_q || core_ready);
      if (s_ord_tvalid && in_beat < 4'd8) begin
        assume (tag_of(s_ord_tdata) == {beat_msg[TAG_W-1:0], in_beat[2:0]});
      end
`ifdef READY_PORTS
      assume (m_pass_tready && m_rej_tready);
`endif
    end
  end

  // OUTPUT VIEW
  logic [ 2:0] pass_beat;
  logic [15:0] records_done;  // records completely accepted
  logic        pass_wait;  // first pass beat offered and not taken last cycle
  logic        rej_wait;
  logic        offer_start;
  logic        record_done;

  assign record_done = (m_rej_tvalid && m_rej_tready) ||
      (m_pass_tvalid && m_pass_tready && m_pass_tlast);
  assign offer_start = (m_rej_tvalid && !rej_wait) ||
      (m_pass_tvalid && pass_beat == 3'd0 && !pass_wait);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_beat    <= '0;
      records_done <= '0;
      pass_wait    <= 1'b0;
      rej_wait     <= 1'b0;
    end else begin
      if (m_pass_tvalid && m_pass_tready) begin
        pass_beat <= pass_beat + 3'd1;
      end
      if (record_done) begin
        records_done <= records_done + 16'd1;
      end
      pass_wait <= m_pass_tvalid && !m_pass_tready && pass_beat == 3'd0;
      rej_wait  <= m_rej_tvalid && !m_rej_tready;
    end
  end

  // DUE LINE
  // An independent copy of the due rule: due = anchor + DUE_BASE - min(beats, 8).
  logic [DUE_W-1:0] due_line;
  logic [      7:0] in_flight;  // messages ended minus records completed
  logic             due_now;

  assign due_now = due_line[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_line   <= '0;
      in_flight  <= '0;
    end else begin
      due_line <= (due_line >> 1) |
          (in_anchor ? ({{(DUE_W - 1) {1'b0}}, 1'b1} << (DUE_BASE - 1 - in_beats)) : '0);
      in_flight <= in_flight + {7'd0, in_anchor} - {7'd0, record_done};
    end
  end

  // RULES THE OTHER HARNESSES ASSUME
  logic [3:0] since_job;  // cycles since the last job, saturating
  logic       lkp_q;
  logic       head_wait;
  logic [9:0] head_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_job <= 4'd15;
      lkp_q     <= 1'b0;
      head_wait <= 1'b0;
    end else begin
      since_job <= rx_job_valid ? 4'd1 : (since_job == 4'd15 ? since_job : since_job + 4'd1);
      lkp_q     <= rx_lkp_valid;
      head_wait <= rx_desc_valid && !tx_desc_pop;
    end
    head_q <= {rx_desc_ring, rx_desc_beats};
  end

  // Descriptors pushed so far.
  logic [15:0] pushes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushes <= '0;
    end else if (u_rx.push_valid) begin
      pushes <= pushes + 16'd1;
    end
  end

  // RING OCCUPANCY
  logic [7:0] ring_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_held <= '0;
    end else begin
      ring_held <= ring_held + {7'd0, u_rx.beat_stored} -
          (tx_ring_release ? {4'd0, tx_ring_release_beats} : 8'd0);
    end
  end

  // PROPERTIES
  // The rx group is proved for every depth, the others to the depth of the sby file.
  logic [7:0] desc_owed;  // descriptor credits taken by messages not yet at the head
  logic [7:0] ring_owed;  // ring beats reserved and not yet written
  logic [6:0] ring_credit_used;
  logic [DUE_W-TX_LEAD-1:0] rx_due_view;  // the rx due line and the pulse about to enter it

  assign desc_owed = {7'd0, u_rx.port_in_msg && u_rx.port_count < 4'd8} + {7'd0, u_rx.in_end_r} +
      {7'd0, u_rx.push_valid} + {1'b0, u_rx.desc_stored} + {7'd0, u_rx.head_valid};
  assign ring_owed = (u_rx.port_in_msg ? 8'd8 - {4'd0, u_rx.port_count} : 8'd0) +
      {7'd0, u_rx.beat_stored};
  assign ring_credit_used = 7'(RING_DEPTH) - u_rx.ring_free;
  assign rx_due_view = {1'b0, u_rx.due_line} | (u_rx.msg_end ?
      ({{(DUE_W - TX_LEAD - 1) {1'b0}}, 1'b1} << (DUE_W - TX_LEAD - u_rx.msg_beats)) : '0);

  always_comb begin
    if (rst_n) begin
`ifdef CHECK_RX
      // ready falls only between messages
      ap_ready_between : assert (!open_message || s_ord_tready);

      // descriptor queue within its size, and credits match the messages they cover
      ap_desc_room : assert (!u_rx.push_valid || u_rx.desc_stored < DESC_DEPTH || u_rx.desc_rd_en);
      ap_desc_size : assert (u_rx.desc_stored <= DESC_DEPTH);
      ap_desc_credit : assert (DESC_DEPTH - {1'b0, u_rx.desc_free} == desc_owed);
      ap_desc_pop : assert (!tx_desc_pop || rx_desc_valid);

      // ring credits match the beats reserved, written and released, in the credit width
      ap_ring_credit : assert (ring_credit_used == ring_owed[6:0] + ring_held[6:0]);

      // the due pulse to the output unit leads every message's due cycle by TX_LEAD
      ap_due_pulse : assert (rx_due == due_line[TX_LEAD]);
      ap_due_line : assert (due_line[DUE_W-1:TX_LEAD] == rx_due_view);
      ap_beat_count : assert (in_beat == u_rx.port_count && open_message == u_rx.port_in_msg);

      // one descriptor per message, pushed in message order
      ap_push_order : assert (!u_rx.push_valid ||
          u_rx.push_word[u_rx.DESC_INGR_LSB+:INGRESS_W] == pushes);

      // what the expo, table and tx harnesses assume of this unit
      ap_job_spacing : assert (!rx_job_valid || (since_job >= 4'd8 && core_ready));
      ap_lookup_spacing : assert (!rx_lkp_valid || (!lkp_q && core_ready));
      ap_desc_head_held : assert (!head_wait ||
          (rx_desc_valid && {rx_desc_ring, rx_desc_beats} == head_q));
`endif
`ifdef CHECK_FRAME
      // hold ring within its size
      ap_ring_size : assert (ring_held <= RING_DEPTH && u_rx.ring_free <= RING_DEPTH);

      // no record without a message
      ap_record_has_message : assert (!record_done || in_flight != 8'd0);

      // records leave in message order, each pass with its own beats
      ap_rej_order : assert (!m_rej_tvalid ||
          m_rej_tdata[REC_INGR_LSB+:TAG_W] == records_done[TAG_W-1:0]);
      ap_pass_order : assert (!m_pass_tvalid ||
          tag_of(m_pass_tdata) == {records_done[TAG_W-1:0], pass_beat});
`endif
      // reachability
      cp_pass_record : cover (m_pass_tvalid && m_pass_tready && m_pass_tlast);
      cp_reject_record : cover (m_rej_tvalid && m_rej_tready);
`ifdef READY_PORTS
      // with both ports ready, the first beat of every record is offered in its due cycle
      ap_offer_at_due : assert (offer_start == due_now);
`endif
    end
  end

endmodule

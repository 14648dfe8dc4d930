// Formal harness of the frame output unit with a free descriptor queue and decisions.
module sptr_tx_formal (
    input logic        clk,
    input logic        m_pass_tready,
    input logic        m_rej_tready,
    input logic        rx_desc_valid,
    input logic [ 5:0] rx_desc_ring,
    input logic [ 3:0] rx_desc_beats,
    input logic [ 1:0] rx_desc_verdict,
    input logic        rx_desc_job,
    input logic [15:0] rx_desc_ingress,
    input logic [31:0] rx_desc_seq,
    input logic [63:0] rx_desc_clid,
    input logic        rx_due,
    input logic [63:0] rx_ring_rd_data,
    input logic        chk_dec_valid,
    input logic        chk_dec_pass,
    input logic [ 4:0] chk_dec_reason,
    input logic [63:0] chk_dec_principal,
    input logic [63:0] chk_dec_accrued
);

  `include "sptr_msg.vh"
  `include "sptr_stage.vh"

  localparam LQ_DEPTH = 4;
  localparam TAG_W = 5;

  // RESET
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // UNIT
  logic         m_pass_tvalid;
  logic [ 63:0] m_pass_tdata;
  logic [  7:0] m_pass_tkeep;
  logic         m_pass_tlast;
  logic         m_rej_tvalid;
  logic [255:0] m_rej_tdata;
  logic [ 31:0] m_rej_tkeep;
  logic         m_rej_tlast;
  logic         tx_desc_pop;
  logic         tx_ring_rd_en;
  logic [  5:0] tx_ring_rd_addr;
  logic         tx_ring_release;
  logic [  3:0] tx_ring_release_beats;
  logic         tx_cnt_valid;
  logic [  4:0] tx_cnt_code;

  sptr_tx u_dut (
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

  // DESCRIPTOR ORDER
  logic [15:0] pops;  // descriptors popped so far

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pops <= '0;
    end else if (tx_desc_pop) begin
      pops <= pops + 16'd1;
    end
  end

  // INPUT RULES
  // The head descriptor stays until popped. A job descriptor has eight beats. Decisions never
  // outnumber the free decision entries, as every job is decided once.
  logic       head_wait;
  logic [9:0] head_q;

  always_ff @(posedge clk) begin
    head_wait <= rst_n && rx_desc_valid && !tx_desc_pop;
    head_q    <= {rx_desc_ring, rx_desc_beats};
  end

  always_comb begin
    if (rst_n) begin
      if (head_wait) begin
        assume (rx_desc_valid && {rx_desc_ring, rx_desc_beats} == head_q);
      end
      assume (!rx_desc_valid || (rx_desc_beats >= 4'd1 && rx_desc_beats <= 4'd8 &&
          (!rx_desc_job || rx_desc_beats == 4'd8)));
      assume (!chk_dec_valid || u_dut.dec_count < DEC_DEPTH || u_dut.dec_pop);
      // descriptors come numbered in message order
      assume (!rx_desc_valid || rx_desc_ingress[TAG_W-1:0] == pops[TAG_W-1:0]);
    end
  end

  // OUTPUT VIEW
  logic               pass_hold;
  logic [       64:0] pass_q;
  logic               rej_hold;
  logic [      255:0] rej_q;
  logic [        2:0] pass_beat;
  logic               pass_first_wait;
  logic               offer_start;
  logic               record_done;
  logic [        3:0] popped_open;  // descriptors popped whose record is not yet complete
  logic [TX_LEAD-1:0] due_delay;  // due pulses moved to the due cycle
  logic [        7:0] due_credit;  // due cycles passed minus records offered
  logic               launch_q;

  assign record_done = (m_rej_tvalid && m_rej_tready) ||
      (m_pass_tvalid && m_pass_tready && m_pass_tlast);
  assign offer_start = (m_rej_tvalid && !rej_hold) ||
      (m_pass_tvalid && pass_beat == 3'd0 && !pass_first_wait);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_hold       <= 1'b0;
      rej_hold        <= 1'b0;
      pass_beat       <= '0;
      pass_first_wait <= 1'b0;
      popped_open     <= '0;
      due_delay       <= '0;
      due_credit      <= '0;
      launch_q        <= 1'b0;
    end else begin
      pass_hold <= m_pass_tvalid && !m_pass_tready;
      rej_hold  <= m_rej_tvalid && !m_rej_tready;
      if (m_pass_tvalid && m_pass_tready) begin
        pass_beat <= pass_beat + 3'd1;
      end
      pass_first_wait <= m_pass_tvalid && !m_pass_tready && pass_beat == 3'd0;
      popped_open     <= popped_open + {3'd0, tx_desc_pop} - {3'd0, record_done};
      due_delay       <= {rx_due, due_delay[TX_LEAD-1:1]};
      due_credit      <= due_credit + {7'd0, due_delay[0]} - {7'd0, offer_start};
      launch_q        <= u_dut.launch;
    end
    pass_q <= {m_pass_tdata, m_pass_tlast};
    rej_q  <= m_rej_tdata;
  end

  logic [15:0] records_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_done <= '0;
    end else if (record_done) begin
      records_done <= records_done + 16'd1;
    end
  end

  // PROPERTIES
  // Ingress tag of the launch queue entry k places behind the head.
  function automatic logic [TAG_W-1:0] lq_tag(input int k);
    lq_tag = u_dut.lq_mem[2'(u_dut.lq_rd_ptr + k)][REC_INGR_LSB+:TAG_W];
  endfunction

  always_comb begin
    if (rst_n) begin
      // stream rules of both output ports
      ap_pass_held : assert (!pass_hold || (m_pass_tvalid && {m_pass_tdata, m_pass_tlast} == pass_q));
      ap_rej_held : assert (!rej_hold || (m_rej_tvalid && m_rej_tdata == rej_q));

      // one record on the ports at a time, passes of eight beats
      ap_one_port : assert (!(m_pass_tvalid && m_rej_tvalid));
      ap_pass_last : assert (!m_pass_tvalid || m_pass_tlast == (pass_beat == 3'd7));

      // every record completes a popped descriptor, and at most the head register, the
      // launch queue and the output register are open
      ap_record_per_desc : assert (!record_done || popped_open != 4'd0);
      ap_open_records : assert (popped_open <= LQ_DEPTH + 2);

      // a record is never offered before its due cycle
      ap_not_before_due : assert (!offer_start || due_credit != 8'd0 || due_delay[0]);
      ap_offer_after_launch : assert (offer_start == launch_q);
      ap_due_count : assert (u_dut.due_count ==
          due_credit + {7'd0, due_delay[0]} + {7'd0, due_delay[1]} - {7'd0, launch_q});

      // records leave in descriptor order
      ap_rej_order : assert (!m_rej_tvalid ||
          m_rej_tdata[REC_INGR_LSB+:TAG_W] == records_done[TAG_W-1:0]);
      ap_pops : assert (pops[TAG_W-1:0] == records_done[TAG_W-1:0] +
          {{(TAG_W - 1) {1'b0}}, u_dut.out_busy} + {{(TAG_W - 3) {1'b0}}, u_dut.lq_count} +
          {{(TAG_W - 1) {1'b0}}, u_dut.desc_valid});
      ap_head_order : assert (!u_dut.desc_valid || u_dut.desc_ingress[TAG_W-1:0] ==
          records_done[TAG_W-1:0] + {{(TAG_W - 1) {1'b0}}, u_dut.out_busy} +
          {{(TAG_W - 3) {1'b0}}, u_dut.lq_count});
      ap_lq_order_0 : assert (u_dut.lq_count <= 3'd0 || lq_tag(0) == records_done[TAG_W-1:0] +
          {{(TAG_W - 1) {1'b0}}, u_dut.out_busy} + TAG_W'(0));
      ap_lq_order_1 : assert (u_dut.lq_count <= 3'd1 || lq_tag(1) == records_done[TAG_W-1:0] +
          {{(TAG_W - 1) {1'b0}}, u_dut.out_busy} + TAG_W'(1));
      ap_lq_order_2 : assert (u_dut.lq_count <= 3'd2 || lq_tag(2) == records_done[TAG_W-1:0] +
          {{(TAG_W - 1) {1'b0}}, u_dut.out_busy} + TAG_W'(2));
      ap_lq_order_3 : assert (u_dut.lq_count <= 3'd3 || lq_tag(3) == records_done[TAG_W-1:0] +
          {{(TAG_W - 1) {1'b0}}, u_dut.out_busy} + TAG_W'(3));

      // decisions are taken only for jobs and only when present
      ap_dec_present : assert (!u_dut.dec_pop || u_dut.dec_count != 0);

      // reachability
      cp_pass_done : cover (m_pass_tvalid && m_pass_tready && m_pass_tlast);
      cp_reject_offer : cover (m_rej_tvalid && !rej_hold);
    end
  end

endmodule

// Test plan cover points, seen at the gate's ports only.
module sptr_cover #(
    parameter INSTR_AW = 14,
    parameter ACCT_AW  = 12
) (
    input logic clk,
    input logic rst_n,

    input logic        s_ord_tvalid,
    input logic        s_ord_tready,
    input logic [63:0] s_ord_tdata,
    input logic [ 7:0] s_ord_tkeep,
    input logic        s_ord_tlast,

    input logic         m_pass_tvalid,
    input logic         m_pass_tready,
    input logic         m_pass_tlast,
    input logic         m_rej_tvalid,
    input logic         m_rej_tready,
    input logic [255:0] m_rej_tdata,

    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready
);

  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_regs.vh"
  `include "sptr_tbl.vh"

  localparam RING = 256;  // messages in flight stay far below this
  localparam HELD_MIN = 16;  // cycles a port is held off before it counts
  localparam [31:0] FEB29_2000 = 32'h07D0_021D;
  localparam [31:0] FEB29_2100 = 32'h0834_021D;

  // Framing faults of a message, one bit each
  localparam FK_SHORT = 0;
  localparam FK_NO_LAST = 1;
  localparam FK_KEEP = 2;
  localparam FK_TYPE = 3;
  localparam FK_LENGTH = 4;
  localparam FK_SIDE = 5;
  localparam FK_COUNT = 6;

  // INPUT MESSAGES

  logic                in_hs;
  logic [         3:0] in_beat;  // saturates at 9
  logic [        15:0] in_count;  // ingress count of the message at the port
  logic [FK_COUNT-1:0] in_faults;
  logic [        15:0] in_acct;
  logic [        15:0] in_instr;
  logic                in_after_runt;
  logic                runt_end_q;

  logic [        15:0] ring_acct                                             [RING];
  logic [        15:0] ring_instr                                            [RING];
  logic [        31:0] ring_settle                                           [RING];
  logic [FK_COUNT-1:0] ring_faults                                           [RING];
  logic                ring_after_runt                                       [RING];
  logic [        47:0] ring_tick                                             [RING];

  logic [FK_COUNT-1:0] faults_now;
  logic                short_now;

  assign in_hs = s_ord_tvalid && s_ord_tready;

  always_comb begin
    faults_now = in_faults;
    if (in_beat < 4'd8 && s_ord_tkeep != 8'hFF) faults_now[FK_KEEP] = 1'b1;
    if (in_beat == 4'd0 && s_ord_tdata[7:0] != MSG_TYPE_ORDER) faults_now[FK_TYPE] = 1'b1;
    if (in_beat == 4'd0 && s_ord_tdata[15:8] != MSG_LEN_ORDER) faults_now[FK_LENGTH] = 1'b1;
    if (in_beat == 4'd1 && s_ord_tdata[23:16] > SIDE_SELL) faults_now[FK_SIDE] = 1'b1;
    if (in_beat == 4'd7 && !s_ord_tlast) faults_now[FK_NO_LAST] = 1'b1;
    if (in_beat < 4'd7 && s_ord_tlast) faults_now[FK_SHORT] = 1'b1;
    short_now = in_beat < 4'd7;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat       <= '0;
      in_count      <= '0;
      in_faults     <= '0;
      in_acct       <= '0;
      in_instr      <= '0;
      in_after_runt <= 1'b0;
      runt_end_q    <= 1'b0;
    end else begin
      runt_end_q <= 1'b0;
      if (in_hs) begin
        if (in_beat == 4'd0) begin
          in_acct       <= s_ord_tdata[B0_ACCT_LSB+:ID_FIELD_W];
          in_after_runt <= runt_end_q;
        end
        if (in_beat == 4'd1) in_instr <= s_ord_tdata[B1_INSTR_LSB+:ID_FIELD_W];
        if (in_beat == 4'd3) ring_settle[in_count[7:0]] <= s_ord_tdata[B3_SETTLE_LSB+:DATE_W];
        if (s_ord_tlast) begin
          ring_faults[in_count[7:0]] <= faults_now;
          ring_acct[in_count[7:0]]       <= (in_beat == 4'd0) ? s_ord_tdata[B0_ACCT_LSB+:ID_FIELD_W] : in_acct;
          ring_instr[in_count[7:0]]      <= (in_beat == 4'd1) ? s_ord_tdata[B1_INSTR_LSB+:ID_FIELD_W] : in_instr;
          ring_after_runt[in_count[7:0]] <= (in_beat == 4'd0) ? runt_end_q : in_after_runt;
          in_count <= in_count + 16'd1;
          in_beat <= '0;
          in_faults <= '0;
          runt_end_q <= short_now;
        end else begin
          in_faults <= faults_now;
          if (in_beat != 4'd9) in_beat <= in_beat + 4'd1;
        end
      end
    end
  end

  // TICK MIRROR

  logic [31:0] prescale;
  logic [31:0] prescale_count;
  logic [47:0] tick;
  logic        anchor;
  logic [ 2:0] job_valid;
  logic [ 7:0] job_index      [3];

  // The anchor is the last stored beat; the bucket is read at anchor + 3.
  assign anchor = in_hs && (in_beat == 4'd7 || (in_beat < 4'd7 && s_ord_tlast));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_count <= '0;
      tick           <= '0;
      job_valid      <= '0;
    end else begin
      if (prescale_count >= prescale) begin
        prescale_count <= '0;
        tick           <= tick + 48'd1;
      end else begin
        prescale_count <= prescale_count + 32'd1;
      end
      job_valid    <= {job_valid[1:0], anchor};
      job_index[0] <= in_count[7:0];
      job_index[1] <= job_index[0];
      job_index[2] <= job_index[1];
      if (job_valid[2]) ring_tick[job_index[2]] <= tick;
    end
  end

  // REGISTER PORT

  logic [11:0] wr_addr;
  logic [31:0] wr_data;
  logic [ 3:0] wr_strb;
  logic [11:0] rd_addr;
  logic        wr_done;
  logic        rd_done;
  logic [ 7:0] ins_stage0;
  logic        cmd_ok;

  assign wr_done = s_axil_bvalid && s_axil_bready;
  assign rd_done = s_axil_rvalid && s_axil_rready;
  assign cmd_ok  = wr_strb == 4'hF && !wr_data[CMD_OP_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr <= '0;
      wr_data <= '0;
      wr_strb <= '0;
      rd_addr <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) wr_addr <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        wr_data <= s_axil_wdata;
        wr_strb <= s_axil_wstrb;
      end
      if (s_axil_arvalid && s_axil_arready) rd_addr <= s_axil_araddr;
    end
  end

  // INSTRUMENT SHADOW

  // Convention, frequency and end-of-month flag of every committed instrument, taken when the
  // commit's write completes. An order racing the commit may have seen the other entry.
  logic [6:0] shadow_ins[1<<INSTR_AW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale   <= '0;
      ins_stage0 <= '0;
      for (int i = 0; i < (1 << INSTR_AW); i++) shadow_ins[i] <= '0;
    end else if (wr_done) begin
      if (wr_addr == REG_PRESCALE) begin
        for (int b = 0; b < 4; b++) if (wr_strb[b]) prescale[8*b+:8] <= wr_data[8*b+:8];
      end
      if (wr_addr == REG_INS_STAGE && wr_strb[0]) ins_stage0 <= wr_data[7:0];
      if (wr_addr == REG_INS_CMD && cmd_ok && wr_data[15:0] < (1 << INSTR_AW))
        shadow_ins[wr_data[INSTR_AW-1:0]] <= ins_stage0[6:0];
    end
  end

  // OUTPUT RECORDS

  logic        rej_hs;
  logic        pass_first;
  logic        pass_busy;
  logic        out_valid;
  logic [ 4:0] out_reason;
  logic [ 7:0] out_index;
  logic [ 7:0] pass_index;
  logic        out_priced;
  logic        out_job;
  logic [15:0] out_acct;
  logic [15:0] out_instr;
  logic [ 6:0] out_ins;
  logic [47:0] out_tick;
  logic        acct_in_range;

  logic        bucket_seen   [1<<ACCT_AW];
  logic [47:0] bucket_last   [1<<ACCT_AW];
  logic        rate_rejected [1<<ACCT_AW];

  assign rej_hs = m_rej_tvalid && m_rej_tready;
  assign pass_first = m_pass_tvalid && m_pass_tready && !pass_busy;
  assign out_valid = rej_hs || pass_first;
  assign out_reason = rej_hs ? m_rej_tdata[REC_REASON_LSB+:REASON_W] : RSN_PASS;
  assign out_index = rej_hs ? m_rej_tdata[REC_INGR_LSB+:8] : pass_index;
  assign out_acct = ring_acct[out_index];
  assign out_instr = ring_instr[out_index];
  assign out_ins = shadow_ins[out_instr[INSTR_AW-1:0]];
  assign out_tick = ring_tick[out_index];

  // Amounts are computed for a pass and for every reason from SETTLE_WINDOW on
  assign out_priced = out_reason == RSN_PASS || out_reason >= RSN_SETTLE_WINDOW;
  assign out_job = out_reason != RSN_FRAMING && out_reason != RSN_CRC && out_reason != RSN_SEQUENCE;
  assign acct_in_range = out_acct < (1 << ACCT_AW);

  logic bucket_saturated;
  logic bucket_refilled;

  always_comb begin
    bucket_saturated = out_valid && out_job && acct_in_range &&
        bucket_seen[out_acct[ACCT_AW-1:0]] && out_tick > bucket_last[out_acct[ACCT_AW-1:0]] &&
        out_tick - bucket_last[out_acct[ACCT_AW-1:0]] > 48'(ELAPSED_MAX);
    bucket_refilled = out_valid && out_reason == RSN_PASS && acct_in_range &&
        rate_rejected[out_acct[ACCT_AW-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_busy  <= 1'b0;
      pass_index <= '0;
      for (int i = 0; i < (1 << ACCT_AW); i++) begin
        bucket_seen[i]   <= 1'b0;
        bucket_last[i]   <= '0;
        rate_rejected[i] <= 1'b0;
      end
    end else begin
      if (m_pass_tvalid && m_pass_tready) pass_busy <= !m_pass_tlast;
      if (out_valid) pass_index <= out_index + 8'd1;
      if (out_valid && out_job && acct_in_range) begin
        bucket_seen[out_acct[ACCT_AW-1:0]] <= 1'b1;
        bucket_last[out_acct[ACCT_AW-1:0]] <= out_tick;
        if (out_reason == RSN_RATE) rate_rejected[out_acct[ACCT_AW-1:0]] <= 1'b1;
        if (out_reason == RSN_PASS) rate_rejected[out_acct[ACCT_AW-1:0]] <= 1'b0;
      end
    end
  end

  // PORT STATE

  logic       ready_seen;  // s_ord_tready has risen since reset, so the sweep has ended
  logic       ready_fell;
  logic [7:0] pass_held;
  logic [7:0] rej_held;
  logic       rst_q;
  logic       rst_rose;
  logic       in_msg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen <= 1'b0;
      ready_fell <= 1'b0;
      pass_held  <= '0;
      rej_held   <= '0;
      in_msg     <= 1'b0;
    end else begin
      if (s_ord_tready) ready_seen <= 1'b1;
      if (ready_seen && !s_ord_tready) ready_fell <= 1'b1;
      if (s_ord_tready) ready_fell <= 1'b0;
      if (m_pass_tvalid && !m_pass_tready)
        pass_held <= (pass_held == 8'hFF) ? pass_held : pass_held + 8'd1;
      else pass_held <= '0;
      if (m_rej_tvalid && !m_rej_tready)
        rej_held <= (rej_held == 8'hFF) ? rej_held : rej_held + 8'd1;
      else rej_held <= '0;
      if (in_hs) in_msg <= !s_ord_tlast;
    end
  end

  // Reset edges are sampled on the clock, so these flops have no reset of their own. The
  // first reset of a run starts from the initial value, so a random start state never counts
  // as a reset in mid-traffic.
  logic mid_message_q;
  logic in_flight_q;
  logic pass_busy_q;
  logic sweep_q;
  initial rst_q = 1'b0;
  always @(posedge clk) begin
    rst_q         <= rst_n;
    mid_message_q <= in_msg;
    in_flight_q   <= (in_count[7:0] != pass_index) || m_pass_tvalid || m_rej_tvalid;
    pass_busy_q   <= pass_busy;
    sweep_q       <= !ready_seen;
  end
  assign rst_rose = rst_n && !rst_q;

  logic reset_fell;
  assign reset_fell = !rst_n && rst_q;

  // COMMIT BETWEEN TWO ORDERS

  // A commit command completes after one 8-beat message and before the next one that reads
  // the same entry (the same account for the account table, the same instrument otherwise).
  logic [ 2:0] commit_pending;
  logic [ 2:0] commit_between;
  logic [15:0] prev_acct;
  logic [15:0] prev_instr;
  logic        prev_valid;
  logic        order_b1;

  assign order_b1 = in_hs && in_beat == 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= '0;
      commit_between <= '0;
      prev_acct      <= '0;
      prev_instr     <= '0;
      prev_valid     <= 1'b0;
    end else begin
      commit_between <= '0;
      if (order_b1) begin
        if (prev_valid && commit_pending[0] && s_ord_tdata[B1_INSTR_LSB+:ID_FIELD_W] == prev_instr)
          commit_between[0] <= 1'b1;
        if (prev_valid && commit_pending[1] && in_acct == prev_acct) commit_between[1] <= 1'b1;
        if (prev_valid && commit_pending[2] && s_ord_tdata[B1_INSTR_LSB+:ID_FIELD_W] == prev_instr)
          commit_between[2] <= 1'b1;
        commit_pending <= '0;
        prev_acct      <= in_acct;
        prev_instr     <= s_ord_tdata[B1_INSTR_LSB+:ID_FIELD_W];
        prev_valid     <= 1'b1;
      end else if (wr_done && cmd_ok) begin
        if (wr_addr == REG_INS_CMD) commit_pending[0] <= 1'b1;
        if (wr_addr == REG_ACC_CMD) commit_pending[1] <= 1'b1;
        if (wr_addr == REG_ISS_CMD) commit_pending[2] <= 1'b1;
      end
    end
  end

  // COVER POINTS

  default clocking cb @(posedge clk);
  endclocking

  // The one framing fault of a rejected message, or FK_COUNT when it has several
  logic [2:0] framing_kind;
  always_comb begin
    framing_kind = FK_COUNT;
    for (int k = 0; k < FK_COUNT; k++)
    if (ring_faults[out_index] == FK_COUNT'(1 << k)) framing_kind = 3'(k);
  end

  covergroup cg_outcome @(posedge clk);
    cp_reason: coverpoint out_reason iff (rst_n && out_valid) {
      bins code[] = {[RSN_PASS : RSN_ISSUER_LIMIT]};
    }
    cp_framing: coverpoint framing_kind iff (rst_n && rej_hs && out_reason == RSN_FRAMING) {
      bins kind[] = {[FK_SHORT : FK_SIDE]};
    }
  endgroup

  covergroup cg_parity @(posedge clk);
    cp_table: coverpoint s_axil_rdata[7:4] iff (rst_n && rd_done && rd_addr == REG_PARITY &&
                                                 s_axil_rdata[0]) {
      bins table_id[] = {[TID_INSTR : TID_BUCKET]};
    }
  endgroup

  covergroup cg_pricing @(posedge clk);
    cp_convention: coverpoint out_ins[INS_CONV_LSB+:CONV_W] iff (rst_n && out_valid && out_priced) {
      bins conv[] = {[CONV_30_360 : CONV_ACT_ACT]};
    }
    cp_frequency: coverpoint out_ins[INS_FREQ_LSB+:FREQ_W] iff (rst_n && out_valid && out_priced) {
      bins freq[] = {[FREQ_1 : FREQ_12]};
    }
    cp_eom: coverpoint out_ins[INS_EOM] iff (rst_n && out_valid && out_priced) {
      bins eom[] = {0, 1};
    }
    x_frequency_eom: cross cp_frequency, cp_eom;
  endgroup

  cg_outcome cg_outcome_inst = new();
  cg_parity  cg_parity_inst = new();
  cg_pricing cg_pricing_inst = new();

  // a truncated message, then in the very next cycle an order that passes
  c_trunc_then_pass :
  cover property (disable iff (!rst_n) pass_first && ring_after_runt[out_index]);

  // backpressure
  c_pass_held :
  cover property (disable iff (!rst_n) pass_held == HELD_MIN);
  c_rej_held :
  cover property (disable iff (!rst_n) rej_held == HELD_MIN);
  c_tready_fell :
  cover property (disable iff (!rst_n) ready_seen && $fell(s_ord_tready));
  c_tready_recovered :
  cover property (disable iff (!rst_n) ready_fell && s_ord_tready);

  // commits between two orders of the same entry
  c_commit_between_instrument :
  cover property (disable iff (!rst_n) commit_between[0]);
  c_commit_between_account :
  cover property (disable iff (!rst_n) commit_between[1]);
  c_commit_between_issuer :
  cover property (disable iff (!rst_n) commit_between[2]);

  // resets
  c_reset_mid_message :
  cover property (reset_fell && mid_message_q);
  c_reset_in_flight :
  cover property (reset_fell && in_flight_q);
  c_reset_mid_pass :
  cover property (reset_fell && pass_busy_q);
  c_reset_in_sweep :
  cover property (reset_fell && sweep_q);
  c_order_first_cycle :
  cover property (rst_rose && s_ord_tvalid);
  c_register_first_cycle :
  cover property (rst_rose && (s_axil_arvalid || s_axil_awvalid));

  // token buckets
  c_bucket_empty :
  cover property (disable iff (!rst_n) out_valid && out_reason == RSN_RATE);
  c_bucket_refill :
  cover property (disable iff (!rst_n) bucket_refilled);
  c_bucket_saturated :
  cover property (disable iff (!rst_n) bucket_saturated);

  // undefined conventions
  c_convention_undefined :
  cover property (disable iff (!rst_n)
      out_valid && out_reason == RSN_UNSUPPORTED && out_ins[INS_CONV_LSB+:CONV_W] > CONV_ACT_ACT);

  // 29 February
  c_feb29_2000_priced :
  cover property (disable iff (!rst_n)
      out_valid && out_priced && ring_settle[out_index] == FEB29_2000);
  c_feb29_2100_rejected :
  cover property (disable iff (!rst_n)
      out_valid && out_reason == RSN_DATE_QTY && ring_settle[out_index] == FEB29_2100);

endmodule

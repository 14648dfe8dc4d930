// Session control timers: tick prescaler, RTT estimator, RTO and deadlines, and the expiry scan.
module sptr_oe_ctl_tmr #(
    parameter SESS_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [15:0] csr_prescale,
    input wire [15:0] csr_rto_init,
    input wire [15:0] csr_rto_min,
    input wire [15:0] csr_rto_max,
    input wire [15:0] csr_time_wait,

    output reg [16:0] tmr_tick,

    input wire               tc_valid,
    input wire [SESS_AW-1:0] tc_sess,
    input wire [        2:0] tc_op,
    input wire               tc_sample,
    input wire [       16:0] tc_stamp,
    input wire [       16:0] tc_tick,
    input wire [        3:0] tc_gen,

    output reg                tmr_valid,
    output reg  [SESS_AW-1:0] tmr_sess,
    output reg  [        3:0] tmr_gen,
    input  wire               tmr_ready
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_ctl_rec.vh"

  localparam NS = 1 << SESS_AW;
  localparam TW = CR_TIME_W;
  localparam KW = CR_TICK_W;
  localparam GW = CR_GEN_W;
  localparam [TW-1:0] TIME_MAX = {TW{1'b1}};
  localparam [KW-1:0] TICK_ONE = 1;
  localparam [SESS_AW-1:0] SESS_ONE = 1;

  // PRESCALER
  reg [15:0] pre_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_q    <= 16'd0;
      tmr_tick <= {KW{1'b0}};
    end else if (pre_q >= csr_prescale) begin
      pre_q    <= 16'd0;
      tmr_tick <= tmr_tick + TICK_ONE;
    end else begin
      pre_q <= pre_q + 16'd1;
    end
  end

  // PER-SESSION STATE
  wire [TW-1:0] srtt_arr    [0:NS-1];
  wire [TW-1:0] rttvar_arr  [0:NS-1];
  wire [NS-1:0] seeded_arr;
  wire [TW-1:0] rto_arr     [0:NS-1];
  wire [KW-1:0] deadline_arr[0:NS-1];
  wire [NS-1:0] armed_arr;
  wire [GW-1:0] gen_arr     [0:NS-1];

  // STAGE 0: SAMPLE
  // Samples come only with segments, which are at least 7 cycles apart, so SRTT and RTTVAR
  // are read here and written two stages later without a forward.
  wire [KW-1:0] sample_full;
  wire [TW-1:0] sample;

  assign sample_full = tc_tick - tc_stamp;
  assign sample = sample_full[KW-1] ? TIME_MAX : sample_full[TW-1:0];

  reg               s1_valid;
  reg [SESS_AW-1:0] s1_sess;
  reg [        2:0] s1_op;
  reg               s1_sample;
  reg [     KW-1:0] s1_tick;
  reg [     GW-1:0] s1_gen;
  reg [     TW-1:0] s1_r;
  reg [     TW-1:0] s1_srtt;
  reg [     TW-1:0] s1_rttvar;
  reg               s1_seeded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= tc_valid;
    end
  end

  always @(posedge clk) begin
    s1_sess   <= tc_sess;
    s1_op     <= tc_op;
    s1_sample <= tc_sample;
    s1_tick   <= tc_tick;
    s1_gen    <= tc_gen;
    s1_r      <= sample;
    s1_srtt   <= srtt_arr[tc_sess];
    s1_rttvar <= rttvar_arr[tc_sess];
    s1_seeded <= seeded_arr[tc_sess];
  end

  // STAGE 1: DIFFERENCE AND WEIGHTS
  wire [       TW:0] srtt_less_r;
  wire [     TW-1:0] r_less_srtt;
  reg                s2_valid;
  reg  [SESS_AW-1:0] s2_sess;
  reg  [        2:0] s2_op;
  reg                s2_sample;
  reg  [     KW-1:0] s2_tick;
  reg  [     GW-1:0] s2_gen;
  reg  [     TW-1:0] s2_r;
  reg                s2_seeded;
  reg  [     TW-1:0] s2_dev;  // |SRTT - R|
  reg  [     TW+2:0] s2_srtt7;  // 7 SRTT
  reg  [     TW+1:0] s2_rttvar3;  // 3 RTTVAR

  assign srtt_less_r = {1'b0, s1_srtt} - {1'b0, s1_r};
  assign r_less_srtt = s1_r - s1_srtt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    s2_sess    <= s1_sess;
    s2_op      <= s1_op;
    s2_sample  <= s1_sample;
    s2_tick    <= s1_tick;
    s2_gen     <= s1_gen;
    s2_r       <= s1_r;
    s2_seeded  <= s1_seeded;
    s2_dev     <= srtt_less_r[TW] ? r_less_srtt : srtt_less_r[TW-1:0];
    s2_srtt7   <= {s1_srtt, 3'd0} - {3'd0, s1_srtt};
    s2_rttvar3 <= {1'b0, s1_rttvar, 1'b0} + {2'd0, s1_rttvar};
  end

  // STAGE 2: NEW SRTT AND RTTVAR
  // The first sample sets SRTT = R and RTTVAR = R/2, later ones weigh by 1/8 and 1/4, all in
  // whole ticks rounded down, which drops the low bits of the sums.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     TW+2:0] srtt_sum;
  wire [     TW+1:0] rttvar_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     TW-1:0] srtt_new;
  wire [     TW-1:0] rttvar_new;
  reg                s3_valid;
  reg  [SESS_AW-1:0] s3_sess;
  reg  [        2:0] s3_op;
  reg                s3_sample;
  reg  [     KW-1:0] s3_tick;
  reg  [     GW-1:0] s3_gen;
  reg  [     TW-1:0] s3_srtt;
  reg  [     TW-1:0] s3_rttvar;

  assign srtt_sum   = s2_srtt7 + {3'd0, s2_r};
  assign rttvar_sum = s2_rttvar3 + {2'd0, s2_dev};
  assign srtt_new   = s2_seeded ? srtt_sum[TW+2:3] : s2_r;
  assign rttvar_new = s2_seeded ? rttvar_sum[TW+1:2] : {1'b0, s2_r[TW-1:1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    s3_sess   <= s2_sess;
    s3_op     <= s2_op;
    s3_sample <= s2_sample;
    s3_tick   <= s2_tick;
    s3_gen    <= s2_gen;
    s3_srtt   <= srtt_new;
    s3_rttvar <= rttvar_new;
  end

  // STAGE 3: RAW RTO
  wire [     TW+2:0] rttvar4;
  reg                s4_valid;
  reg  [SESS_AW-1:0] s4_sess;
  reg  [        2:0] s4_op;
  reg                s4_sample;
  reg  [     KW-1:0] s4_tick;
  reg  [     GW-1:0] s4_gen;
  reg  [     TW+2:0] s4_rto_raw;

  assign rttvar4 = (s3_rttvar == {TW{1'b0}}) ? {{(TW + 2) {1'b0}}, 1'b1} : {1'b0, s3_rttvar, 2'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always @(posedge clk) begin
    s4_sess    <= s3_sess;
    s4_op      <= s3_op;
    s4_sample  <= s3_sample;
    s4_tick    <= s3_tick;
    s4_gen     <= s3_gen;
    s4_rto_raw <= {3'd0, s3_srtt} + rttvar4;
  end

  // STAGE 4: RTO
  // RTO is read and written in this stage alone, so commands of a session two cycles apart
  // see each other's result.
  wire [     TW-1:0] rto_read;
  wire [     TW-1:0] rto_sampled;
  wire               rto_above_max;
  wire               rto_below_min;
  wire               rto_crossed;
  wire [       TW:0] rto_twice;
  wire [     TW-1:0] rto_doubled;
  reg  [     TW-1:0] rto_new;
  reg                s5_valid;
  reg  [SESS_AW-1:0] s5_sess;
  reg  [        2:0] s5_op;
  reg  [     KW-1:0] s5_tick;
  reg  [     GW-1:0] s5_gen;
  reg  [     TW-1:0] s5_rto;

  assign rto_read = rto_arr[s4_sess];
  // A sample below RTO_MIN takes RTO_MAX when the limits cross, as if raised and then lowered.
  assign rto_above_max = s4_rto_raw > {3'd0, csr_rto_max};
  assign rto_below_min = s4_rto_raw < {3'd0, csr_rto_min};
  assign rto_crossed = csr_rto_min > csr_rto_max;
  assign rto_sampled = (rto_above_max || (rto_below_min && rto_crossed)) ? csr_rto_max :
      rto_below_min ? csr_rto_min : s4_rto_raw[TW-1:0];
  assign rto_twice = {rto_read, 1'b0};
  assign rto_doubled = (rto_twice > {1'b0, csr_rto_max}) ? csr_rto_max : rto_twice[TW-1:0];

  always @(*) begin
    rto_new = rto_read;
    if (s4_op == CR_TOP_INIT) begin
      rto_new = csr_rto_init;
    end else if (s4_op == CR_TOP_BACKOFF) begin
      rto_new = rto_doubled;
    end else if (s4_sample) begin
      rto_new = rto_sampled;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always @(posedge clk) begin
    s5_sess <= s4_sess;
    s5_op   <= s4_op;
    s5_tick <= s4_tick;
    s5_gen  <= s4_gen;
    s5_rto  <= rto_new;
  end

  // STAGE 5: DEADLINE
  wire [TW-1:0] run_time;
  wire [KW-1:0] deadline_new;
  wire          run;

  assign run_time = (s5_op == CR_TOP_WAIT) ? csr_time_wait : s5_rto;
  assign deadline_new = s5_tick + {1'b0, run_time};
  assign run = s5_op == CR_TOP_START || s5_op == CR_TOP_BACKOFF || s5_op == CR_TOP_WAIT;

  // STATE WRITES
  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_sess
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      reg  [TW-1:0] srtt_q;
      reg  [TW-1:0] rttvar_q;
      reg           seeded_q;
      reg  [TW-1:0] rto_q;
      reg  [KW-1:0] deadline_q;
      reg           armed_q;
      reg  [GW-1:0] gen_q;
      wire          estimate_hit;
      wire          rto_hit;
      wire          run_hit;

      assign estimate_hit = s2_valid && s2_sess == SESS_ID && (s2_sample || s2_op == CR_TOP_INIT);
      assign rto_hit = s4_valid && s4_sess == SESS_ID;
      assign run_hit = s5_valid && s5_sess == SESS_ID;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          srtt_q   <= {TW{1'b0}};
          rttvar_q <= {TW{1'b0}};
          seeded_q <= 1'b0;
        end else if (estimate_hit) begin
          srtt_q   <= srtt_new;
          rttvar_q <= rttvar_new;
          seeded_q <= s2_op != CR_TOP_INIT;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rto_q <= {TW{1'b0}};
        end else if (rto_hit) begin
          rto_q <= rto_new;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deadline_q <= {KW{1'b0}};
          armed_q    <= 1'b0;
          gen_q      <= {GW{1'b0}};
        end else if (run_hit) begin
          deadline_q <= deadline_new;
          armed_q    <= run;
          gen_q      <= s5_gen;
        end
      end

      assign srtt_arr[sess_index] = srtt_q;
      assign rttvar_arr[sess_index] = rttvar_q;
      assign seeded_arr[sess_index] = seeded_q;
      assign rto_arr[sess_index] = rto_q;
      assign deadline_arr[sess_index] = deadline_q;
      assign armed_arr[sess_index] = armed_q;
      assign gen_arr[sess_index] = gen_q;
    end
  endgenerate

  // EXPIRY SCAN
  // One session is read and compared per cycle and never waits. An expiry found sets a flag of
  // its session, and the flags feed a one-entry offer, lowest session first. A rewrite of the
  // session's deadline clears its flag and withdraws its offer. A session whose offer was taken
  // is not flagged again until its deadline is rewritten, which every taken offer causes, so
  // that a passed deadline is not offered twice. Stage 2 of the pipeline drops an offer whose
  // generation is no longer the session's.
  reg     [SESS_AW-1:0] scan_ptr;
  reg     [     NS-1:0] due_q;
  reg     [     NS-1:0] taken_q;
  wire    [     NS-1:0] due_pick;
  wire                  offer_gone;
  reg     [SESS_AW-1:0] pick_sess;
  wire    [     KW-1:0] scan_late;
  wire                  scan_due;
  wire                  offer_load;
  integer               pick_index;

  assign scan_late  = tmr_tick - deadline_arr[scan_ptr];
  assign scan_due   = armed_arr[scan_ptr] && !scan_late[KW-1];
  assign offer_gone = s5_valid && s5_sess == tmr_sess;

  // The session taken in this cycle is not picked again from its flag, which clears now. Nor
  // is the session whose deadline is rewritten in this cycle: its offer would carry the old
  // generation, and once taken it would keep the session from being flagged until the next
  // rewrite, which may never come.
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_pick
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      assign due_pick[sess_index] = due_q[sess_index] && !(tmr_ready && tmr_sess == SESS_ID) &&
          !(s5_valid && s5_sess == SESS_ID);
    end
  endgenerate

  assign offer_load = due_pick != {NS{1'b0}} && (!tmr_valid || tmr_ready || offer_gone);

  always @(*) begin
    pick_sess = {SESS_AW{1'b0}};
    for (pick_index = NS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (due_pick[pick_index]) begin
        pick_sess = pick_index[SESS_AW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ptr <= {SESS_AW{1'b0}};
    end else begin
      scan_ptr <= scan_ptr + SESS_ONE;
    end
  end

  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_due
      localparam [SESS_AW-1:0] SESS_ID = sess_index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          due_q[sess_index] <= 1'b0;
        end else if (s5_valid && s5_sess == SESS_ID) begin
          due_q[sess_index] <= 1'b0;
        end else if (offer_load && pick_sess == SESS_ID) begin
          due_q[sess_index] <= 1'b0;
        end else if (tmr_ready && tmr_sess == SESS_ID) begin
          due_q[sess_index] <= 1'b0;
        end else if (scan_due && scan_ptr == SESS_ID && !taken_q[sess_index]) begin
          due_q[sess_index] <= 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          taken_q[sess_index] <= 1'b0;
        end else if (s5_valid && s5_sess == SESS_ID) begin
          taken_q[sess_index] <= 1'b0;
        end else if (tmr_ready && tmr_sess == SESS_ID) begin
          taken_q[sess_index] <= 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_valid <= 1'b0;
    end else if (offer_load) begin
      tmr_valid <= 1'b1;
    end else if (tmr_ready || offer_gone) begin
      tmr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (offer_load) begin
      tmr_sess <= pick_sess;
      tmr_gen  <= gen_arr[pick_sess];
    end
  end

endmodule

// Correction step that completes a quotient estimate known to be exact or one low.
module sptr_accr_fix #(
    parameter QUOT_W = 62,
    parameter TEST_W = 24,  // 17 to 32, above the divisor width
    parameter DIV_W  = 23
) (
    input  wire              clk,
    input  wire [QUOT_W-1:0] fix_quot,      // estimate
    input  wire [TEST_W-1:0] fix_num,       // low bits of the dividend
    input  wire [ DIV_W-1:0] fix_divisor,
    output wire [QUOT_W-1:0] fix_quot_out,  // estimate, three cycles later
    output wire [QUOT_W-1:0] fix_quot_inc,  // estimate + 1
    output reg               fix_low        // estimate is one below the quotient
);

  localparam HALF_W = 16;
  localparam HIGH_W = TEST_W - HALF_W;
  localparam INC_LO_W = QUOT_W / 2;
  localparam INC_HI_W = QUOT_W - INC_LO_W;

  wire [  TEST_W-1:0] divisor_ext = {{(TEST_W - DIV_W) {1'b0}}, fix_divisor};
  wire [  TEST_W-1:0] quot_low_ext = {{(TEST_W - HALF_W) {1'b0}}, fix_quot[HALF_W-1:0]};
  wire [  TEST_W-1:0] quot_high_ext = {{HALF_W{1'b0}}, fix_quot[TEST_W-1:HALF_W]};
  wire [  TEST_W-1:0] divisor_low_ext = {{(TEST_W - HALF_W) {1'b0}}, divisor_ext[HALF_W-1:0]};
  wire [  TEST_W-1:0] divisor_high_ext = {{HALF_W{1'b0}}, divisor_ext[TEST_W-1:HALF_W]};

  // PARTIAL PRODUCTS
  reg  [  TEST_W-1:0] product_ll_s1;
  reg  [  HIGH_W-1:0] product_lh_s1;
  reg  [  HIGH_W-1:0] product_hl_s1;
  reg  [  TEST_W-1:0] num_s1;
  reg  [  TEST_W-1:0] divisor_s1;
  // Only the remainder's low TEST_W bits are formed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*HALF_W-1:0] product_ll;
  wire [  TEST_W-1:0] product_lh;
  wire [  TEST_W-1:0] product_hl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product_ll = fix_quot[HALF_W-1:0] * divisor_ext[HALF_W-1:0];
  assign product_lh = quot_low_ext * divisor_high_ext;
  assign product_hl = quot_high_ext * divisor_low_ext;

  always @(posedge clk) begin
    product_ll_s1 <= product_ll[TEST_W-1:0];
    product_lh_s1 <= product_lh[HIGH_W-1:0];
    product_hl_s1 <= product_hl[HIGH_W-1:0];
    num_s1        <= fix_num;
    divisor_s1    <= divisor_ext;
  end

  // REMAINDER MINUS DIVISOR, CARRY-SAVE
  // Every subtrahend is inverted and the four +1 terms enter as one constant row.
  wire [TEST_W-1:0] row_0 = num_s1;
  wire [TEST_W-1:0] row_1 = ~product_ll_s1;
  wire [TEST_W-1:0] row_2 = ~{product_lh_s1, {HALF_W{1'b0}}};
  wire [TEST_W-1:0] row_3 = ~{product_hl_s1, {HALF_W{1'b0}}};
  wire [TEST_W-1:0] row_4 = ~divisor_s1;
  wire [TEST_W-1:0] row_5 = {{(TEST_W - 3) {1'b0}}, 3'd4};

  wire [TEST_W-1:0] sum_a = row_0 ^ row_1 ^ row_2;
  wire [TEST_W-1:0] carry_a = {((row_0 & row_1) | (row_0 & row_2) | (row_1 & row_2)) << 1};
  wire [TEST_W-1:0] sum_b = row_3 ^ row_4 ^ row_5;
  wire [TEST_W-1:0] carry_b = {((row_3 & row_4) | (row_3 & row_5) | (row_4 & row_5)) << 1};
  wire [TEST_W-1:0] sum_c = sum_a ^ carry_a ^ sum_b;
  wire [TEST_W-1:0] carry_c = {((sum_a & carry_a) | (sum_a & sum_b) | (carry_a & sum_b)) << 1};
  wire [TEST_W-1:0] sum_d = sum_c ^ carry_c ^ carry_b;
  wire [TEST_W-1:0] carry_d = {((sum_c & carry_c) | (sum_c & carry_b) | (carry_c & carry_b)) << 1};

  reg  [TEST_W-1:0] test_sum_s2;
  reg  [TEST_W-1:0] test_carry_s2;

  always @(posedge clk) begin
    test_sum_s2   <= sum_d;
    test_carry_s2 <= carry_d;
  end

  // SIGN OF THE TEST
  wire [TEST_W-1:0] test_total = test_sum_s2 + test_carry_s2;

  always @(posedge clk) begin
    fix_low <= ~test_total[TEST_W-1];
  end

  // ESTIMATE AND INCREMENT
  reg [  QUOT_W-1:0] quot_s1;
  reg [  QUOT_W-1:0] quot_s2;
  reg [  QUOT_W-1:0] quot_s3;
  reg [INC_LO_W-1:0] inc_lo_s1;
  reg                inc_carry_s1;
  reg [  QUOT_W-1:0] inc_s2;
  reg [  QUOT_W-1:0] inc_s3;

  always @(posedge clk) begin
    quot_s1 <= fix_quot;
    quot_s2 <= quot_s1;
    quot_s3 <= quot_s2;
    {inc_carry_s1, inc_lo_s1} <= {1'b0, fix_quot[INC_LO_W-1:0]} + 1'b1;
    inc_s2 <= {quot_s1[QUOT_W-1:INC_LO_W] + {{(INC_HI_W - 1) {1'b0}}, inc_carry_s1}, inc_lo_s1};
    inc_s3 <= inc_s2;
  end

  assign fix_quot_out = quot_s3;
  assign fix_quot_inc = inc_s3;

endmodule

// Two-stage multiplier from 16x16 partial products, with a carry-save result.
module sptr_accr_mul #(
    parameter A_W = 32,
    parameter B_W = 32,
    parameter CUT = 0    // partial products whose chunk ranks sum below CUT are left out
) (
    input  wire               clk,
    input  wire [    A_W-1:0] mul_a,
    input  wire [    B_W-1:0] mul_b,
    output reg  [A_W+B_W-1:0] mul_sum,
    output reg  [A_W+B_W-1:0] mul_carry
);

  localparam CHUNK_W = 16;
  localparam PP_W = 2 * CHUNK_W;
  localparam A_CHUNKS = (A_W + CHUNK_W - 1) / CHUNK_W;
  localparam B_CHUNKS = (B_W + CHUNK_W - 1) / CHUNK_W;
  localparam PRODUCTS = A_CHUNKS * B_CHUNKS;
  localparam PROD_W = A_W + B_W;
  localparam ROW_W = (A_CHUNKS + B_CHUNKS) * CHUNK_W;
  localparam RANKS = (A_CHUNKS < B_CHUNKS) ? A_CHUNKS : B_CHUNKS;
  localparam ROWS = 2 * RANKS;

  // Rows left after a number of 3:2 levels.
  function integer level_rows;
    input integer count;
    input integer depth;
    integer n;
    integer l;
    begin
      n = count;
      for (l = 0; l < depth; l = l + 1) begin
        n = n - n / 3;
      end
      level_rows = n;
    end
  endfunction

  function integer tree_levels;
    input integer count;
    integer n;
    begin
      tree_levels = 0;
      n = count;
      while (n > 2) begin
        n = n - n / 3;
        tree_levels = tree_levels + 1;
      end
    end
  endfunction

  function integer level_offset;
    input integer count;
    input integer depth;
    integer l;
    begin
      level_offset = 0;
      for (l = 0; l < depth; l = l + 1) begin
        level_offset = level_offset + level_rows(count, l);
      end
    end
  endfunction

  // Products two diagonals apart never overlap, so each row holds the products of one
  // rank on every diagonal of one parity.
  function integer row_of;
    input integer a_rank;
    input integer b_rank;
    integer diagonal;
    integer first;
    begin
      diagonal = a_rank + b_rank;
      first    = (diagonal > B_CHUNKS - 1) ? diagonal - (B_CHUNKS - 1) : 0;
      row_of   = 2 * (a_rank - first) + (diagonal % 2);
    end
  endfunction

  localparam LEVELS = tree_levels(ROWS);
  localparam TREE_ROWS = level_offset(ROWS, LEVELS + 1);

  // Low chunks of mul_a take part only in products that CUT leaves out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [A_CHUNKS*CHUNK_W-1:0] a_pad = {{(A_CHUNKS * CHUNK_W - A_W) {1'b0}}, mul_a};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [B_CHUNKS*CHUNK_W-1:0] b_pad = {{(B_CHUNKS * CHUNK_W - B_W) {1'b0}}, mul_b};

  // PARTIAL PRODUCTS
  wire [PRODUCTS*PP_W-1:0] products;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < A_CHUNKS; i = i + 1) begin : g_a
      for (j = 0; j < B_CHUNKS; j = j + 1) begin : g_b
        if (i + j >= CUT) begin : g_keep
          reg [PP_W-1:0] product;

          always @(posedge clk) begin
            product <= a_pad[i*CHUNK_W+:CHUNK_W] * b_pad[j*CHUNK_W+:CHUNK_W];
          end

          assign products[(i*B_CHUNKS+j)*PP_W+:PP_W] = product;
        end else begin : g_drop
          assign products[(i*B_CHUNKS+j)*PP_W+:PP_W] = {PP_W{1'b0}};
        end
      end
    end
  endgenerate

  // ROW PACKING
  reg     [ROWS*ROW_W-1:0] rows;
  integer                  row_i;
  integer                  row_j;

  always @* begin
    rows = {(ROWS * ROW_W) {1'b0}};
    for (row_i = 0; row_i < A_CHUNKS; row_i = row_i + 1) begin
      for (row_j = 0; row_j < B_CHUNKS; row_j = row_j + 1) begin
        if (row_i + row_j >= CUT) begin
          rows[row_of(row_i, row_j)*ROW_W+(row_i+row_j)*CHUNK_W+:PP_W] =
              products[(row_i*B_CHUNKS+row_j)*PP_W+:PP_W];
        end
      end
    end
  end

  // COMPRESSOR TREE
  // Rows are padded to whole chunks above the product width.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TREE_ROWS*ROW_W-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tree[ROWS*ROW_W-1:0] = rows;

  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam N = level_rows(ROWS, level);
      localparam IN = level_offset(ROWS, level);
      localparam OUT = level_offset(ROWS, level + 1);

      for (group = 0; group < N / 3; group = group + 1) begin : g_csa
        wire [ROW_W-1:0] x = tree[(IN+3*group)*ROW_W+:ROW_W];
        wire [ROW_W-1:0] y = tree[(IN+3*group+1)*ROW_W+:ROW_W];
        wire [ROW_W-1:0] z = tree[(IN+3*group+2)*ROW_W+:ROW_W];
        // The top carry leaves the padded row.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [ROW_W-1:0] majority = (x & y) | (x & z) | (y & z);
        /* verilator lint_on UNUSEDSIGNAL */

        assign tree[(OUT+2*group)*ROW_W+:ROW_W]   = x ^ y ^ z;
        assign tree[(OUT+2*group+1)*ROW_W+:ROW_W] = {majority[ROW_W-2:0], 1'b0};
      end

      for (group = 0; group < N % 3; group = group + 1) begin : g_pass
        assign tree[(OUT+2*(N/3)+group)*ROW_W+:ROW_W] = tree[(IN+3*(N/3)+group)*ROW_W+:ROW_W];
      end
    end
  endgenerate

  // CARRY-SAVE RESULT
  localparam LAST = level_offset(ROWS, LEVELS);

  always @(posedge clk) begin
    mul_sum   <= tree[LAST*ROW_W+:PROD_W];
    mul_carry <= tree[(LAST+1)*ROW_W+:PROD_W];
  end

endmodule

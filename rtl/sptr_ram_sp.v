// One-port RAM wrapper with registered read data.
module sptr_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  localparam FLOP_BITS_MAX = 4096;

  // MACRO CHOICE
  // Each candidate is costed by its outline with the placement halo, and the cheapest tiling
  // wins, fewer macros first on a tie.
  localparam MACRO_COUNT = 9;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0:       macro_depth = 2048;
        1:       macro_depth = 256;
        2:       macro_depth = 64;
        3:       macro_depth = 256;
        4:       macro_depth = 256;
        5:       macro_depth = 128;
        6:       macro_depth = 64;
        7:       macro_depth = 64;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0:       macro_width = 39;
        1:       macro_width = 256;
        2:       macro_width = 256;
        3:       macro_width = 32;
        4:       macro_width = 34;
        5:       macro_width = 64;
        6:       macro_width = 21;
        7:       macro_width = 25;
        default: macro_width = 28;
      endcase
    end
  endfunction

  function integer macro_area;  // square micrometres with a 2 um halo
    input integer kind;
    begin
      case (kind)
        0:       macro_area = 4151;
        1:       macro_area = 3278;
        2:       macro_area = 1892;
        3:       macro_area = 569;
        4:       macro_area = 595;
        5:       macro_area = 530;
        6:       macro_area = 145;
        7:       macro_area = 171;
        default: macro_area = 186;
      endcase
    end
  endfunction

  function integer macro_pick;
    input integer depth;
    input integer width;
    integer kind;
    integer tiles;
    integer cost;
    integer best_cost;
    integer best_tiles;
    begin
      macro_pick = 0;
      best_cost  = 0;
      best_tiles = 0;
      for (kind = 0; kind < MACRO_COUNT; kind = kind + 1) begin
        tiles = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((width + macro_width(kind) - 1) / macro_width(kind));
        cost = tiles * macro_area(kind);
        if (kind == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
          macro_pick = kind;
          best_cost  = cost;
          best_tiles = tiles;
        end
      end
    end
  endfunction

  generate
    if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
      // FLOP ARRAY
      reg [WIDTH-1:0] mem     [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macros
      // MACRO TILES
      localparam KIND = macro_pick(DEPTH, WIDTH);
      localparam M_DEPTH = macro_depth(KIND);
      localparam M_WIDTH = macro_width(KIND);
      localparam M_AW = $clog2(M_DEPTH);
      localparam ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam FULL_AW = M_AW + ROW_AW;
      localparam ROW_W = COLS * M_WIDTH;
      localparam ROW_SLOTS = 1 << ROW_AW;

      wire [        FULL_AW-1:0] addr_full;
      wire [          ROW_W-1:0] wdata_row;
      wire [ROW_SLOTS*ROW_W-1:0] rdata_rows;
      wire [         ROW_AW-1:0] row;
      reg  [         ROW_AW-1:0] row_q;

      if (FULL_AW > AW) begin : g_addr_pad
        assign addr_full = {{(FULL_AW - AW) {1'b0}}, addr};
      end else begin : g_addr
        assign addr_full = addr;
      end

      if (ROW_W > WIDTH) begin : g_data_pad
        assign wdata_row = {{(ROW_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_data
        assign wdata_row = wdata;
      end

      assign row = addr_full[M_AW+:ROW_AW];

      always @(posedge clk) begin
        if (en && !we) begin
          row_q <= row;
        end
      end

      assign rdata = rdata_rows[row_q*ROW_W+:WIDTH];

      // Row slots past the last row read as zero, so the row select never passes the end.
      if (ROW_SLOTS > ROWS) begin : g_row_pad
        assign rdata_rows[ROW_SLOTS*ROW_W-1:ROWS*ROW_W] = {((ROW_SLOTS - ROWS) * ROW_W) {1'b0}};
      end

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_AW-1:0] ROW_ID = row_index;
        wire row_ce;

        assign row_ce = en && (row == ROW_ID);

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          wire [M_AW-1:0]    m_addr;
          wire [M_WIDTH-1:0] m_wdata;
          wire [M_WIDTH-1:0] m_rdata;

          assign m_addr = addr_full[M_AW-1:0];
          assign m_wdata = wdata_row[col_index*M_WIDTH+:M_WIDTH];
          assign rdata_rows[row_index*ROW_W+col_index*M_WIDTH+:M_WIDTH] = m_rdata;

          if (KIND == 0) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end else if (KIND == 1) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end else if (KIND == 2) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end else if (KIND == 3) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end else if (KIND == 4) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end else if (KIND == 5) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end else if (KIND == 6) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end else if (KIND == 7) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end else begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(m_addr),
                .wd_in  (m_wdata),
                .rd_out (m_rdata)
            );
          end
        end
      end
    end
  endgenerate
`else
  // STORAGE
  reg [WIDTH-1:0] mem     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
    if (en && !we) begin
      rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;

  // POWER-UP CONTENTS
  integer init_index;
  integer init_bit;
  // Only bit 0 of each random word is taken, one bit at a time for any width.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] init_random;
  /* verilator lint_on UNUSEDSIGNAL */
  initial begin
    for (init_index = 0; init_index < DEPTH; init_index = init_index + 1) begin
      for (init_bit = 0; init_bit < WIDTH; init_bit = init_bit + 1) begin
        init_random               = $unsigned($random);
        mem[init_index][init_bit] = init_random[0];
      end
    end
  end
`endif

endmodule

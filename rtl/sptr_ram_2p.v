// Two-port RAM wrapper, one write and one read port, registered read data.
module sptr_ram_2p #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS
  localparam FLOP_BITS_MAX = 4096;

  // MACRO CHOICE
  // Each candidate is costed by its outline with the placement halo, and the cheapest tiling
  // wins, fewer macros first on a tie.
  localparam MACRO_COUNT = 3;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0:       macro_depth = 128;
        1:       macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0:       macro_width = 64;
        1:       macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_area;  // square micrometres with a 2 um halo
    input integer kind;
    begin
      case (kind)
        0:       macro_area = 465;
        1:       macro_area = 396;
        default: macro_area = 210;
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
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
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

      wire [        FULL_AW-1:0] wr_addr_full;
      wire [        FULL_AW-1:0] rd_addr_full;
      wire [          ROW_W-1:0] wr_data_row;
      wire [ROW_SLOTS*ROW_W-1:0] rd_data_rows;
      wire [         ROW_AW-1:0] wr_row;
      wire [         ROW_AW-1:0] rd_row;
      reg  [         ROW_AW-1:0] rd_row_q;

      if (FULL_AW > AW) begin : g_addr_pad
        assign wr_addr_full = {{(FULL_AW - AW) {1'b0}}, wr_addr};
        assign rd_addr_full = {{(FULL_AW - AW) {1'b0}}, rd_addr};
      end else begin : g_addr
        assign wr_addr_full = wr_addr;
        assign rd_addr_full = rd_addr;
      end

      if (ROW_W > WIDTH) begin : g_data_pad
        assign wr_data_row = {{(ROW_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data
        assign wr_data_row = wr_data;
      end

      assign wr_row = wr_addr_full[M_AW+:ROW_AW];
      assign rd_row = rd_addr_full[M_AW+:ROW_AW];

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = rd_data_rows[rd_row_q*ROW_W+:WIDTH];

      // Row slots past the last row read as zero, so the row select never passes the end.
      if (ROW_SLOTS > ROWS) begin : g_row_pad
        assign rd_data_rows[ROW_SLOTS*ROW_W-1:ROWS*ROW_W] = {((ROW_SLOTS - ROWS) * ROW_W) {1'b0}};
      end

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_AW-1:0] ROW_ID = row_index;
        wire row_wen;
        wire row_ren;

        assign row_wen = wr_en && (wr_row == ROW_ID);
        assign row_ren = rd_en && (rd_row == ROW_ID);

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          wire [M_WIDTH-1:0] m_wdata;
          wire [M_WIDTH-1:0] m_rdata;

          assign m_wdata = wr_data_row[col_index*M_WIDTH+:M_WIDTH];
          assign rd_data_rows[row_index*ROW_W+col_index*M_WIDTH+:M_WIDTH] = m_rdata;

          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (rd_addr_full[M_AW-1:0]),
                .rdata_out(m_rdata),
                .wen_in   (row_wen),
                .waddr_in (wr_addr_full[M_AW-1:0]),
                .wdata_in (m_wdata),
                .wmask_in ({M_WIDTH{1'b1}})
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (rd_addr_full[M_AW-1:0]),
                .rdata_out(m_rdata),
                .wen_in   (row_wen),
                .waddr_in (wr_addr_full[M_AW-1:0]),
                .wdata_in (m_wdata),
                .wmask_in ({M_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (rd_addr_full[M_AW-1:0]),
                .rdata_out(m_rdata),
                .wen_in   (row_wen),
                .waddr_in (wr_addr_full[M_AW-1:0]),
                .wdata_in (m_wdata),
                .wmask_in ({M_WIDTH{1'b1}})
            );
          end
        end
      end
    end
  endgenerate
`else
  // STORAGE
  reg [WIDTH-1:0] mem       [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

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

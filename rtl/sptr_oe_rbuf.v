// Receive buffer RAM with byte parity, written by the parser and read by delivery in turn.
module sptr_oe_rbuf #(
    parameter RBUF_AW = 10
) (
    input wire clk,
    input wire rst_n,

    output reg rbuf_wr_phase,

    input wire               rbuf_wr_en,
    input wire [RBUF_AW-1:0] rbuf_wr_addr,
    input wire [      127:0] rbuf_wr_data,

    input  wire               rbuf_rd_en,
    input  wire [RBUF_AW-1:0] rbuf_rd_addr,
    output wire [      127:0] rbuf_rd_data,
    output wire [       15:0] rbuf_rd_par_err
);

  `include "sptr_oe_defs.vh"

  // PHASE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_wr_phase <= 1'b1;
    end else begin
      rbuf_wr_phase <= ~rbuf_wr_phase;
    end
  end

  // PARITY
  localparam RAM_W = OE_WORD_W + OE_WORD_PAR_W;
  wire [OE_WORD_PAR_W-1:0] wr_par;
  wire [        RAM_W-1:0] ram_rdata;

  genvar lane;
  generate
    for (lane = 0; lane < OE_WORD_BYTES; lane = lane + 1) begin : g_par
      assign wr_par[lane] = ^rbuf_wr_data[8*lane+:8];
      assign rbuf_rd_par_err[lane] = ^{ram_rdata[8*lane+:8], ram_rdata[OE_WORD_W+lane]};
    end
  endgenerate

  assign rbuf_rd_data = ram_rdata[OE_WORD_W-1:0];

  // RAM
  wire               ram_en;
  wire [RBUF_AW-1:0] ram_addr;

  assign ram_en   = rbuf_wr_phase ? rbuf_wr_en : rbuf_rd_en;
  assign ram_addr = rbuf_wr_phase ? rbuf_wr_addr : rbuf_rd_addr;

  sptr_ram_sp #(
      .DEPTH(1 << RBUF_AW),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (rbuf_wr_phase),
      .addr (ram_addr),
      .wdata({wr_par, rbuf_wr_data}),
      .rdata(ram_rdata)
  );

endmodule

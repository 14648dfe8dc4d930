// Send buffer: one-port RAM shared by intake writes and framer reads in alternate phases.
module sptr_oe_sbuf #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8
) (
    input wire clk,
    input wire rst_n,

    output wire sbuf_wr_phase,
    output wire sbuf_txin_grant,

    input wire                       txin_sbuf_we,
    input wire [SESS_AW+SBUF_AW-1:0] txin_sbuf_addr,
    input wire [              127:0] txin_sbuf_wdata,

    input wire                       frm_sbuf_re,
    input wire [SESS_AW+SBUF_AW-1:0] frm_sbuf_addr,

    output reg         sbuf_rd_valid,
    output reg [127:0] sbuf_rd_data,
    output reg [ 15:0] sbuf_rd_perr
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_regs.vh"

  localparam ADDR_W = SESS_AW + SBUF_AW;
  localparam DEPTH = 1 << ADDR_W;
  localparam RAM_W = OE_WORD_W + OE_WORD_PAR_W;

  // PHASE
  reg phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // The intake also takes a read phase that the framer leaves unused, so a run of one-beat
  // messages drains its words faster than one per two cycles.
  assign sbuf_wr_phase   = !phase_q;
  assign sbuf_txin_grant = !phase_q || !frm_sbuf_re;

  // PORT CHOICE
  wire                        read_now;
  wire                        write_now;
  wire    [       ADDR_W-1:0] ram_addr;
  wire    [        RAM_W-1:0] ram_wdata;
  wire    [        RAM_W-1:0] ram_rdata;
  reg     [OE_WORD_PAR_W-1:0] wr_parity;
  integer                     lane;

  assign read_now  = phase_q && frm_sbuf_re;
  assign write_now = txin_sbuf_we && sbuf_txin_grant;
  assign ram_addr  = read_now ? frm_sbuf_addr : txin_sbuf_addr;

  always @(*) begin
    for (lane = 0; lane < OE_WORD_PAR_W; lane = lane + 1) begin
      wr_parity[lane] = ^txin_sbuf_wdata[8*lane+:8];
    end
  end

  assign ram_wdata = {wr_parity, txin_sbuf_wdata};

  sptr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .en   (read_now || write_now),
      .we   (!read_now),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ RETURN
  reg                     read_q;
  reg [OE_WORD_PAR_W-1:0] rd_perr_next;

  always @(*) begin
    for (lane = 0; lane < OE_WORD_PAR_W; lane = lane + 1) begin
      rd_perr_next[lane] = (^ram_rdata[8*lane+:8]) != ram_rdata[OE_WORD_W+lane];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= 1'b0;
      sbuf_rd_valid <= 1'b0;
    end else begin
      read_q        <= read_now;
      sbuf_rd_valid <= read_q;
    end
  end

  always @(posedge clk) begin
    if (read_q) begin
      sbuf_rd_data <= ram_rdata[OE_WORD_W-1:0];
      sbuf_rd_perr <= rd_perr_next;
    end
  end

endmodule

// One configuration table with its parity, sweep writes and software port.
module sptr_tbl_bank #(
    parameter AW       = 10,
    parameter W        = 65,
    parameter SW_DELAY = 0
) (
    input wire clk,
    input wire rst_n,

    input wire          sweep_wr,
    input wire [AW-1:0] sweep_addr,
    input wire          sw_enable,

    input wire          lkp_rd,
    input wire [AW-1:0] lkp_addr,

    input  wire          xlkp_req,
    input  wire [AW-1:0] xlkp_addr,
    output reg           xlkp_load,
    output wire [ W-1:0] xlkp_data,
    output wire          xlkp_perr,

    input  wire          sw_req,
    input  wire          sw_rdbk,
    input  wire [AW-1:0] sw_addr,
    input  wire [ W-1:0] sw_wdata,
    input  wire          sw_inject,
    output reg           sw_done,
    output reg  [ W-1:0] sw_rdata,
    output reg           sw_rperr,

    output wire [W-1:0] rd_data,
    output wire         rd_perr,
    output reg          rd_lkp,
    output reg          rd_sw
);

  // ARBITRATION
  // Order lookups take the RAM first, report lookups next, then the sweep and software last.
  reg           sw_issued;
  reg           rd_lkp_pend;
  reg           rd_sw_pend;
  reg  [   W:0] ram_rdata_hold;
  reg           x_wait;
  reg  [AW-1:0] x_addr_hold;
  wire          x_go;
  wire [AW-1:0] x_addr;
  wire          sw_aged;
  wire          sw_go;
  wire          ram_en;
  wire          ram_we;
  wire [AW-1:0] ram_addr;
  wire [   W:0] ram_wdata;
  wire [   W:0] ram_rdata;

  assign x_go = (xlkp_req | x_wait) & ~lkp_rd;
  assign x_addr = x_wait ? x_addr_hold : xlkp_addr;
  assign sw_go = sw_req & sw_aged & ~sw_issued & sw_enable & ~lkp_rd & ~x_go & ~sweep_wr;
  assign ram_en = lkp_rd | x_go | sweep_wr | sw_go;
  assign ram_we = ~lkp_rd & ~x_go & (sweep_wr | (sw_go & ~sw_rdbk));
  assign ram_addr = lkp_rd ? lkp_addr : (x_go ? x_addr : (sweep_wr ? sweep_addr : sw_addr));
  assign ram_wdata = sweep_wr ? {(W + 1) {1'b0}} : {(^sw_wdata) ^ sw_inject, sw_wdata};

  // STORAGE
  sptr_ram_sp #(
      .DEPTH(1 << AW),
      .WIDTH(W + 1)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // REPORT LOOKUP
  // Order lookups never come in two cycles running, so a displaced report lookup waits one
  // cycle at most. Its word goes straight from the RAM to its own register, which keeps the
  // report's latency at three cycles and leaves the order results alone.
  reg [W:0] x_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_wait    <= 1'b0;
      xlkp_load <= 1'b0;
    end else begin
      x_wait    <= (xlkp_req | x_wait) & lkp_rd;
      xlkp_load <= x_go;
    end
  end

  always @(posedge clk) begin
    if (xlkp_req) begin
      x_addr_hold <= xlkp_addr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_word <= {(W + 1) {1'b0}};
    end else if (xlkp_load) begin
      x_word <= ram_rdata;
    end
  end

  assign xlkp_data = x_word[W-1:0];
  assign xlkp_perr = ^x_word;

  // REQUEST AGE
  // A request may wait SW_DELAY cycles before it takes the RAM, so that lookups issued before
  // the command have made their later reads of this table first.
  generate
    if (SW_DELAY == 0) begin : g_no_delay
      assign sw_aged = 1'b1;
    end else begin : g_delay
      localparam AGE_W = 3;
      localparam [AGE_W-1:0] AGE_READY = SW_DELAY;
      reg [AGE_W-1:0] sw_age;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sw_age <= {AGE_W{1'b0}};
        end else if (!sw_req) begin
          sw_age <= {AGE_W{1'b0}};
        end else if (sw_age != AGE_READY) begin
          sw_age <= sw_age + 1'b1;
        end
      end

      assign sw_aged = sw_age == AGE_READY;
    end
  endgenerate

  // SOFTWARE REQUEST STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_issued <= 1'b0;
    end else if (sw_go) begin
      sw_issued <= 1'b1;
    end else if (sw_done) begin
      sw_issued <= 1'b0;
    end
  end

  // READ CAPTURE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lkp_pend <= 1'b0;
      rd_sw_pend  <= 1'b0;
      rd_lkp      <= 1'b0;
      rd_sw       <= 1'b0;
    end else begin
      rd_lkp_pend <= lkp_rd;
      rd_sw_pend  <= sw_go & sw_rdbk;
      rd_lkp      <= rd_lkp_pend;
      rd_sw       <= rd_sw_pend;
    end
  end

  always @(posedge clk) begin
    if (rd_lkp_pend || rd_sw_pend) begin
      ram_rdata_hold <= ram_rdata;
    end
  end

  assign rd_data = ram_rdata_hold[W-1:0];

  assign rd_perr = ^ram_rdata_hold;

  // SOFTWARE RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_done  <= 1'b0;
      sw_rdata <= {W{1'b0}};
      sw_rperr <= 1'b0;
    end else begin
      sw_done <= (sw_go & ~sw_rdbk) | rd_sw;
      if (rd_sw) begin
        sw_rdata <= rd_data;
        sw_rperr <= rd_perr;
      end
    end
  end

endmodule

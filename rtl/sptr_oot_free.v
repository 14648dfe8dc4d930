// Free-handle list, a FIFO in a one-port RAM with a two-entry prefetch.
module sptr_oot_free (
    clk,
    rst_n,
    sweep_wr,
    sweep_addr,
    sweep_last,
    push,
    push_handle,
    inject,
    inject_used,
    take,
    entry_lost,
    head_valid,
    head_perr,
    head_handle,
    free_count,
    lost_count,
    overflow,
    perr_valid,
    perr_index
);

  parameter HANDLE_AW = 14;

  // The include files describe every format, and this unit uses only part of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 1 << HANDLE_AW;
  localparam COUNT_W = HANDLE_AW + 1;
  localparam LOST_W = 15;  // XLOST field; reports can count a handle more than once
  localparam WORD_W = FREE_W + 1;  // parity on top
  localparam PF_LEVEL_W = 2;  // 0 to FREE_PREFETCH
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH;
  localparam [PF_LEVEL_W-1:0] PF_FULL = FREE_PREFETCH;

  input wire clk;
  input wire rst_n;

  // SWEEP
  input wire sweep_wr;
  input wire [HANDLE_AW-1:0] sweep_addr;
  input wire sweep_last;

  // RETURNED HANDLES
  input wire push;
  input wire [HANDLE_W-1:0] push_handle;
  input wire inject;
  output reg inject_used;

  // HEAD
  input wire take;
  input wire entry_lost;  // a handle lost outside the list, counted with the list's own
  output wire head_valid;
  output wire head_perr;
  output wire [HANDLE_W-1:0] head_handle;

  // STATUS
  output wire [COUNT_W-1:0] free_count;
  output reg [LOST_W-1:0] lost_count;
  output reg overflow;
  output reg perr_valid;
  output reg [HANDLE_AW-1:0] perr_index;

  // PREFETCH ENTRIES, entry 0 is the head
  reg  [    FREE_W-1:0] pf_handle  [0:FREE_PREFETCH-1];
  reg                   pf_perr    [0:FREE_PREFETCH-1];
  reg  [ HANDLE_AW-1:0] pf_pos     [0:FREE_PREFETCH-1];

  // COUNTS AND POINTERS
  // total counts every handle in the list: RAM part, read in flight and prefetch.
  reg  [ HANDLE_AW-1:0] head_ptr;
  reg  [ HANDLE_AW-1:0] tail_ptr;
  reg  [   COUNT_W-1:0] ram_count;
  reg  [   COUNT_W-1:0] total;
  reg                   rd_pend;
  reg  [ HANDLE_AW-1:0] rd_pos;
  reg  [PF_LEVEL_W-1:0] pf_level;
  wire                  push_wr;
  wire                  push_full;
  wire                  pop;
  wire                  rd;
  wire [PF_LEVEL_W-1:0] pf_claimed;

  assign push_full  = total == FULL_COUNT;
  assign push_wr    = push & ~push_full;
  assign pop        = take & head_valid;
  assign pf_claimed = pf_level + {{(PF_LEVEL_W - 1) {1'b0}}, rd_pend};
  assign rd         = ~sweep_wr & ~push_wr & (ram_count != 0) & (pf_claimed < PF_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr    <= {HANDLE_AW{1'b0}};
      tail_ptr    <= {HANDLE_AW{1'b0}};
      ram_count   <= {COUNT_W{1'b0}};
      total       <= {COUNT_W{1'b0}};
      rd_pend     <= 1'b0;
      rd_pos      <= {HANDLE_AW{1'b0}};
      lost_count  <= {LOST_W{1'b0}};
      overflow    <= 1'b0;
      inject_used <= 1'b0;
      perr_valid  <= 1'b0;
      perr_index  <= {HANDLE_AW{1'b0}};
    end else begin
      if (sweep_wr && sweep_last) begin
        ram_count <= FULL_COUNT;
        total     <= FULL_COUNT;
      end else begin
        ram_count <= ram_count + {{(COUNT_W - 1) {1'b0}}, push_wr} - {{(COUNT_W - 1) {1'b0}}, rd};
        total <= total + {{(COUNT_W - 1) {1'b0}}, push_wr} - {{(COUNT_W - 1) {1'b0}}, pop};
      end
      if (push_wr) begin
        tail_ptr <= tail_ptr + 1'b1;
      end
      if (rd) begin
        head_ptr <= head_ptr + 1'b1;
        rd_pos   <= head_ptr;
      end
      rd_pend     <= rd;
      inject_used <= push_wr & inject;
      if (push && push_full) begin
        overflow <= 1'b1;
      end
      lost_count <= lost_count + {{(LOST_W - 1) {1'b0}}, pop & head_perr} +
          {{(LOST_W - 1) {1'b0}}, entry_lost};
      perr_valid <= pop & head_perr;
      if (pop) begin
        perr_index <= pf_pos[0];
      end
    end
  end

  // STORAGE
  // The sweep stores handle i at word i, which leaves the list full in ascending order.
  wire [   FREE_W-1:0] sweep_handle;
  wire [   FREE_W-1:0] wr_handle;
  wire                 ram_en;
  wire [HANDLE_AW-1:0] ram_addr;
  wire [   WORD_W-1:0] ram_wdata;
  wire [   WORD_W-1:0] ram_rdata;

  generate
    if (FREE_W > HANDLE_AW) begin : g_sweep_pad
      assign sweep_handle = {{(FREE_W - HANDLE_AW) {1'b0}}, sweep_addr};
    end else begin : g_sweep_full
      assign sweep_handle = sweep_addr;
    end
  endgenerate

  assign wr_handle = sweep_wr ? sweep_handle : push_handle;
  assign ram_en = sweep_wr | push_wr | rd;
  assign ram_addr = sweep_wr ? sweep_addr : (push_wr ? tail_ptr : head_ptr);
  assign ram_wdata = {(^wr_handle) ^ (push_wr & inject), wr_handle};

  sptr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (sweep_wr | push_wr),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // PREFETCH
  // An arrival takes the slot left after this cycle's pop.
  wire [PF_LEVEL_W-1:0] arrive_slot;
  wire                  arrive_perr;

  assign arrive_slot = pf_level - {{(PF_LEVEL_W - 1) {1'b0}}, pop};
  assign arrive_perr = ^ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_level <= {PF_LEVEL_W{1'b0}};
    end else begin
      pf_level <= pf_level + {{(PF_LEVEL_W - 1) {1'b0}}, rd_pend} -
          {{(PF_LEVEL_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_handle[0] <= {FREE_W{1'b0}};
      pf_perr[0]   <= 1'b0;
      pf_pos[0]    <= {HANDLE_AW{1'b0}};
      pf_handle[1] <= {FREE_W{1'b0}};
      pf_perr[1]   <= 1'b0;
      pf_pos[1]    <= {HANDLE_AW{1'b0}};
    end else begin
      if (rd_pend && arrive_slot == 0) begin
        pf_handle[0] <= ram_rdata[FREE_W-1:0];
        pf_perr[0]   <= arrive_perr;
        pf_pos[0]    <= rd_pos;
      end else if (pop) begin
        pf_handle[0] <= pf_handle[1];
        pf_perr[0]   <= pf_perr[1];
        pf_pos[0]    <= pf_pos[1];
      end
      if (rd_pend && arrive_slot == 1) begin
        pf_handle[1] <= ram_rdata[FREE_W-1:0];
        pf_perr[1]   <= arrive_perr;
        pf_pos[1]    <= rd_pos;
      end
    end
  end

  assign head_valid  = pf_level != 0;
  // Entry 0 keeps its last values when the prefetch empties, so its parity flag is gated to
  // keep an empty list from looking like a corrupt head.
  assign head_perr   = head_valid & pf_perr[0];
  assign head_handle = pf_handle[0];
  assign free_count  = total;

endmodule

// Descriptor reclaimer: frees each session's resolved descriptors in ring order.
module sptr_oe_ctl_rcl #(
    parameter SESS_AW = 4,
    parameter DESC_AW = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [((DESC_AW+1)<<SESS_AW)-1:0] frm_res_count,
    input wire [         (32<<SESS_AW)-1:0] ctl_snd_una,

    output wire                       rcl_fate_rd,
    output wire [SESS_AW+DESC_AW-1:0] rcl_fate_addr,
    input  wire [               42:0] fate_rd_data,

    output reg       rcl_free,
    output reg [3:0] rcl_free_sess,
    output reg [5:0] rcl_free_words
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam CNT_W = DESC_AW + 1;  // ring position with a lap bit
  localparam FATE_SEQ_LSB = 0;
  localparam FATE_LEN_LSB = 32;
  localparam FATE_SENT_BIT = 42;
  localparam [SESS_AW-1:0] SESS_LAST = NS - 1;
  localparam [SESS_AW-1:0] SESS_ONE = 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  function [3:0] sess_port;
    input [SESS_AW-1:0] sess;
    begin
      sess_port = 4'd0;
      sess_port[SESS_AW-1:0] = sess;
    end
  endfunction

  // HEADS
  reg  [CNT_W*NS-1:0] head_q;
  wire [   CNT_W-1:0] head_arr                                    [0:NS-1];
  wire [   CNT_W-1:0] res_arr                                     [0:NS-1];
  wire [        31:0] una_arr                                     [0:NS-1];
  wire [      NS-1:0] head_step;

  // SCAN
  // Sessions are visited in turn. A session whose head is already on its way through the read
  // is passed over, so no descriptor is read twice.
  reg  [ SESS_AW-1:0] scan_q;
  wire [   CNT_W-1:0] scan_head;
  wire [   CNT_W-1:0] scan_res;
  wire                scan_busy;
  wire                scan_hit;
  reg                 rd_q;
  reg  [ SESS_AW-1:0] rd_sess_q;
  reg                 cmp_q;
  reg  [ SESS_AW-1:0] cmp_sess_q;
  reg                 cmp_dead_q;
  reg  [        31:0] cmp_end_q;
  reg  [        31:0] cmp_una_q;
  reg  [         5:0] cmp_words_q;
  wire                cmp_free;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        31:0] cmp_gap;  // only its sign is the comparison
  /* verilator lint_on UNUSEDSIGNAL */

  assign scan_head = head_arr[scan_q];
  assign scan_res = res_arr[scan_q];
  assign scan_busy = (rd_q && rd_sess_q == scan_q) || (cmp_q && cmp_sess_q == scan_q);
  assign scan_hit = scan_head != scan_res && !scan_busy;

  assign rcl_fate_rd = scan_hit;
  assign rcl_fate_addr = {scan_q, scan_head[DESC_AW-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= {SESS_AW{1'b0}};
      rd_q   <= 1'b0;
    end else begin
      scan_q <= (scan_q == SESS_LAST) ? {SESS_AW{1'b0}} : scan_q + SESS_ONE;
      rd_q   <= scan_hit;
    end
  end

  always @(posedge clk) begin
    rd_sess_q <= scan_q;
  end

  // FATE
  // The end of the segment is formed from the RAM data and compared with snd_una a cycle
  // later, one carry chain per stage.
  wire [31:0] fate_seq;
  wire [ 9:0] fate_len;
  wire        fate_sent;

  assign fate_seq  = fate_rd_data[FATE_SEQ_LSB+:32];
  assign fate_len  = fate_rd_data[FATE_LEN_LSB+:OE_LEN_W];
  assign fate_sent = fate_rd_data[FATE_SENT_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_q <= 1'b0;
    end else begin
      cmp_q <= rd_q;
    end
  end

  always @(posedge clk) begin
    cmp_sess_q  <= rd_sess_q;
    cmp_dead_q  <= !fate_sent;
    cmp_end_q   <= fate_seq + {22'd0, fate_len};
    cmp_una_q   <= una_arr[rd_sess_q];
    cmp_words_q <= fate_len[9:4] + {5'd0, fate_len[3:0] != 4'd0};
  end

  // The segment is wholly acknowledged when snd_una is at or past its end, modulo 2^32.
  assign cmp_gap  = cmp_una_q - cmp_end_q;
  assign cmp_free = cmp_q && (cmp_dead_q || !cmp_gap[31]);

  // FREE
  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_head
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      assign head_step[sess_index] = cmp_free && cmp_sess_q == SESS_ID;
      assign head_arr[sess_index]  = head_q[CNT_W*sess_index+:CNT_W];
      assign res_arr[sess_index]   = frm_res_count[CNT_W*sess_index+:CNT_W];
      assign una_arr[sess_index]   = ctl_snd_una[32*sess_index+:32];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q[CNT_W*sess_index+:CNT_W] <= {CNT_W{1'b0}};
        end else if (head_step[sess_index]) begin
          head_q[CNT_W*sess_index+:CNT_W] <= head_q[CNT_W*sess_index+:CNT_W] + CNT_ONE;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcl_free <= 1'b0;
    end else begin
      rcl_free <= cmp_free;
    end
  end

  always @(posedge clk) begin
    rcl_free_sess  <= sess_port(cmp_sess_q);
    rcl_free_words <= cmp_words_q;
  end

endmodule

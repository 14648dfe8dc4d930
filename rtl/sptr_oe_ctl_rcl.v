// Descriptor reclaimer: frees each session's resolved descriptors in ring order.
module sptr_oe_ctl_rcl #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8,
    parameter DESC_AW = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [((DESC_AW+1)<<SESS_AW)-1:0] frm_res_count,
    input wire [         (32<<SESS_AW)-1:0] ctl_snd_una,
    input wire [          (4<<SESS_AW)-1:0] ctl_state,
    input wire [                       2:0] rtx_pin_valid,
    input wire [   3*(SESS_AW+DESC_AW)-1:0] rtx_pin_addr,
    input wire [    (SBUF_AW<<SESS_AW)-1:0] txin_word_tail,
    input wire [((DESC_AW+1)<<SESS_AW)-1:0] txin_desc_tail,
    input wire [          (1<<SESS_AW)-1:0] txin_ring_empty,

    output wire                       rcl_fate_rd,
    output wire [SESS_AW+DESC_AW-1:0] rcl_fate_addr,
    input  wire [               58:0] fate_rd_data,
    input  wire                       fate_rd_perr,

    output wire [((DESC_AW+1)<<SESS_AW)-1:0] rcl_head,
    output wire [    (SBUF_AW<<SESS_AW)-1:0] rcl_whead,
    output wire [          (1<<SESS_AW)-1:0] rcl_drain,
    output wire [((DESC_AW+1)<<SESS_AW)-1:0] rcl_drain_end,

    output reg       rcl_free,
    output reg [3:0] rcl_free_sess,
    output reg [5:0] rcl_free_words,

    output reg                       rcl_perr_valid,
    output reg [                3:0] rcl_perr_sess,
    output reg [SESS_AW+DESC_AW-1:0] rcl_perr_addr
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam CNT_W = DESC_AW + 1;  // ring position with a lap bit
  localparam WORDS_W = SBUF_AW + OE_MSG_WORDS_W;  // word sums at any SBUF_AW
  localparam [SESS_AW-1:0] SESS_LAST = NS - 1;
  localparam [SESS_AW-1:0] SESS_ONE = 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  `include "sptr_oe_sess_port.vh"

  // HEADS
  reg  [  CNT_W*NS-1:0] head_q;
  reg  [SBUF_AW*NS-1:0] whead_q;
  wire [     CNT_W-1:0] head_arr  [0:NS-1];
  wire [     CNT_W-1:0] res_arr   [0:NS-1];
  wire [          31:0] una_arr   [0:NS-1];
  wire [        NS-1:0] closed;
  wire [        NS-1:0] drain;
  wire [        NS-1:0] head_step;

  assign rcl_head  = head_q;
  assign rcl_whead = whead_q;

  // SCAN
  // Sessions are visited in turn. A session whose head is already on its way through the read
  // is passed over, so no descriptor is read twice.
  reg  [SESS_AW-1:0] scan_q;
  wire [  CNT_W-1:0] scan_head;
  wire [  CNT_W-1:0] scan_res;
  wire               scan_busy;
  wire               scan_hit;
  reg                rd_q;
  reg  [SESS_AW-1:0] rd_sess_q;
  reg                cmp_q;
  reg  [SESS_AW-1:0] cmp_sess_q;
  reg                cmp_dead_q;
  reg                cmp_drain_q;
  reg                cmp_perr_q;
  reg  [DESC_AW-1:0] cmp_desc_q;
  wire [        2:0] cmp_pin_hit;
  wire               cmp_pinned;
  reg  [       31:0] cmp_end_q;
  reg  [       31:0] cmp_una_q;
  reg  [        5:0] cmp_words_q;
  wire               cmp_act;
  wire               cmp_free;
  wire               cmp_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       31:0] cmp_gap;  // only its sign is the comparison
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

  assign fate_seq  = fate_rd_data[OE_FATE_SEQ_LSB+:32];
  assign fate_len  = fate_rd_data[OE_FATE_LEN_LSB+:OE_LEN_W];
  assign fate_sent = fate_rd_data[OE_FATE_SENT_BIT];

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
    cmp_drain_q <= drain[rd_sess_q];
    cmp_perr_q  <= fate_rd_perr;
    cmp_desc_q  <= head_arr[rd_sess_q][DESC_AW-1:0];
    cmp_end_q   <= fate_seq + {22'd0, fate_len};
    cmp_una_q   <= una_arr[rd_sess_q];
    cmp_words_q <= fate_len[9:4] + {5'd0, fate_len[3:0] != 4'd0};
  end

  // A descriptor pinned by the walker is kept, and read again on a later visit. A descriptor
  // that failed parity is freed without its words, which stay taken.
  genvar pin_index;
  generate
    for (pin_index = 0; pin_index < 3; pin_index = pin_index + 1) begin : g_pin
      assign cmp_pin_hit[pin_index] = rtx_pin_valid[pin_index] &&
          rtx_pin_addr[(SESS_AW+DESC_AW)*pin_index+:SESS_AW+DESC_AW] == {cmp_sess_q, cmp_desc_q};
    end
  endgenerate

  assign cmp_pinned = cmp_pin_hit != 3'd0;
  assign cmp_gap = cmp_una_q - cmp_end_q;
  assign cmp_act = cmp_q && !cmp_pinned;
  assign cmp_bad = cmp_act && cmp_perr_q;
  assign cmp_free = cmp_act && (cmp_perr_q || cmp_dead_q || cmp_drain_q || !cmp_gap[31]);

  // FREE
  // Once CLOSED, every resolved descriptor goes back, acknowledged or not, and so does every
  // descriptor taken before the open, whenever it resolves. The drain end keeps following
  // txin's tail after the open until the first reservation, because a message begun before the
  // abort can still be refused at its last beat and move the tail back.
  reg  [CNT_W*NS-1:0] drain_end_q;
  reg  [      NS-1:0] drain_q;
  reg  [      NS-1:0] follow_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ WORDS_W-1:0] cmp_words_wide;  // widened so that any SBUF_AW takes its low bits
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmp_words_wide = {{SBUF_AW{1'b0}}, cmp_words_q};
  assign rcl_drain = drain_q;
  assign rcl_drain_end = drain_end_q;

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_head
      localparam [SESS_AW-1:0] SESS_ID = sess_index;
      wire [CNT_W-1:0] drain_end;
      wire [CNT_W-1:0] desc_tail;
      wire             tail_reserved;

      assign head_step[sess_index] = cmp_free && cmp_sess_q == SESS_ID;
      assign head_arr[sess_index] = head_q[CNT_W*sess_index+:CNT_W];
      assign res_arr[sess_index] = frm_res_count[CNT_W*sess_index+:CNT_W];
      assign una_arr[sess_index] = ctl_snd_una[32*sess_index+:32];
      assign closed[sess_index] = ctl_state[4*sess_index+:4] == OE_ST_CLOSED;
      assign drain_end = drain_end_q[CNT_W*sess_index+:CNT_W];
      assign desc_tail = txin_desc_tail[CNT_W*sess_index+:CNT_W];
      assign tail_reserved = desc_tail == drain_end + CNT_ONE;
      assign drain[sess_index]     = closed[sess_index] ||
          (drain_q[sess_index] && head_arr[sess_index] != drain_end);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q[CNT_W*sess_index+:CNT_W]      <= {CNT_W{1'b0}};
          whead_q[SBUF_AW*sess_index+:SBUF_AW] <= {SBUF_AW{1'b0}};
          drain_end_q[CNT_W*sess_index+:CNT_W] <= {CNT_W{1'b0}};
          drain_q[sess_index]                  <= 1'b0;
          follow_q[sess_index]                 <= 1'b0;
        end else begin
          drain_q[sess_index] <= drain[sess_index];

          // End of the earlier incarnation
          if (closed[sess_index]) begin
            follow_q[sess_index] <= 1'b1;
          end else if (tail_reserved) begin
            follow_q[sess_index] <= 1'b0;
          end
          if (closed[sess_index] || (follow_q[sess_index] && !tail_reserved)) begin
            drain_end_q[CNT_W*sess_index+:CNT_W] <= desc_tail;
          end

          // Heads
          if (head_step[sess_index]) begin
            head_q[CNT_W*sess_index+:CNT_W] <= head_arr[sess_index] + CNT_ONE;
            if (!cmp_bad) begin
              whead_q[SBUF_AW*sess_index+:SBUF_AW] <= whead_q[SBUF_AW*sess_index+:SBUF_AW] +
                  cmp_words_wide[SBUF_AW-1:0];
            end
          end else if (txin_ring_empty[sess_index]) begin
            // With no descriptor held the word head is the intake's tail. This also brings it
            // back in line after a descriptor whose length failed parity.
            whead_q[SBUF_AW*sess_index+:SBUF_AW] <= txin_word_tail[SBUF_AW*sess_index+:SBUF_AW];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcl_free       <= 1'b0;
      rcl_perr_valid <= 1'b0;
    end else begin
      rcl_free       <= cmp_free;
      rcl_perr_valid <= cmp_bad;
    end
  end

  always @(posedge clk) begin
    rcl_free_sess  <= sess_port(cmp_sess_q);
    rcl_free_words <= cmp_bad ? 6'd0 : cmp_words_q;
    rcl_perr_sess  <= sess_port(cmp_sess_q);
    rcl_perr_addr  <= {cmp_sess_q, cmp_desc_q};
  end

endmodule

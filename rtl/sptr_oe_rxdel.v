// Received payload delivery: command FIFO, receive buffer reads, realignment and the m_rx port.
module sptr_oe_rxdel #(
    parameter RBUF_AW = 10
) (
    input wire clk,
    input wire rst_n,

    input wire               dlv_valid,
    input wire [        3:0] dlv_sess,
    input wire [RBUF_AW+3:0] dlv_from,
    input wire [       10:0] dlv_len,
    input wire [RBUF_AW-1:0] dlv_end,

    input  wire               rbuf_wr_phase,
    output wire               rbuf_rd_en,
    output wire [RBUF_AW-1:0] rbuf_rd_addr,
    input  wire [      127:0] rbuf_rd_data,
    input  wire [       15:0] rbuf_rd_par_err,
    output reg  [RBUF_AW-1:0] rbuf_head,

    output reg         m_rx_tvalid,
    input  wire        m_rx_tready,
    output reg  [63:0] m_rx_tdata,
    output reg  [ 7:0] m_rx_tkeep,
    output reg         m_rx_tlast,
    output reg  [ 3:0] m_rx_tdest,
    output reg         m_rx_tuser,

    output reg               rxdel_par_valid,
    output reg [RBUF_AW-1:0] rxdel_par_addr,
    output reg [        3:0] rxdel_par_sess
);

  `include "sptr_oe_defs.vh"

  // COMMAND LAYOUT
  // The ring holds at most one frame per four words, so the FIFO never overflows.
  localparam CMD_AW = RBUF_AW - 2;
  localparam CMD_DEPTH = 1 << CMD_AW;
  localparam LEN_W = 11;
  localparam FROM_W = RBUF_AW + 4;
  localparam CMD_END_LSB = 0;
  localparam CMD_LEN_LSB = CMD_END_LSB + RBUF_AW;
  localparam CMD_FROM_LSB = CMD_LEN_LSB + LEN_W;
  localparam CMD_SESS_LSB = CMD_FROM_LSB + FROM_W;
  localparam CMD_W = CMD_SESS_LSB + OE_SESS_W;
  localparam NWORDS_W = 8;  // words of one packet, up to 129

  // COMMAND FIFO
  reg  [   CMD_AW-1:0] cmd_wr_ptr;
  reg  [   CMD_AW-1:0] cmd_rd_ptr;
  reg  [     CMD_AW:0] cmd_stored;  // written and not yet read out of the RAM
  reg                  cmd_rd_pend;
  reg                  head_valid;
  reg  [OE_SESS_W-1:0] head_sess;
  reg  [   FROM_W-1:0] head_from;
  reg  [    LEN_W-1:0] head_len;
  reg  [  RBUF_AW-1:0] head_end;
  wire                 cmd_rd_issue;
  wire [    CMD_W-1:0] cmd_rd_data;
  wire                 cmd_take;

  assign cmd_rd_issue = (cmd_stored != {(CMD_AW + 1) {1'b0}}) & ~head_valid & ~cmd_rd_pend;

  sptr_ram_2p #(
      .DEPTH(CMD_DEPTH),
      .WIDTH(CMD_W)
  ) u_cmd_ram (
      .clk    (clk),
      .wr_en  (dlv_valid),
      .wr_addr(cmd_wr_ptr),
      .wr_data({dlv_sess, dlv_from, dlv_len, dlv_end}),
      .rd_en  (cmd_rd_issue),
      .rd_addr(cmd_rd_ptr),
      .rd_data(cmd_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wr_ptr  <= {CMD_AW{1'b0}};
      cmd_rd_ptr  <= {CMD_AW{1'b0}};
      cmd_stored  <= {(CMD_AW + 1) {1'b0}};
      cmd_rd_pend <= 1'b0;
      head_valid  <= 1'b0;
    end else begin
      if (dlv_valid) begin
        cmd_wr_ptr <= cmd_wr_ptr + 1'b1;
      end
      if (cmd_rd_issue) begin
        cmd_rd_ptr <= cmd_rd_ptr + 1'b1;
      end
      cmd_stored  <= cmd_stored + {{CMD_AW{1'b0}}, dlv_valid} - {{CMD_AW{1'b0}}, cmd_rd_issue};
      cmd_rd_pend <= cmd_rd_issue;
      if (cmd_rd_pend) begin
        head_valid <= 1'b1;
      end else if (cmd_take) begin
        head_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_rd_pend) begin
      head_sess <= cmd_rd_data[CMD_SESS_LSB+:OE_SESS_W];
      head_from <= cmd_rd_data[CMD_FROM_LSB+:FROM_W];
      head_len  <= cmd_rd_data[CMD_LEN_LSB+:LEN_W];
      head_end  <= cmd_rd_data[CMD_END_LSB+:RBUF_AW];
    end
  end

  // PACKET QUEUE
  // Packets whose reads have started, for the output side.
  localparam PQ_AW = 2;
  localparam [PQ_AW:0] PQ_DEPTH = 1 << PQ_AW;
  reg  [OE_SESS_W-1:0] pq_sess   [0:PQ_DEPTH-1];
  reg  [          3:0] pq_byte   [0:PQ_DEPTH-1];
  reg  [    LEN_W-1:0] pq_len    [0:PQ_DEPTH-1];
  reg  [    PQ_AW-1:0] pq_wr_ptr;
  reg  [    PQ_AW-1:0] pq_rd_ptr;
  reg  [      PQ_AW:0] pq_count;
  wire                 pq_push;
  wire                 pq_pop;

  // WORD FIFO
  localparam WF_AW = 2;
  localparam [WF_AW:0] WF_DEPTH = 1 << WF_AW;
  reg  [    OE_WORD_W-1:0] wf_data                            [0:WF_DEPTH-1];
  reg  [OE_WORD_PAR_W-1:0] wf_perr                            [0:WF_DEPTH-1];
  reg  [      RBUF_AW-1:0] wf_addr                            [0:WF_DEPTH-1];
  reg  [        WF_AW-1:0] wf_wr_ptr;
  reg  [        WF_AW-1:0] wf_rd_ptr;
  reg  [          WF_AW:0] wf_count;
  wire                     wf_push;
  wire [              1:0] wf_pops;

  // READ SIDE
  reg                      rd_active;
  reg  [      RBUF_AW-1:0] rd_addr;
  reg  [     NWORDS_W-1:0] rd_words;  // words still to read
  reg  [      RBUF_AW-1:0] rd_end;
  reg                      rd_pend;  // a word read last cycle
  reg  [      RBUF_AW-1:0] rd_pend_addr;
  wire                     rd_issue;
  wire                     rd_last;
  wire                     rd_free;
  wire                     head_empty;
  // The low bits of the byte span fall away in the division into words.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             11:0] head_span;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     NWORDS_W-1:0] head_words;

  assign head_empty = head_len == {LEN_W{1'b0}};
  assign head_span = {8'd0, head_from[3:0]} + {1'b0, head_len} + 12'd15;
  assign head_words = head_span[11:4];
  assign rd_issue = rd_active & ~rbuf_wr_phase & (wf_count < WF_DEPTH);
  assign rd_last = rd_issue & (rd_words == {{(NWORDS_W - 1) {1'b0}}, 1'b1});
  assign rd_free = ~rd_active | rd_last;
  assign cmd_take = head_valid & rd_free & (head_empty | (pq_count < PQ_DEPTH));
  assign pq_push = cmd_take & ~head_empty;
  assign rbuf_rd_en = rd_issue;
  assign rbuf_rd_addr = rd_addr;
  assign wf_push = rd_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active <= 1'b0;
      rd_words  <= {NWORDS_W{1'b0}};
      rd_pend   <= 1'b0;
      rbuf_head <= {RBUF_AW{1'b0}};
    end else begin
      rd_pend <= rd_issue;
      if (rd_issue) begin
        rd_words <= rd_words - 1'b1;
      end
      if (rd_last) begin
        rd_active <= 1'b0;
      end
      if (pq_push) begin
        rd_active <= 1'b1;
        rd_words  <= head_words;
      end

      // A discarded frame is freed when its command reaches the head. That can be the cycle of
      // the previous frame's last read, and the later end then wins.
      if (cmd_take && head_empty) begin
        rbuf_head <= head_end;
      end else if (rd_last) begin
        rbuf_head <= rd_end;
      end
    end
  end

  always @(posedge clk) begin
    if (pq_push) begin
      rd_addr <= head_from[FROM_W-1:4];
      rd_end  <= head_end;
    end else if (rd_issue) begin
      rd_addr <= rd_addr + 1'b1;
    end
    if (rd_issue) begin
      rd_pend_addr <= rd_addr;
    end
  end

  always @(posedge clk) begin
    if (pq_push) begin
      pq_sess[pq_wr_ptr] <= head_sess;
      pq_byte[pq_wr_ptr] <= head_from[3:0];
      pq_len[pq_wr_ptr]  <= head_len;
    end
    if (wf_push) begin
      wf_data[wf_wr_ptr] <= rbuf_rd_data;
      wf_perr[wf_wr_ptr] <= rbuf_rd_par_err;
      wf_addr[wf_wr_ptr] <= rd_pend_addr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_wr_ptr <= {PQ_AW{1'b0}};
      pq_rd_ptr <= {PQ_AW{1'b0}};
      pq_count  <= {(PQ_AW + 1) {1'b0}};
      wf_wr_ptr <= {WF_AW{1'b0}};
      wf_rd_ptr <= {WF_AW{1'b0}};
      wf_count  <= {(WF_AW + 1) {1'b0}};
    end else begin
      if (pq_push) begin
        pq_wr_ptr <= pq_wr_ptr + 1'b1;
      end
      if (pq_pop) begin
        pq_rd_ptr <= pq_rd_ptr + 1'b1;
      end
      pq_count <= pq_count + {{PQ_AW{1'b0}}, pq_push} - {{PQ_AW{1'b0}}, pq_pop};
      if (wf_push) begin
        wf_wr_ptr <= wf_wr_ptr + 1'b1;
      end
      wf_rd_ptr <= wf_rd_ptr + {{(WF_AW - 2) {1'b0}}, wf_pops};
      wf_count  <= wf_count + {{WF_AW{1'b0}}, wf_push} - {{(WF_AW - 1) {1'b0}}, wf_pops};
    end
  end

  // OUTPUT SIDE
  // Beat n of a packet starting at byte b of its first word takes bytes b + 8n onwards, so the
  // offset in the word alternates between b and b + 8 and a beat spans at most two words.
  reg              out_started;
  reg  [      3:0] out_shift_r;
  reg  [LEN_W-1:0] out_left_r;
  wire [      3:0] out_shift;
  wire [LEN_W-1:0] out_left;
  wire [      3:0] out_bytes;
  wire             out_last;
  wire             out_two;
  wire             out_ready;
  wire             out_one_word;
  wire             out_load;
  wire [WF_AW-1:0] wf_next_ptr;
  wire [      7:0] out_keep;
  wire [      7:0] out_perr;
  wire [     63:0] out_data;
  wire [     31:0] out_perr_pair;
  wire [    255:0] out_pair;
  wire [      7:0] out_from_lo;  // beat lanes taken from the first word
  wire [      4:0] out_span;

  assign out_shift = out_started ? out_shift_r : pq_byte[pq_rd_ptr];
  assign out_left = out_started ? out_left_r : pq_len[pq_rd_ptr];
  assign out_last = out_left <= 11'd8;
  assign out_bytes = out_last ? out_left[3:0] : 4'd8;
  assign out_span = {1'b0, out_shift} + {1'b0, out_bytes};
  assign out_two = out_span > 5'd16;
  assign wf_next_ptr = wf_rd_ptr + 1'b1;
  // A packet of two words or more starts once two are here. Reads then stay ahead of a beat
  // per cycle, because word j arrives 2j cycles after the first.
  assign out_one_word = ({8'd0, pq_byte[pq_rd_ptr]} + {1'b0, pq_len[pq_rd_ptr]}) <= 12'd16;
  assign out_ready = (pq_count != {(PQ_AW + 1) {1'b0}}) &
      (wf_count >= ((out_two | (~out_started & ~out_one_word)) ? 3'd2 : 3'd1));
  assign out_load = out_ready & (~m_rx_tvalid | m_rx_tready);

  // A beat ending inside its word keeps the word; the last beat of a packet frees every word
  // it touched.
  assign wf_pops = ~out_load ? 2'd0 : out_last ? (out_two ? 2'd2 : 2'd1) : {1'b0, out_shift[3]};
  assign pq_pop = out_load & out_last;

  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_keep
      assign out_keep[lane] = out_bytes > lane;
      assign out_from_lo[lane] = ({1'b0, out_shift} + lane) < 16;
    end
  endgenerate

  assign out_pair = {wf_data[wf_next_ptr], wf_data[wf_rd_ptr]};
  assign out_data = out_pair[{1'b0, out_shift, 3'b000}+:64];

  assign out_perr_pair = {wf_perr[wf_next_ptr], wf_perr[wf_rd_ptr]};
  assign out_perr = out_perr_pair[{1'b0, out_shift}+:8] & out_keep;

  // A packet that took a byte failing parity carries m_rx_tuser on its last beat.
  reg  out_bad;
  wire out_bad_beat;

  assign out_bad_beat = out_perr != 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_started     <= 1'b0;
      out_shift_r     <= 4'd0;
      out_left_r      <= {LEN_W{1'b0}};
      out_bad         <= 1'b0;
      m_rx_tvalid     <= 1'b0;
      m_rx_tuser      <= 1'b0;
      rxdel_par_valid <= 1'b0;
    end else begin
      if (out_load) begin
        out_started <= ~out_last;
        out_shift_r <= out_shift + 4'd8;
        out_left_r  <= out_left - 11'd8;
        out_bad     <= ~out_last & (out_bad | out_bad_beat);
        m_rx_tuser  <= out_last & (out_bad | out_bad_beat);
      end
      if (out_load) begin
        m_rx_tvalid <= 1'b1;
      end else if (m_rx_tready) begin
        m_rx_tvalid <= 1'b0;
      end
      rxdel_par_valid <= out_load & out_bad_beat;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      m_rx_tdata <= out_data;
      m_rx_tkeep <= out_keep;
      m_rx_tlast <= out_last;
      m_rx_tdest <= pq_sess[pq_rd_ptr];
      rxdel_par_sess <= pq_sess[pq_rd_ptr];
      rxdel_par_addr <= ((out_perr & out_from_lo) != 8'd0) ? wf_addr[wf_rd_ptr] :
          wf_addr[wf_next_ptr];
    end
  end

endmodule

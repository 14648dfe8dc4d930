// Framer payload fetch: send buffer reads ahead of the beats into a word queue.
module sptr_oe_txfrm_pay #(
    parameter SESS_AW = 4,
    parameter SBUF_AW = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire [          1:0] slot_new,
    input  wire [          1:0] slot_ready,
    input  wire [          1:0] slot_pay,
    input  wire [2*SESS_AW-1:0] slot_sess,
    input  wire [2*SBUF_AW-1:0] slot_start,
    input  wire [         11:0] slot_words,   // 6 bits a slot
    input  wire [          7:0] slot_tail,
    input  wire [          1:0] slot_drop,    // withdrawn before its first beat
    output reg  [          1:0] slot_perr,
    output wire [          1:0] slot_pending, // not yet passed by the fetch

    input  wire                       sbuf_wr_phase,
    output wire                       frm_sbuf_re,
    output wire [SESS_AW+SBUF_AW-1:0] frm_sbuf_addr,
    input  wire                       sbuf_rd_valid,
    input  wire [              127:0] sbuf_rd_data,
    input  wire [               15:0] sbuf_rd_perr,

    output wire         pay_valid,
    output wire [127:0] pay_word,
    input  wire         pay_pop,
    input  wire         pay_flush,

    output reg                       frm_perr_valid,
    output reg [SESS_AW+SBUF_AW-1:0] frm_perr_addr
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam QUEUE_AW = 2;
  localparam QUEUE_DEPTH = 1 << QUEUE_AW;
  localparam ADDR_W = SESS_AW + SBUF_AW;
  localparam WORDS_W = OE_MSG_WORDS_W;
  localparam [QUEUE_AW:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam [WORDS_W-1:0] WORD_ONE = 1;

  // FETCH ORDER
  // Frames are fetched in go order, which alternates between the two slots. A slot stays
  // pending from its go until every word of it has been read.
  reg                fetch_slot_q;
  reg  [        1:0] pending_q;
  reg  [WORDS_W-1:0] issued_q;
  wire               fetch_live;
  wire               fetch_pay;
  wire               fetch_drop;
  wire [WORDS_W-1:0] fetch_words;
  wire [SESS_AW-1:0] fetch_sess;
  wire [SBUF_AW-1:0] fetch_start;
  wire [        3:0] fetch_tail;
  wire               fetch_done;
  wire               issue;
  wire               credit_ok;
  reg  [ QUEUE_AW:0] queue_count_q;
  reg                read1_q;
  reg                read2_q;
  wire [        1:0] in_flight;

  assign fetch_live = slot_ready[fetch_slot_q] && pending_q[fetch_slot_q];
  assign fetch_pay = slot_pay[fetch_slot_q];
  assign fetch_words = fetch_slot_q ? slot_words[2*WORDS_W-1:WORDS_W] : slot_words[WORDS_W-1:0];
  assign fetch_sess = fetch_slot_q ? slot_sess[2*SESS_AW-1:SESS_AW] : slot_sess[SESS_AW-1:0];
  assign fetch_start = fetch_slot_q ? slot_start[2*SBUF_AW-1:SBUF_AW] : slot_start[SBUF_AW-1:0];
  assign fetch_tail = fetch_slot_q ? slot_tail[7:4] : slot_tail[3:0];

  // The fetch moves on only in a read phase, so the slot and word count hold through the
  // write phase in which the next read address is registered. A withdrawn slot is passed at
  // once, and its reads still in flight land before the framer flushes the queue.
  assign fetch_drop = slot_drop[fetch_slot_q];
  assign fetch_done = fetch_live && (!fetch_pay || issued_q == fetch_words || fetch_drop) &&
      !sbuf_wr_phase;

  // A read is issued only when the queue has room for it and every read already in flight.
  assign in_flight = {1'b0, read1_q} + {1'b0, read2_q};
  assign credit_ok = queue_count_q + {1'b0, in_flight} < QUEUE_FULL;
  assign issue = fetch_live && fetch_pay && issued_q != fetch_words && !fetch_drop &&
      !sbuf_wr_phase && credit_ok;

  assign frm_sbuf_re = issue;
  assign slot_pending = pending_q;

  // READ ADDRESS
  // The word offset is cut or widened to the ring's address width.
  reg [ADDR_W-1:0] read_addr_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBUF_AW+WORDS_W-1:0] issued_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issued_wide = {{SBUF_AW{1'b0}}, issued_q};

  always @(posedge clk) begin
    if (sbuf_wr_phase) begin
      read_addr_q <= {fetch_sess, fetch_start + issued_wide[SBUF_AW-1:0]};
    end
  end

  assign frm_sbuf_addr = read_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_slot_q <= 1'b0;
      pending_q    <= 2'b00;
      issued_q     <= {WORDS_W{1'b0}};
    end else begin
      pending_q <= (pending_q & ~(fetch_done ? (2'b01 << fetch_slot_q) : 2'b00)) | slot_new;
      if (fetch_done) begin
        fetch_slot_q <= !fetch_slot_q;
        issued_q     <= {WORDS_W{1'b0}};
      end else if (issue) begin
        issued_q <= issued_q + WORD_ONE;
      end
    end
  end

  // READS IN FLIGHT
  // Only the last word of a message checks fewer lanes than all 16.
  reg     [      15:0] lanes_now;
  reg     [      15:0] lanes1_q;
  reg     [      15:0] lanes2_q;
  reg                  slot1_q;
  reg                  slot2_q;
  reg     [ADDR_W-1:0] addr1_q;
  reg     [ADDR_W-1:0] addr2_q;
  integer              lane;

  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      lanes_now[lane] = (issued_q + WORD_ONE != fetch_words) || (fetch_tail == 4'd0) ||
          (lane[3:0] < fetch_tail);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read1_q <= 1'b0;
      read2_q <= 1'b0;
    end else begin
      read1_q <= issue;
      read2_q <= read1_q;
    end
  end

  always @(posedge clk) begin
    lanes1_q <= lanes_now;
    lanes2_q <= lanes1_q;
    slot1_q  <= fetch_slot_q;
    slot2_q  <= slot1_q;
    addr1_q  <= frm_sbuf_addr;
    addr2_q  <= addr1_q;
  end

  // PARITY
  wire arrive;
  wire arrive_perr;

  assign arrive = read2_q && sbuf_rd_valid;
  assign arrive_perr = arrive && ((sbuf_rd_perr & lanes2_q) != 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_perr      <= 2'b00;
      frm_perr_valid <= 1'b0;
    end else begin
      slot_perr <= (slot_perr & ~slot_new) | (arrive_perr ? (2'b01 << slot2_q) : 2'b00);
      frm_perr_valid <= arrive_perr;
    end
  end

  always @(posedge clk) begin
    if (arrive_perr) begin
      frm_perr_addr <= addr2_q;
    end
  end

  // WORD QUEUE
  // A withdrawn frame is at the head with no frame behind it, so every word held is its own.
  reg  [       127:0] queue_word [0:QUEUE_DEPTH-1];
  reg  [QUEUE_AW-1:0] queue_wr_q;
  reg  [QUEUE_AW-1:0] queue_rd_q;
  wire                queue_pop;

  assign queue_pop = pay_pop && pay_valid;
  assign pay_valid = queue_count_q != {(QUEUE_AW + 1) {1'b0}};
  assign pay_word  = queue_word[queue_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q    <= {QUEUE_AW{1'b0}};
      queue_rd_q    <= {QUEUE_AW{1'b0}};
      queue_count_q <= {(QUEUE_AW + 1) {1'b0}};
    end else if (pay_flush) begin
      queue_rd_q    <= queue_wr_q;
      queue_count_q <= {(QUEUE_AW + 1) {1'b0}};
    end else begin
      if (arrive) begin
        queue_wr_q <= queue_wr_q + {{(QUEUE_AW - 1) {1'b0}}, 1'b1};
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + {{(QUEUE_AW - 1) {1'b0}}, 1'b1};
      end
      queue_count_q <= queue_count_q + {{QUEUE_AW{1'b0}}, arrive} - {{QUEUE_AW{1'b0}}, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (arrive) begin
      queue_word[queue_wr_q] <= sbuf_rd_data;
    end
  end

endmodule

// Order frame input with framing, CRC and sequence checks, hold ring and descriptor queue.
module sptr_rx (
    input wire clk,
    input wire rst_n,

    input  wire        s_ord_tvalid,
    output reg         s_ord_tready,
    input  wire [63:0] s_ord_tdata,
    input  wire [ 7:0] s_ord_tkeep,
    input  wire        s_ord_tlast,

    input  wire        core_ready,
    input  wire        csr_seq_wr,
    input  wire [31:0] csr_seq_wdata,
    output reg  [31:0] rx_seq_last,

    output reg        rx_lkp_valid,
    output reg [15:0] rx_lkp_acct,
    output reg [15:0] rx_lkp_instr,

    output wire        rx_job_announce,
    output reg         rx_job_valid,
    output reg  [15:0] rx_job_acct,
    output reg  [15:0] rx_job_instr,
    output reg         rx_job_side,
    output reg  [39:0] rx_job_qty,
    output reg  [31:0] rx_job_price,
    output reg  [31:0] rx_job_settle,

    output wire        rx_desc_valid,
    output wire [ 5:0] rx_desc_ring,
    output wire [ 3:0] rx_desc_beats,
    output wire [ 1:0] rx_desc_verdict,
    output wire        rx_desc_job,
    output wire [15:0] rx_desc_ingress,
    output wire [31:0] rx_desc_seq,
    output wire [63:0] rx_desc_clid,
    input  wire        tx_desc_pop,

    output wire rx_due,

    input  wire        tx_ring_rd_en,
    input  wire [ 5:0] tx_ring_rd_addr,
    output wire [63:0] rx_ring_rd_data,
    input  wire        tx_ring_release,
    input  wire [ 3:0] tx_ring_release_beats
);

  // Shared localparam files, of which this unit uses a part.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_stage.vh"
  /* verilator lint_on UNUSEDPARAM */

  // DERIVED SIZES
  localparam BEATS_W = 4;  // 0 to 8
  localparam CREDIT_W = 7;  // 0 to 64
  localparam CREDIT_PAD_W = CREDIT_W - BEATS_W;
  localparam [BEATS_W-1:0] FULL_BEATS = ORDER_BEATS;
  localparam [CREDIT_W-1:0] RING_CREDITS = RING_DEPTH;
  localparam [CREDIT_W-1:0] DESC_CREDITS = DESC_DEPTH;
  localparam [CREDIT_W-1:0] MSG_RESERVE = ORDER_BEATS;

  // The due pulse is injected into a delay line in the cycle after the anchor, at a depth
  // that makes it leave at anchor + DUE_BASE - beats - TX_LEAD.
  localparam integer DUE_LINE_LEN = DUE_BASE - TX_LEAD - 2;
  localparam DUE_DEPTH_W = 6;

  // DESCRIPTOR WORD
  localparam DESC_CLID_LSB = 0;
  localparam DESC_SEQ_LSB = DESC_CLID_LSB + CLID_W;
  localparam DESC_INGR_LSB = DESC_SEQ_LSB + SEQ_W;
  localparam DESC_JOB_BIT = DESC_INGR_LSB + INGRESS_W;
  localparam DESC_VERD_LSB = DESC_JOB_BIT + 1;
  localparam DESC_BEATS_LSB = DESC_VERD_LSB + RXV_W;
  localparam DESC_RING_LSB = DESC_BEATS_LSB + BEATS_W;
  localparam DESC_W = DESC_RING_LSB + RING_AW;

  // PORT SIDE FLOW CONTROL
  wire                port_accept;
  wire                port_first;
  wire                port_end;
  reg                 port_in_msg;
  reg  [ BEATS_W-1:0] port_count;  // beats of the open message, saturating at 8
  wire                port_in_msg_next;
  wire [CREDIT_W-1:0] port_unused;
  reg  [CREDIT_W-1:0] ring_free;
  reg  [CREDIT_W-1:0] desc_free;
  wire [CREDIT_W-1:0] ring_free_next;
  wire [CREDIT_W-1:0] desc_free_next;
  wire                tready_next;

  assign port_accept = s_ord_tvalid & s_ord_tready;
  assign port_first = port_accept & ~port_in_msg;
  assign port_end = port_accept & s_ord_tlast;
  assign port_in_msg_next = port_accept ? ~s_ord_tlast : port_in_msg;

  // Ring beats the ending message will not store go back at once, so a runt costs one beat.
  assign port_unused = (port_count >= FULL_BEATS - 1) ? {CREDIT_W{1'b0}} :
      (MSG_RESERVE - 1 - {{CREDIT_PAD_W{1'b0}}, port_count});

  assign ring_free_next = ring_free
      - (port_first ? MSG_RESERVE : {CREDIT_W{1'b0}})
      + (port_end ? port_unused : {CREDIT_W{1'b0}})
      + (tx_ring_release ? {{CREDIT_PAD_W{1'b0}}, tx_ring_release_beats} : {CREDIT_W{1'b0}});

  assign desc_free_next = desc_free
      - {{(CREDIT_W - 1) {1'b0}}, port_first}
      + {{(CREDIT_W - 1) {1'b0}}, tx_desc_pop};

  assign tready_next = core_ready &
      (port_in_msg_next | ((ring_free_next >= MSG_RESERVE) & (desc_free_next != 0)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_ord_tready <= 1'b0;
      port_in_msg  <= 1'b0;
      port_count   <= {BEATS_W{1'b0}};
      ring_free    <= RING_CREDITS;
      desc_free    <= DESC_CREDITS;
    end else begin
      s_ord_tready <= tready_next;
      port_in_msg  <= port_in_msg_next;
      ring_free    <= ring_free_next;
      desc_free    <= desc_free_next;
      if (port_end) begin
        port_count <= {BEATS_W{1'b0}};
      end else if (port_accept && port_count != FULL_BEATS) begin
        port_count <= port_count + 1'b1;
      end
    end
  end

  // INPUT REGISTER
  reg               in_valid_r;
  reg [ BEAT_W-1:0] in_data_r;
  reg [ KEEP_W-1:0] in_keep_r;
  reg               in_last_r;
  reg [BEATS_W-1:0] in_index_r;  // beat number in the message, 8 for the dropped tail
  reg               in_end_r;  // last stored beat of its message
  reg               in_first_r;
  reg               in_eighth_r;

  // The first, end and eighth-beat flags are decoded ahead of the register, which keeps the
  // verdict path to the job announcement short.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_r  <= 1'b0;
      in_last_r   <= 1'b0;
      in_index_r  <= {BEATS_W{1'b0}};
      in_end_r    <= 1'b0;
      in_first_r  <= 1'b0;
      in_eighth_r <= 1'b0;
    end else begin
      in_valid_r <= port_accept;
      in_end_r <= port_accept & (port_count < FULL_BEATS) &
          (s_ord_tlast | (port_count == FULL_BEATS - 1));
      if (port_accept) begin
        in_last_r   <= s_ord_tlast;
        in_index_r  <= port_count;
        in_first_r  <= port_count == 0;
        in_eighth_r <= port_count == FULL_BEATS - 1;
      end
    end
  end

  always @(posedge clk) begin
    if (port_accept) begin
      in_data_r <= s_ord_tdata;
      in_keep_r <= s_ord_tkeep;
    end
  end

  // BEAT DECODE
  wire               beat_stored;
  wire               beat_is_0;
  wire               beat_is_1;
  wire               beat_is_2;
  wire               beat_is_3;
  wire               beat_is_4;
  wire               msg_end;
  wire [BEATS_W-1:0] msg_beats;

  assign beat_stored = in_valid_r & ~in_index_r[BEAT_IDX_W];
  assign beat_is_0 = in_valid_r & in_first_r;
  assign beat_is_1 = beat_stored & (in_index_r[BEAT_IDX_W-1:0] == 3'd1);
  assign beat_is_2 = beat_stored & (in_index_r[BEAT_IDX_W-1:0] == 3'd2);
  assign beat_is_3 = beat_stored & (in_index_r[BEAT_IDX_W-1:0] == 3'd3);
  assign beat_is_4 = beat_stored & (in_index_r[BEAT_IDX_W-1:0] == 3'd4);
  assign msg_end = in_end_r;
  assign msg_beats = in_index_r + 1'b1;

  // FIELD CAPTURE
  reg  [ID_FIELD_W-1:0] fld_acct;
  reg  [     SEQ_W-1:0] fld_seq;
  reg  [ID_FIELD_W-1:0] fld_instr;
  reg                   fld_side;
  reg  [   PRICE_W-1:0] fld_price;
  reg  [     QTY_W-1:0] fld_qty;
  reg  [    DATE_W-1:0] fld_settle;
  reg  [    CLID_W-1:0] fld_clid;
  reg  [   RING_AW-1:0] fld_ring;
  reg  [ INGRESS_W-1:0] fld_ingress;
  wire [     SEQ_W-1:0] fld_seq_next;
  wire [    CLID_W-1:0] fld_clid_next;
  wire [   RING_AW-1:0] fld_ring_next;
  wire [ INGRESS_W-1:0] fld_ingress_next;
  reg  [   RING_AW-1:0] ring_wr_ptr;
  reg  [ INGRESS_W-1:0] ingress_count;

  assign fld_seq_next = beat_is_0 ? in_data_r[B0_SEQ_LSB+:SEQ_W] : fld_seq;
  assign fld_ring_next = beat_is_0 ? ring_wr_ptr : fld_ring;
  assign fld_ingress_next = beat_is_0 ? ingress_count : fld_ingress;
  assign fld_clid_next = beat_is_0 ? {CLID_W{1'b0}} :
      beat_is_4 ? in_data_r[B4_CLID_LSB+:CLID_W] : fld_clid;

  always @(posedge clk) begin
    fld_seq     <= fld_seq_next;
    fld_ring    <= fld_ring_next;
    fld_ingress <= fld_ingress_next;
    fld_clid    <= fld_clid_next;
    if (beat_is_0) begin
      fld_acct <= in_data_r[B0_ACCT_LSB+:ID_FIELD_W];
    end
    if (beat_is_1) begin
      fld_instr <= in_data_r[B1_INSTR_LSB+:ID_FIELD_W];
      fld_side  <= in_data_r[B1_SIDE_LSB];
      fld_price <= in_data_r[B1_PRICE_LSB+:PRICE_W];
    end
    if (beat_is_2) begin
      fld_qty <= in_data_r[B2_QTY_LSB+:QTY_W];
    end
    if (beat_is_3) begin
      fld_settle <= in_data_r[B3_SETTLE_LSB+:DATE_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_ptr   <= {RING_AW{1'b0}};
      ingress_count <= {INGRESS_W{1'b0}};
    end else begin
      if (beat_stored) begin
        ring_wr_ptr <= ring_wr_ptr + 1'b1;
      end
      if (beat_is_0) begin
        ingress_count <= ingress_count + 1'b1;
      end
    end
  end

  // FRAMING
  reg  bad_header;
  reg  bad_side;
  reg  bad_keep;
  wire bad_header_next;
  wire bad_side_next;
  wire bad_keep_next;
  wire framing_bad;

  assign bad_header_next = beat_is_0 ?
      ((in_data_r[B0_TYPE_LSB+:8] != MSG_TYPE_ORDER) |
       (in_data_r[B0_LEN_LSB+:8] != MSG_LEN_ORDER)) : bad_header;
  assign bad_side_next = beat_is_0 ? 1'b0 :
      beat_is_1 ? (in_data_r[B1_SIDE_LSB+:8] > SIDE_SELL) : bad_side;
  assign bad_keep_next = beat_stored ?
      ((~beat_is_0 & bad_keep) | (in_keep_r != {KEEP_W{1'b1}})) : bad_keep;

  // Only an eighth beat can pass, and then the flags of beats 0 to 6 are already registered.
  assign framing_bad = ~in_eighth_r | ~in_last_r | bad_header | bad_side | bad_keep |
      (in_keep_r != {KEEP_W{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_header <= 1'b0;
      bad_side   <= 1'b0;
      bad_keep   <= 1'b0;
    end else begin
      bad_header <= bad_header_next;
      bad_side   <= bad_side_next;
      bad_keep   <= bad_keep_next;
    end
  end

  // CRC
  reg  [CRC_W-1:0] crc_state;
  wire [CRC_W-1:0] crc_seed;
  wire [CRC_W-1:0] crc_beat;
  wire [CRC_W-1:0] crc_half;
  wire             crc_bad;

  assign crc_seed = beat_is_0 ? {CRC_W{1'b1}} : crc_state;

  sptr_rx_crc u_crc (
      .crc_in  (crc_seed),
      .data    (in_data_r),
      .crc_beat(crc_beat),
      .crc_half(crc_half)
  );

  // Beat 7 carries the CRC in its upper half, so only its lower half is folded in.
  assign crc_bad = (~crc_half) != in_data_r[B7_CRC_LSB+:CRC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state <= {CRC_W{1'b1}};
    end else if (beat_stored) begin
      crc_state <= crc_beat;
    end
  end

  // SEQUENCE
  // The compare is registered in the anchor cycle and used one cycle later. A register
  // write strobed in or before the anchor cycle is ordered after the message, so the
  // message's own update is dropped when the write came in the anchor cycle.
  reg  seq_greater;
  reg  seq_written;  // register write in the previous cycle
  wire msg_ok;

  assign msg_ok = msg_end & ~framing_bad & ~crc_bad & seq_greater;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_greater <= 1'b0;
      seq_written <= 1'b0;
      rx_seq_last <= {SEQ_W{1'b0}};
    end else begin
      seq_greater <= fld_seq > rx_seq_last;
      seq_written <= csr_seq_wr;
      if (csr_seq_wr) begin
        rx_seq_last <= csr_seq_wdata;
      end else if (msg_ok && !seq_written) begin
        rx_seq_last <= fld_seq;
      end
    end
  end

  // VERDICT
  wire [RXV_W-1:0] msg_verdict;

  assign msg_verdict = framing_bad ? RXV_FRAMING :
      crc_bad ? RXV_CRC :
      ~seq_greater ? RXV_SEQUENCE : RXV_OK;

  // TABLE LOOKUP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_lkp_valid <= 1'b0;
    end else begin
      rx_lkp_valid <= beat_is_1;
    end
  end

  always @(posedge clk) begin
    if (beat_is_1) begin
      rx_lkp_acct  <= fld_acct;
      rx_lkp_instr <= in_data_r[B1_INSTR_LSB+:ID_FIELD_W];
    end
  end

  // JOB
  reg job_pending;

  assign rx_job_announce = msg_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_pending  <= 1'b0;
      rx_job_valid <= 1'b0;
    end else begin
      job_pending  <= msg_ok;
      rx_job_valid <= job_pending;
    end
  end

  // Fields are copied only for a job, whose successor is at least 8 cycles away.
  always @(posedge clk) begin
    if (msg_ok) begin
      rx_job_acct   <= fld_acct;
      rx_job_instr  <= fld_instr;
      rx_job_side   <= fld_side;
      rx_job_qty    <= fld_qty;
      rx_job_price  <= fld_price;
      rx_job_settle <= fld_settle;
    end
  end

  // DUE DELAY LINE
  reg  [DUE_LINE_LEN-1:0] due_line;
  wire [DUE_LINE_LEN-1:0] due_inject;
  wire [DUE_LINE_LEN-1:0] due_line_next;
  wire [ DUE_DEPTH_W-1:0] due_depth;

  assign due_depth = DUE_LINE_LEN[DUE_DEPTH_W-1:0] - {{(DUE_DEPTH_W - BEATS_W) {1'b0}}, msg_beats};
  assign due_inject = msg_end ? ({{(DUE_LINE_LEN - 1) {1'b0}}, 1'b1} << due_depth) :
      {DUE_LINE_LEN{1'b0}};
  assign due_line_next = {1'b0, due_line[DUE_LINE_LEN-1:1]} | due_inject;
  assign rx_due = due_line[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_line <= {DUE_LINE_LEN{1'b0}};
    end else begin
      due_line <= due_line_next;
    end
  end

  // HOLD RING
  sptr_ram_2p #(
      .DEPTH(RING_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ring (
      .clk    (clk),
      .wr_en  (beat_stored),
      .wr_addr(ring_wr_ptr),
      .wr_data(in_data_r),
      .rd_en  (tx_ring_rd_en),
      .rd_addr(tx_ring_rd_addr),
      .rd_data(rx_ring_rd_data)
  );

  // DESCRIPTOR PUSH
  reg              push_valid;
  reg [DESC_W-1:0] push_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else begin
      push_valid <= msg_end;
    end
  end

  always @(posedge clk) begin
    if (msg_end) begin
      push_word <= {
        fld_ring_next, msg_beats, msg_verdict, msg_ok, fld_ingress_next, fld_seq_next, fld_clid_next
      };
    end
  end

  // DESCRIPTOR QUEUE
  // Read data is moved to a head register when it is not popped at once, so the head stays
  // valid without relying on the RAM output holding.
  reg  [DESC_AW-1:0] desc_wr_ptr;
  reg  [DESC_AW-1:0] desc_rd_ptr;
  reg  [  DESC_AW:0] desc_stored;  // words in the RAM not yet read
  reg                head_fresh;  // read data is on the RAM output
  reg                head_held;
  reg  [ DESC_W-1:0] head_word;
  wire [ DESC_W-1:0] desc_rd_data;
  wire               desc_rd_en;
  wire               head_valid;
  wire [ DESC_W-1:0] head_data;

  assign head_valid = head_fresh | head_held;
  assign desc_rd_en = (desc_stored != 0) & (~head_valid | tx_desc_pop);
  assign head_data  = head_fresh ? desc_rd_data : head_word;

  sptr_ram_2p #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(desc_wr_ptr),
      .wr_data(push_word),
      .rd_en  (desc_rd_en),
      .rd_addr(desc_rd_ptr),
      .rd_data(desc_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_ptr <= {DESC_AW{1'b0}};
      desc_rd_ptr <= {DESC_AW{1'b0}};
      desc_stored <= {(DESC_AW + 1) {1'b0}};
      head_fresh  <= 1'b0;
      head_held   <= 1'b0;
    end else begin
      if (push_valid) begin
        desc_wr_ptr <= desc_wr_ptr + 1'b1;
      end
      if (desc_rd_en) begin
        desc_rd_ptr <= desc_rd_ptr + 1'b1;
      end
      desc_stored <= desc_stored + {{DESC_AW{1'b0}}, push_valid} - {{DESC_AW{1'b0}}, desc_rd_en};
      head_fresh  <= desc_rd_en;
      head_held   <= head_valid & ~tx_desc_pop;
    end
  end

  always @(posedge clk) begin
    if (head_fresh && !tx_desc_pop) begin
      head_word <= desc_rd_data;
    end
  end

  assign rx_desc_valid   = head_valid;
  assign rx_desc_ring    = head_data[DESC_RING_LSB+:RING_AW];
  assign rx_desc_beats   = head_data[DESC_BEATS_LSB+:BEATS_W];
  assign rx_desc_verdict = head_data[DESC_VERD_LSB+:RXV_W];
  assign rx_desc_job     = head_data[DESC_JOB_BIT];
  assign rx_desc_ingress = head_data[DESC_INGR_LSB+:INGRESS_W];
  assign rx_desc_seq     = head_data[DESC_SEQ_LSB+:SEQ_W];
  assign rx_desc_clid    = head_data[DESC_CLID_LSB+:CLID_W];

endmodule

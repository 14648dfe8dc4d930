// Order frame output: joins descriptors with decisions and releases passes and rejects at due.
module sptr_tx #(
    parameter GATE_X = 0
) (
    input wire clk,
    input wire rst_n,

    output reg         m_pass_tvalid,
    input  wire        m_pass_tready,
    output reg  [63:0] m_pass_tdata,
    output wire [ 7:0] m_pass_tkeep,
    output reg         m_pass_tlast,

    output reg          m_rej_tvalid,
    input  wire         m_rej_tready,
    output reg  [255:0] m_rej_tdata,
    output wire [ 31:0] m_rej_tkeep,
    output wire         m_rej_tlast,

    input  wire        rx_desc_valid,
    input  wire [ 5:0] rx_desc_ring,
    input  wire [ 3:0] rx_desc_beats,
    input  wire [ 1:0] rx_desc_verdict,
    input  wire        rx_desc_job,
    input  wire [15:0] rx_desc_ingress,
    input  wire [31:0] rx_desc_seq,
    input  wire [63:0] rx_desc_clid,
    output wire        tx_desc_pop,

    input wire rx_due,

    output wire        tx_ring_rd_en,
    output wire [ 5:0] tx_ring_rd_addr,
    input  wire [63:0] rx_ring_rd_data,
    output wire        tx_ring_release,
    output wire [ 3:0] tx_ring_release_beats,

    input wire        chk_dec_valid,
    input wire        chk_dec_pass,
    input wire [ 4:0] chk_dec_reason,
    input wire [63:0] chk_dec_principal,
    input wire [63:0] chk_dec_accrued,
    input wire [13:0] chk_dec_handle,

    output reg       tx_cnt_valid,
    output reg [4:0] tx_cnt_code
);

  // Shared localparam files, of which this unit uses a part.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_stage.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CRC PATCH COLUMNS
  // Column k is the CRC, with zero start and no final inversion, of 60 bytes that are zero
  // but for bit k of the handle field. It is worked out here at elaboration.
  localparam CRC_BYTES = 60;
  localparam HANDLE_BYTE = HANDLE_BEAT * KEEP_W + (B5_HANDLE_LSB >> 3);
  localparam [CRC_W-1:0] CRC_POLY_REFLECTED = 32'hEDB88320;

  function [CRC_W-1:0] patch_column;
    input integer field_bit;
    integer byte_index;
    integer bit_index;
    reg [CRC_W-1:0] crc;
    reg [7:0] data;
    begin
      crc = {CRC_W{1'b0}};
      for (byte_index = 0; byte_index < CRC_BYTES; byte_index = byte_index + 1) begin
        data = 8'd0;
        if (byte_index == HANDLE_BYTE + (field_bit >>> 3)) begin
          data[field_bit&7] = 1'b1;
        end
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          crc = (crc[0] ^ data[bit_index]) ? ((crc >> 1) ^ CRC_POLY_REFLECTED) : (crc >> 1);
        end
      end
      patch_column = crc;
    end
  endfunction

  // SIZES
  localparam BEATS_W = 4;
  localparam DEC_AW = $clog2(DEC_DEPTH);
  localparam LQ_DEPTH = 4;  // records joined and waiting for their due cycle
  localparam LQ_AW = $clog2(LQ_DEPTH);
  localparam [LQ_AW:0] LQ_FULL = LQ_DEPTH;
  localparam DUE_SKEW = TX_LEAD - 2;  // due pulse to due count, one cycle before due
  localparam DUE_CNT_W = DESC_AW + 2;  // every message in flight
  localparam DEC_W = 1 + REASON_W + 2 * AMOUNT_W + HANDLE_W;
  localparam LQ_W = 1 + HANDLE_W + REC_W;
  localparam integer LAST_INDEX = ORDER_BEATS - 1;
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = LAST_INDEX[BEAT_IDX_W-1:0];
  localparam integer STAMP_INDEX = HANDLE_BEAT;
  localparam [BEAT_IDX_W-1:0] STAMP_BEAT = STAMP_INDEX[BEAT_IDX_W-1:0];
  localparam integer PATCH_INDEX = CRC_BEAT;
  localparam [BEAT_IDX_W-1:0] PATCH_BEAT = PATCH_INDEX[BEAT_IDX_W-1:0];

  assign m_pass_tkeep = {KEEP_W{1'b1}};
  assign m_rej_tkeep  = {REC_KEEP_W{1'b1}};
  assign m_rej_tlast  = 1'b1;

  // DUE COUNT
  // Each due pulse is counted one cycle before its due cycle, so the record it belongs to,
  // always the oldest not yet launched, can be loaded into the output register in time.
  reg  [ DUE_SKEW-1:0] due_skew;
  wire [   DUE_SKEW:0] due_shift;
  reg  [DUE_CNT_W-1:0] due_count;
  wire                 due_ready;
  wire                 launch;

  assign due_shift = {rx_due, due_skew};
  assign due_ready = due_count != 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_skew  <= {DUE_SKEW{1'b0}};
      due_count <= {DUE_CNT_W{1'b0}};
    end else begin
      due_skew <= due_shift[DUE_SKEW:1];
      due_count <= due_count + {{(DUE_CNT_W - 1) {1'b0}}, due_shift[0]}
          - {{(DUE_CNT_W - 1) {1'b0}}, launch};
    end
  end

  // DECISION FIFO
  reg  [   DEC_W-1:0] dec_mem            [0:DEC_DEPTH-1];
  reg  [  DEC_AW-1:0] dec_wr_ptr;
  reg  [  DEC_AW-1:0] dec_rd_ptr;
  reg  [    DEC_AW:0] dec_count;
  wire                dec_pop;
  wire [   DEC_W-1:0] dec_head;
  wire                dec_head_pass;
  wire [REASON_W-1:0] dec_head_reason;
  wire [AMOUNT_W-1:0] dec_head_principal;
  wire [AMOUNT_W-1:0] dec_head_accrued;
  wire [HANDLE_W-1:0] dec_head_handle;

  assign dec_head = dec_mem[dec_rd_ptr];
  assign {dec_head_pass, dec_head_reason, dec_head_principal, dec_head_accrued, dec_head_handle} =
      dec_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_wr_ptr <= {DEC_AW{1'b0}};
      dec_rd_ptr <= {DEC_AW{1'b0}};
      dec_count  <= {(DEC_AW + 1) {1'b0}};
    end else begin
      if (chk_dec_valid) begin
        dec_wr_ptr <= dec_wr_ptr + 1'b1;
      end
      if (dec_pop) begin
        dec_rd_ptr <= dec_rd_ptr + 1'b1;
      end
      dec_count <= dec_count + {{DEC_AW{1'b0}}, chk_dec_valid} - {{DEC_AW{1'b0}}, dec_pop};
    end
  end

  always @(posedge clk) begin
    if (chk_dec_valid) begin
      dec_mem[dec_wr_ptr] <= {
        chk_dec_pass, chk_dec_reason, chk_dec_principal, chk_dec_accrued, chk_dec_handle
      };
    end
  end

  // DESCRIPTOR HEAD
  // The descriptor queue output is registered before the join looks at it. The pop then
  // depends on registers only, which keeps the queue's RAM read data out of its own read
  // enable.
  reg                  desc_valid;
  reg  [  RING_AW-1:0] desc_ring;
  reg  [  BEATS_W-1:0] desc_beats;
  reg  [    RXV_W-1:0] desc_verdict;
  reg                  desc_job;
  reg  [INGRESS_W-1:0] desc_ingress;
  reg  [    SEQ_W-1:0] desc_seq;
  reg  [   CLID_W-1:0] desc_clid;
  wire                 join_go;

  assign tx_desc_pop = rx_desc_valid & (~desc_valid | join_go);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
    end else if (tx_desc_pop) begin
      desc_valid <= 1'b1;
    end else if (join_go) begin
      desc_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tx_desc_pop) begin
      desc_ring    <= rx_desc_ring;
      desc_beats   <= rx_desc_beats;
      desc_verdict <= rx_desc_verdict;
      desc_job     <= rx_desc_job;
      desc_ingress <= rx_desc_ingress;
      desc_seq     <= rx_desc_seq;
      desc_clid    <= rx_desc_clid;
    end
  end

  // JOIN
  reg  [     LQ_AW:0] lq_count;
  reg  [     LQ_AW:0] rq_count;
  wire                join_pass;
  reg  [REASON_W-1:0] join_reason;
  wire [AMOUNT_W-1:0] join_principal;
  wire [AMOUNT_W-1:0] join_accrued;
  reg  [   REC_W-1:0] join_record;

  assign join_go   = desc_valid & (~desc_job | (dec_count != 0)) & (lq_count != LQ_FULL);
  assign dec_pop   = join_go & desc_job;
  assign join_pass = desc_job & dec_head_pass;

  always @(*) begin
    if (desc_job) begin
      join_reason = dec_head_reason;
    end else begin
      case (desc_verdict)
        RXV_FRAMING: join_reason = RSN_FRAMING;
        RXV_CRC:     join_reason = RSN_CRC;
        default:     join_reason = RSN_SEQUENCE;
      endcase
    end
  end

  assign join_principal = desc_job ? dec_head_principal : {AMOUNT_W{1'b0}};
  assign join_accrued   = desc_job ? dec_head_accrued : {AMOUNT_W{1'b0}};

  always @(*) begin
    join_record = {REC_W{1'b0}};
    join_record[REC_CLID_LSB+:CLID_W] = desc_clid;
    join_record[REC_PRIN_LSB+:AMOUNT_W] = join_principal;
    join_record[REC_ACCR_LSB+:AMOUNT_W] = join_accrued;
    join_record[REC_SEQ_LSB+:SEQ_W] = desc_seq;
    join_record[REC_INGR_LSB+:INGRESS_W] = desc_ingress;
    join_record[REC_BEATS_LSB+:BEATS_W] = desc_beats;
    join_record[REC_REASON_LSB+:REASON_W] = join_reason;
  end

  // LAUNCH QUEUE
  reg  [    LQ_W-1:0] lq_mem         [0:LQ_DEPTH-1];
  reg  [   LQ_AW-1:0] lq_wr_ptr;
  reg  [   LQ_AW-1:0] lq_rd_ptr;
  wire                lq_valid;
  wire                lq_head_pass;
  wire [HANDLE_W-1:0] lq_head_handle;
  wire [   REC_W-1:0] lq_head_record;

  assign lq_valid = lq_count != 0;
  assign {lq_head_pass, lq_head_handle, lq_head_record} = lq_mem[lq_rd_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_wr_ptr <= {LQ_AW{1'b0}};
      lq_rd_ptr <= {LQ_AW{1'b0}};
      lq_count  <= {(LQ_AW + 1) {1'b0}};
    end else begin
      if (join_go) begin
        lq_wr_ptr <= lq_wr_ptr + 1'b1;
      end
      if (launch) begin
        lq_rd_ptr <= lq_rd_ptr + 1'b1;
      end
      lq_count <= lq_count + {{LQ_AW{1'b0}}, join_go} - {{LQ_AW{1'b0}}, launch};
    end
  end

  always @(posedge clk) begin
    if (join_go) begin
      lq_mem[lq_wr_ptr] <= {join_pass, dec_head_handle, join_record};
    end
  end

  // READ QUEUE
  // Ring positions of joined passes, so ring reads can run ahead of rejects still waiting.
  reg  [RING_AW-1:0] rq_mem    [0:LQ_DEPTH-1];
  reg  [  LQ_AW-1:0] rq_wr_ptr;
  reg  [  LQ_AW-1:0] rq_rd_ptr;
  wire               rq_push;
  wire               rq_pop;

  assign rq_push = join_go & join_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_wr_ptr <= {LQ_AW{1'b0}};
      rq_rd_ptr <= {LQ_AW{1'b0}};
      rq_count  <= {(LQ_AW + 1) {1'b0}};
    end else begin
      if (rq_push) begin
        rq_wr_ptr <= rq_wr_ptr + 1'b1;
      end
      if (rq_pop) begin
        rq_rd_ptr <= rq_rd_ptr + 1'b1;
      end
      rq_count <= rq_count + {{LQ_AW{1'b0}}, rq_push} - {{LQ_AW{1'b0}}, rq_pop};
    end
  end

  always @(posedge clk) begin
    if (rq_push) begin
      rq_mem[rq_wr_ptr] <= desc_ring;
    end
  end

  // RING READER
  // A read is issued while at most one beat is buffered or in flight, which keeps one beat a
  // cycle flowing and never needs more than the two buffer entries.
  reg                   read_busy;
  reg  [   RING_AW-1:0] read_addr;
  reg  [BEAT_IDX_W-1:0] read_beat;
  reg                   read_valid;  // beat on the ring output this cycle
  reg                   read_first;
  reg                   read_last;
  reg  [           1:0] buf_count;
  wire [           1:0] occupancy;
  wire                  read_issue;
  wire [   RING_AW-1:0] issue_addr;
  wire [BEAT_IDX_W-1:0] issue_beat;

  assign occupancy = buf_count + {1'b0, read_valid};
  assign read_issue = (read_busy | (rq_count != 0)) & (occupancy <= 2'd1);
  assign issue_addr = read_busy ? read_addr : rq_mem[rq_rd_ptr];
  assign issue_beat = read_busy ? read_beat : {BEAT_IDX_W{1'b0}};
  assign rq_pop = read_issue & ~read_busy;
  assign tx_ring_rd_en = read_issue;
  assign tx_ring_rd_addr = issue_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy  <= 1'b0;
      read_addr  <= {RING_AW{1'b0}};
      read_beat  <= {BEAT_IDX_W{1'b0}};
      read_valid <= 1'b0;
      read_first <= 1'b0;
      read_last  <= 1'b0;
    end else begin
      read_valid <= read_issue;
      if (read_issue) begin
        read_busy  <= issue_beat != LAST_BEAT;
        read_addr  <= issue_addr + 1'b1;
        read_beat  <= issue_beat + 1'b1;
        read_first <= issue_beat == 0;
        read_last  <= issue_beat == LAST_BEAT;
      end
    end
  end

  // BEAT BUFFER
  reg  [BEAT_W+1:0] buf_mem    [0:1];  // data, first, last
  reg               buf_wr_ptr;
  reg               buf_rd_ptr;
  wire              src_valid;
  wire [BEAT_W-1:0] src_data;
  wire              src_first;
  wire              src_last;
  wire              src_take;
  wire              buf_push;
  wire              buf_pop;

  assign src_valid = (buf_count != 0) | read_valid;
  assign {src_data, src_first, src_last} = (buf_count != 0) ? buf_mem[buf_rd_ptr] :
      {rx_ring_rd_data, read_first, read_last};
  assign buf_pop = src_take & (buf_count != 0);
  assign buf_push = read_valid & ~(src_take & (buf_count == 0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr <= 1'b0;
      buf_rd_ptr <= 1'b0;
      buf_count  <= 2'd0;
    end else begin
      if (buf_push) begin
        buf_wr_ptr <= ~buf_wr_ptr;
      end
      if (buf_pop) begin
        buf_rd_ptr <= ~buf_rd_ptr;
      end
      buf_count <= buf_count + {1'b0, buf_push} - {1'b0, buf_pop};
    end
  end

  always @(posedge clk) begin
    if (buf_push) begin
      buf_mem[buf_wr_ptr] <= {rx_ring_rd_data, read_first, read_last};
    end
  end

  // LAUNCH
  // A record is launched into its output register one cycle before it is offered, once its
  // due count is in and the record before it has been completely accepted.
  reg                 out_busy;
  reg                 pass_loading;
  reg  [ BEATS_W-1:0] out_beats;
  reg  [REASON_W-1:0] out_code;
  wire                final_accept;
  wire                out_free;
  wire                launch_rej;
  wire                launch_pass;
  wire [ BEATS_W-1:0] head_beats;
  wire [REASON_W-1:0] head_reason;

  assign final_accept = (m_rej_tvalid & m_rej_tready) |
      (m_pass_tvalid & m_pass_tready & m_pass_tlast);
  assign out_free = ~out_busy | final_accept;
  assign launch_rej = lq_valid & ~lq_head_pass & due_ready & out_free;
  assign launch_pass = lq_valid & lq_head_pass & due_ready & out_free & src_valid & src_first;
  assign launch = launch_rej | launch_pass;
  assign head_beats = lq_head_record[REC_BEATS_LSB+:BEATS_W];
  assign head_reason = lq_head_record[REC_REASON_LSB+:REASON_W];
  assign src_take = src_valid & (launch_pass | (pass_loading & (~m_pass_tvalid | m_pass_tready)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy     <= 1'b0;
      pass_loading <= 1'b0;
      out_beats    <= {BEATS_W{1'b0}};
      out_code     <= {REASON_W{1'b0}};
    end else begin
      if (launch) begin
        out_busy  <= 1'b1;
        out_beats <= head_beats;
        out_code  <= launch_pass ? RSN_PASS : head_reason;
      end else if (final_accept) begin
        out_busy <= 1'b0;
      end
      if (launch_pass) begin
        pass_loading <= 1'b1;
      end else if (src_take && src_last) begin
        pass_loading <= 1'b0;
      end
    end
  end

  // HANDLE STAMP
  // In Gate-X a pass carries its handle in beat 5, and the CRC in beat 7 is patched by the
  // CRC's linear map of the change, taken from the beat as read from the ring.
  reg     [      HANDLE_W-1:0] out_handle;
  reg     [    BEAT_IDX_W-1:0] pass_beat;  // index of the next pass beat taken
  reg     [         CRC_W-1:0] crc_patch;
  wire                         stamp_beat;
  wire                         crc_beat;
  wire    [HANDLE_FIELD_W-1:0] stamp_field;
  wire    [HANDLE_FIELD_W-1:0] stamp_delta;
  reg     [         CRC_W-1:0] patch_next;
  wire    [         CRC_W-1:0] patch_term                                      [0:HANDLE_FIELD_W-1];
  wire    [        BEAT_W-1:0] pass_data;
  integer                      term;

  assign stamp_beat  = (GATE_X != 0) & (pass_beat == STAMP_BEAT);
  assign crc_beat    = (GATE_X != 0) & (pass_beat == PATCH_BEAT);
  assign stamp_field = {{(HANDLE_FIELD_W - HANDLE_W) {1'b0}}, out_handle};
  assign stamp_delta = src_data[B5_HANDLE_LSB+:HANDLE_FIELD_W] ^ stamp_field;

  genvar k;
  generate
    for (k = 0; k < HANDLE_FIELD_W; k = k + 1) begin : g_patch
      localparam [CRC_W-1:0] COLUMN = patch_column(k);
      assign patch_term[k] = stamp_delta[k] ? COLUMN : {CRC_W{1'b0}};
    end
  endgenerate

  always @(*) begin
    patch_next = {CRC_W{1'b0}};
    for (term = 0; term < HANDLE_FIELD_W; term = term + 1) begin
      patch_next = patch_next ^ patch_term[term];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_beat <= {BEAT_IDX_W{1'b0}};
    end else if (src_take) begin
      pass_beat <= src_last ? {BEAT_IDX_W{1'b0}} : pass_beat + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (launch_pass) begin
      out_handle <= lq_head_handle;
    end
    if (src_take && stamp_beat) begin
      crc_patch <= patch_next;
    end
  end

  assign pass_data = stamp_beat ?
      {src_data[BEAT_W-1:B5_HANDLE_LSB+HANDLE_FIELD_W], stamp_field} :
      crc_beat ? {src_data[B7_CRC_LSB+:CRC_W] ^ crc_patch, src_data[B7_CRC_LSB-1:0]} : src_data;

  // PASS OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_pass_tvalid <= 1'b0;
      m_pass_tlast  <= 1'b0;
    end else begin
      if (src_take) begin
        m_pass_tvalid <= 1'b1;
        m_pass_tlast  <= src_last;
      end else if (m_pass_tready) begin
        m_pass_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (src_take) begin
      m_pass_tdata <= pass_data;
    end
  end

  // REJECT OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_rej_tvalid <= 1'b0;
    end else begin
      if (launch_rej) begin
        m_rej_tvalid <= 1'b1;
      end else if (m_rej_tready) begin
        m_rej_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (launch_rej) begin
      m_rej_tdata <= lq_head_record;
    end
  end

  // COMPLETION
  // Ring beats go back in the cycle of the last handshake, so that sptr_rx can count them
  // in its ready decision of that cycle. The counter event is registered.
  assign tx_ring_release       = final_accept;
  assign tx_ring_release_beats = out_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_cnt_valid <= 1'b0;
      tx_cnt_code  <= {REASON_W{1'b0}};
    end else begin
      tx_cnt_valid <= final_accept;
      if (final_accept) begin
        tx_cnt_code <= out_code;
      end
    end
  end

endmodule

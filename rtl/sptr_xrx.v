// Execution report input with framing, field extraction and CRC check.
module sptr_xrx (
    input wire clk,
    input wire rst_n,

    input  wire        s_exe_tvalid,
    output reg         s_exe_tready,
    input  wire [63:0] s_exe_tdata,
    input  wire [ 7:0] s_exe_tkeep,
    input  wire        s_exe_tlast,

    input wire core_ready,

    output reg        xrx_rpt_valid,
    output reg [ 1:0] xrx_rpt_verdict,
    output reg [ 1:0] xrx_rpt_kind,
    output reg [15:0] xrx_rpt_handle,
    output reg [39:0] xrx_rpt_qty,
    output reg [31:0] xrx_rpt_price
);

  // Shared localparam files, of which this unit uses a part.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEATS_W = 3;  // 0 to 4
  localparam [BEATS_W-1:0] FULL_BEATS = REPORT_BEATS;
  localparam [7:0] RPT_TYPE_LAST = RPT_TYPE_VENUE_REJECT;

  // PORT SIDE
  // Nothing behind the port ever stalls, so ready only waits for the end of the sweep.
  wire               port_accept;
  reg  [BEATS_W-1:0] port_count;  // beats of the open report, saturating at 4

  assign port_accept = s_exe_tvalid & s_exe_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_exe_tready <= 1'b0;
      port_count   <= {BEATS_W{1'b0}};
    end else begin
      s_exe_tready <= core_ready;
      if (port_accept && s_exe_tlast) begin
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
  reg [BEATS_W-1:0] in_index_r;  // beat number, 4 for the dropped tail
  reg               in_end_r;  // last stored beat of its report
  reg               in_first_r;
  reg               in_fourth_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_r  <= 1'b0;
      in_last_r   <= 1'b0;
      in_index_r  <= {BEATS_W{1'b0}};
      in_end_r    <= 1'b0;
      in_first_r  <= 1'b0;
      in_fourth_r <= 1'b0;
    end else begin
      in_valid_r <= port_accept;
      in_end_r <= port_accept & (port_count < FULL_BEATS) &
          (s_exe_tlast | (port_count == FULL_BEATS - 1));
      if (port_accept) begin
        in_last_r   <= s_exe_tlast;
        in_index_r  <= port_count;
        in_first_r  <= port_count == 0;
        in_fourth_r <= port_count == FULL_BEATS - 1;
      end
    end
  end

  always @(posedge clk) begin
    if (port_accept) begin
      in_data_r <= s_exe_tdata;
      in_keep_r <= s_exe_tkeep;
    end
  end

  // BEAT DECODE
  wire beat_stored;
  wire beat_is_0;
  wire beat_is_1;

  assign beat_stored = in_valid_r & ~in_index_r[BEATS_W-1];
  assign beat_is_0   = in_valid_r & in_first_r;
  assign beat_is_1   = beat_stored & (in_index_r == 3'd1);

  // FIELD CAPTURE
  wire [               7:0] beat_type;
  reg  [    RPT_KIND_W-1:0] fld_kind;
  reg  [HANDLE_FIELD_W-1:0] fld_handle;
  reg  [       PRICE_W-1:0] fld_price;
  reg  [         QTY_W-1:0] fld_qty;

  assign beat_type = in_data_r[XB0_TYPE_LSB+:8];

  always @(posedge clk) begin
    if (beat_is_0) begin
      fld_kind   <= beat_type[RPT_KIND_W-1:0] - RPT_TYPE_FILL[RPT_KIND_W-1:0];
      fld_handle <= in_data_r[XB0_HANDLE_LSB+:HANDLE_FIELD_W];
      fld_price  <= in_data_r[XB0_PRICE_LSB+:PRICE_W];
    end
    if (beat_is_1) begin
      fld_qty <= in_data_r[XB1_QTY_LSB+:QTY_W];
    end
  end

  // FRAMING
  reg  bad_header;
  reg  bad_keep;
  wire bad_header_next;
  wire bad_keep_next;
  wire framing_bad;

  assign bad_header_next = beat_is_0 ?
      ((beat_type < RPT_TYPE_FILL) | (beat_type > RPT_TYPE_LAST) |
       (in_data_r[XB0_LEN_LSB+:8] != MSG_LEN_REPORT)) : bad_header;
  assign bad_keep_next = beat_stored ?
      ((~beat_is_0 & bad_keep) | (in_keep_r != {KEEP_W{1'b1}})) : bad_keep;

  // Only a fourth beat can pass, and then the flags of beats 0 to 2 are already registered.
  assign framing_bad = ~in_fourth_r | ~in_last_r | bad_header | bad_keep |
      (in_keep_r != {KEEP_W{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_header <= 1'b0;
      bad_keep   <= 1'b0;
    end else begin
      bad_header <= bad_header_next;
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

  // Beat 3 carries the CRC in its upper half, so only its lower half is folded in.
  assign crc_bad = (~crc_half) != in_data_r[XB3_CRC_LSB+:CRC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state <= {CRC_W{1'b1}};
    end else if (beat_stored) begin
      crc_state <= crc_beat;
    end
  end

  // VERDICT
  wire [XRV_W-1:0] rpt_verdict;

  assign rpt_verdict = framing_bad ? XRV_FRAMING : crc_bad ? XRV_CRC : XRV_OK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xrx_rpt_valid   <= 1'b0;
      xrx_rpt_verdict <= XRV_OK;
    end else begin
      xrx_rpt_valid <= in_end_r;
      if (in_end_r) begin
        xrx_rpt_verdict <= rpt_verdict;
      end
    end
  end

  // Fields are copied for every report; only those with verdict OK are used downstream.
  always @(posedge clk) begin
    if (in_end_r) begin
      xrx_rpt_kind   <= fld_kind;
      xrx_rpt_handle <= fld_handle;
      xrx_rpt_qty    <= fld_qty;
      xrx_rpt_price  <= fld_price;
    end
  end

endmodule

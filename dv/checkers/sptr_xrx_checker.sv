// Assertions bound into sptr_xrx.
module sptr_xrx_checker (
    input logic clk,
    input logic rst_n,

    input logic        s_exe_tvalid,
    input logic        s_exe_tready,
    input logic [63:0] s_exe_tdata,
    input logic [ 7:0] s_exe_tkeep,
    input logic        s_exe_tlast,
    input logic        core_ready,

    input logic        xrx_rpt_valid,
    input logic [ 1:0] xrx_rpt_verdict,
    input logic [ 1:0] xrx_rpt_kind,
    input logic [15:0] xrx_rpt_handle,
    input logic [39:0] xrx_rpt_qty,
    input logic [31:0] xrx_rpt_price
);

  // Shared localparam files, of which the checker uses a part.
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INPUT STREAM
  // The sender's own rules, checked so that a broken environment is reported here.
  a_in_valid_held :
  assert property (s_exe_tvalid && !s_exe_tready |=> s_exe_tvalid);
  logic [BEAT_W+KEEP_W:0] in_payload;
  assign in_payload = {s_exe_tdata, s_exe_tkeep, s_exe_tlast};
  a_in_payload_stable :
  assert property (s_exe_tvalid && !s_exe_tready |=> $stable(in_payload));

  // READY
  // Low in reset and until every sweep has ended, then high until the next reset. The reset
  // check waits for a second edge in reset, because a reset that is low from time zero has
  // no falling edge to start the asynchronous branch in simulation.
  a_not_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_exe_tready);
  a_ready_after_sweep :
  assert property (s_exe_tready |-> $past(core_ready));
  a_ready_stays :
  assert property (core_ready |=> s_exe_tready);
  a_ready_never_falls :
  assert property (s_exe_tready |=> s_exe_tready);

  // REFERENCE FRAMER
  // Bytes are gathered at the port and the verdict and fields are formed byte by byte with a
  // bitwise CRC, independently of the unit's beat-wide datapath.
  function automatic logic [31:0] crc32_bytes(input logic [255:0] bytes, input int count);
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < count; i++) begin
      crc ^= {24'd0, bytes[8*i+:8]};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  logic         accept;
  int           port_beats;  // beats of the open report, saturating at 5
  logic [255:0] port_bytes;
  logic         port_keep_ok;
  logic         anchor;
  logic [255:0] anchor_bytes;
  logic         anchor_keep_ok;
  logic         anchor_full;

  assign accept = s_exe_tvalid && s_exe_tready;
  assign anchor = accept && port_beats < REPORT_BEATS &&
      (s_exe_tlast || port_beats == REPORT_BEATS - 1);

  always_comb begin
    anchor_bytes = port_bytes;
    if (port_beats < REPORT_BEATS) begin
      anchor_bytes[64*port_beats+:64] = s_exe_tdata;
    end
    anchor_keep_ok = port_keep_ok && (s_exe_tkeep == 8'hFF);
    anchor_full = port_beats == REPORT_BEATS - 1 && s_exe_tlast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_beats   <= 0;
      port_bytes   <= '0;
      port_keep_ok <= 1'b1;
    end else if (accept) begin
      if (s_exe_tlast) begin
        port_beats   <= 0;
        port_bytes   <= '0;
        port_keep_ok <= 1'b1;
      end else begin
        port_beats <= (port_beats < REPORT_BEATS + 1) ? port_beats + 1 : port_beats;
        if (port_beats < REPORT_BEATS) begin
          port_bytes   <= anchor_bytes;
          port_keep_ok <= anchor_keep_ok;
        end
      end
    end
  end

  logic [ 1:0] ref_verdict;
  logic [ 7:0] ref_type;
  logic [ 7:0] ref_len;
  logic [31:0] ref_crc;
  logic [31:0] ref_crc_field;

  always_comb begin
    ref_type = anchor_bytes[7:0];
    ref_len = anchor_bytes[15:8];
    ref_crc = crc32_bytes(anchor_bytes, 28);
    ref_crc_field = anchor_bytes[28*8+:32];
    if (!anchor_full || !anchor_keep_ok || ref_type < 8'h11 || ref_type > 8'h14 ||
        ref_len != 8'd32) begin
      ref_verdict = XRV_FRAMING;
    end else if (ref_crc != ref_crc_field) begin
      ref_verdict = XRV_CRC;
    end else begin
      ref_verdict = XRV_OK;
    end
  end

  // Two cycles from the anchor to the report output.
  logic        ref_valid [1:2];
  logic [ 1:0] ref_verd  [1:2];
  logic [ 1:0] ref_kind  [1:2];
  logic [15:0] ref_handle[1:2];
  logic [39:0] ref_qty   [1:2];
  logic [31:0] ref_price [1:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid[1] <= 1'b0;
      ref_valid[2] <= 1'b0;
    end else begin
      ref_valid[1] <= anchor;
      ref_valid[2] <= ref_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    ref_verd[1]   <= ref_verdict;
    ref_kind[1]   <= ref_type[1:0] - 2'd1;
    ref_handle[1] <= anchor_bytes[31:16];
    ref_price[1]  <= anchor_bytes[63:32];
    ref_qty[1]    <= anchor_bytes[64+:40];
    ref_verd[2]   <= ref_verd[1];
    ref_kind[2]   <= ref_kind[1];
    ref_handle[2] <= ref_handle[1];
    ref_price[2]  <= ref_price[1];
    ref_qty[2]    <= ref_qty[1];
  end

  // REPORT OUTPUT
  a_one_output_per_report :
  assert property (xrx_rpt_valid == ref_valid[2]);
  a_verdict :
  assert property (xrx_rpt_valid |-> xrx_rpt_verdict == ref_verd[2]);
  a_fields :
  assert property (xrx_rpt_valid && xrx_rpt_verdict == XRV_OK |->
      xrx_rpt_kind == ref_kind[2] && xrx_rpt_handle == ref_handle[2] &&
      xrx_rpt_qty == ref_qty[2] && xrx_rpt_price == ref_price[2]);
  a_verdict_code :
  assert property (xrx_rpt_valid |-> xrx_rpt_verdict != 2'd3);
  a_ok_spacing :
  assert property (xrx_rpt_valid && xrx_rpt_verdict == XRV_OK |=>
      !(xrx_rpt_valid && xrx_rpt_verdict == XRV_OK) [* REPORT_BEATS - 1]);

endmodule

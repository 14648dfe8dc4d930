// Gate-X cover points of the open-order unit: report against handle state, free list.
module sptr_cover_oot #(
    parameter HANDLE_AW = 14
) (
    input logic        clk,
    input logic        rst_n,
    input logic        oot_sweep_done,
    input logic        xrx_rpt_valid,
    input logic [ 1:0] xrx_rpt_verdict,
    input logic [ 1:0] xrx_rpt_kind,
    input logic [15:0] xrx_rpt_handle,
    input logic        expo_ord_take,
    input logic        expo_ord_commit,
    input logic        oot_hdl_valid,
    input logic        oot_hdl_perr,
    input logic [13:0] oot_hdl_head,
    input logic        oot_cnt_valid,
    input logic [ 3:0] oot_cnt_code,
    input logic [14:0] oot_free_count
);

  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_stage.vh"

  localparam HANDLES = 1 << HANDLE_AW;
  localparam DROP_LAG = OOT_WR_OFS - XRX_VERDICT_OFS;  // verdict to the drop count

  // Handle states
  localparam [1:0] STATE_OPEN = 2'd0;
  localparam [1:0] STATE_CLOSED = 2'd1;  // opened since the sweep, now closed or free
  localparam [1:0] STATE_NEVER = 2'd2;
  localparam [1:0] STATE_RANGE = 2'd3;

  // REPORTS IN FLIGHT
  // Reports with verdict OK, from the verdict to the cycle in which a drop is counted.
  logic [ 1:0] pipe_kind  [DROP_LAG];
  logic [15:0] pipe_handle[DROP_LAG];
  logic        pipe_ok    [DROP_LAG];
  logic        opened     [HANDLES];

  logic        at_drop;
  logic [ 1:0] drop_kind;
  logic [15:0] drop_handle;
  logic        handle_in_range;
  logic        sample_valid;
  logic [ 1:0] sample_state;

  assign at_drop = pipe_ok[DROP_LAG-1];
  assign drop_kind = pipe_kind[DROP_LAG-1];
  assign drop_handle = pipe_handle[DROP_LAG-1];
  assign handle_in_range = drop_handle < HANDLES;

  // A report not dropped here has found its entry open and applies.
  always_comb begin
    sample_valid = 1'b0;
    sample_state = STATE_OPEN;
    if (at_drop && !oot_cnt_valid) begin
      sample_valid = 1'b1;
    end else if (at_drop && oot_cnt_code == XOUT_NOT_OPEN) begin
      sample_valid = 1'b1;
      if (!handle_in_range) sample_state = STATE_RANGE;
      else if (opened[drop_handle[HANDLE_AW-1:0]]) sample_state = STATE_CLOSED;
      else sample_state = STATE_NEVER;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DROP_LAG; i++) pipe_ok[i] <= 1'b0;
      for (int i = 0; i < HANDLES; i++) opened[i] <= 1'b0;
    end else begin
      pipe_ok[0]     <= xrx_rpt_valid && xrx_rpt_verdict == XRV_OK;
      pipe_kind[0]   <= xrx_rpt_kind;
      pipe_handle[0] <= xrx_rpt_handle;
      for (int i = 1; i < DROP_LAG; i++) begin
        pipe_ok[i]     <= pipe_ok[i-1];
        pipe_kind[i]   <= pipe_kind[i-1];
        pipe_handle[i] <= pipe_handle[i-1];
      end
      if (expo_ord_commit && oot_hdl_valid && !oot_hdl_perr)
        opened[oot_hdl_head[HANDLE_AW-1:0]] <= 1'b1;
      if (sample_valid && sample_state == STATE_OPEN) opened[drop_handle[HANDLE_AW-1:0]] <= 1'b1;
    end
  end

  // FREE LIST
  logic popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) popped <= 1'b0;
    else if (expo_ord_take && oot_hdl_valid) popped <= 1'b1;
  end

  // COVER POINTS

  default clocking cb @(posedge clk);
  endclocking

  covergroup cg_x_report @(posedge clk);
    cp_report_kind: coverpoint drop_kind iff (rst_n && sample_valid) {
      bins kind[] = {[RPT_FILL : RPT_VENUE_REJECT]};
    }
    cp_handle_state: coverpoint sample_state iff (rst_n && sample_valid) {
      bins open = {STATE_OPEN};
      bins closed_or_free = {STATE_CLOSED};
      bins never_opened = {STATE_NEVER};
      bins out_of_range = {STATE_RANGE};
    }
    x_report_state: cross cp_report_kind, cp_handle_state;
  endgroup

  cg_x_report cg_x_report_inst = new();

  c_free_empty :
  cover property (disable iff (!rst_n) oot_sweep_done && oot_free_count == 15'd0);
  c_free_full_again :
  cover property (disable iff (!rst_n) oot_sweep_done && popped && oot_free_count == HANDLES);
  c_order_no_handle :
  cover property (disable iff (!rst_n) expo_ord_take && !oot_hdl_valid);

endmodule

// Exposure-stage cover points: access wait and report against order spacing.
module sptr_cover_expo #(
    parameter ACCT_AW = 12,
    parameter GATE_X  = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        expo_sweep_done,
    input logic        rx_job_valid,
    input logic [15:0] rx_job_acct,
    input logic        sched_rpt_valid,
    input logic [11:0] sched_rpt_acct,
    input logic        csr_xacc_req,
    input logic        expo_xacc_done
);

  `include "sptr_stage.vh"

  localparam ACCESS_WAIT_MAX = 3;  // cycles a job can hold off an access in the Gate build
  localparam ACCESS_DONE_OFS = 3;  // done after the arrival
  localparam SPACING_MAX = 16;

  logic [31:0] cycle;

  // ACCESS WAIT
  // Counted from the rise of the request once the sweep has ended.
  logic        req_q;
  logic        access_timed;
  logic [31:0] access_rise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle        <= '0;
      req_q        <= 1'b0;
      access_timed <= 1'b0;
      access_rise  <= '0;
    end else begin
      cycle <= cycle + 32'd1;
      req_q <= csr_xacc_req;
      if (csr_xacc_req && !req_q) begin
        access_timed <= expo_sweep_done;
        access_rise  <= cycle;
      end
      if (expo_xacc_done) access_timed <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  if (GATE_X == 0) begin : g_gate
    c_access_wait_max :
    cover property (disable iff (!rst_n)
        expo_xacc_done && access_timed &&
        cycle - access_rise == ACCESS_WAIT_MAX + ACCESS_DONE_OFS);
  end else begin : g_gate_x
    // REPORT AND ORDER OF ONE ACCOUNT
    // Both arrive 29 cycles after their j0 (job B's for a report), so the j0 spacing is the
    // spacing at the exposure stage.
    logic                 order_seen;
    logic [         31:0] order_cycle;
    logic [  ACCT_AW-1:0] order_acct;
    logic                 report_seen;
    logic [         31:0] report_cycle;
    logic [  ACCT_AW-1:0] report_acct;
    logic                 order_in_range;
    logic                 report_in_range;
    logic [         31:0] order_then_report;
    logic [         31:0] report_then_order;

    assign order_in_range = rx_job_acct < (1 << ACCT_AW);
    assign report_in_range = sched_rpt_acct < (1 << ACCT_AW);
    assign order_then_report = cycle - order_cycle;
    assign report_then_order = cycle - report_cycle;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_seen   <= 1'b0;
        order_cycle  <= '0;
        order_acct   <= '0;
        report_seen  <= 1'b0;
        report_cycle <= '0;
        report_acct  <= '0;
      end else begin
        if (rx_job_valid) begin
          order_seen  <= order_in_range;
          order_cycle <= cycle;
          order_acct  <= rx_job_acct[ACCT_AW-1:0];
        end
        if (sched_rpt_valid) begin
          report_seen  <= report_in_range;
          report_cycle <= cycle;
          report_acct  <= sched_rpt_acct[ACCT_AW-1:0];
        end
      end
    end

    covergroup cg_x_spacing @(posedge clk);
      cp_order_then_report: coverpoint order_then_report
          iff (rst_n && sched_rpt_valid && report_in_range && order_seen &&
               order_acct == sched_rpt_acct[ACCT_AW-1:0]) {
        bins gap[] = {[EXPO_GAP : EXPO_GAP + 2]};
        bins more = {[EXPO_GAP + 3 : SPACING_MAX]};
      }
      cp_report_then_order: coverpoint report_then_order
          iff (rst_n && rx_job_valid && order_in_range && report_seen &&
               report_acct == rx_job_acct[ACCT_AW-1:0]) {
        bins gap[] = {[EXPO_GAP : EXPO_GAP + 2]};
        bins more = {[EXPO_GAP + 3 : SPACING_MAX]};
      }
    endgroup

    cg_x_spacing cg_x_spacing_inst = new();
  end

endmodule

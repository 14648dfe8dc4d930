// Gate-X cover points of the job scheduler: reports and accesses waiting at their bounds.
module sptr_cover_sched (
    input logic       clk,
    input logic       rst_n,
    input logic       core_ready,
    input logic       oot_rpt_valid,
    input logic       csr_xacc_req,
    input logic       sched_job_valid,
    input logic [1:0] sched_job_kind,
    input logic       sched_xacc_go
);

  `include "sptr_stage.vh"

  localparam QUEUE = 8;

  logic [31:0] cycle;

  // REPORT WAIT
  // Reports leave the queue in arrival order, so a FIFO of arrival cycles gives each wait.
  logic [31:0] ready_cycle[QUEUE];
  logic [ 2:0] ready_wr;
  logic [ 2:0] ready_rd;
  logic        report_issue;
  logic [31:0] report_wait;

  assign report_issue = sched_job_valid && sched_job_kind == JOB_RPT_A;
  assign report_wait  = cycle - ready_cycle[ready_rd];

  // ACCESS WAIT
  logic        req_q;
  logic        access_timed;
  logic [31:0] access_rise;
  logic [31:0] access_wait;

  assign access_wait = cycle - access_rise - BOOK_ARRIVE_OFS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle        <= '0;
      ready_wr     <= '0;
      ready_rd     <= '0;
      req_q        <= 1'b0;
      access_timed <= 1'b0;
      access_rise  <= '0;
    end else begin
      cycle <= cycle + 32'd1;
      if (oot_rpt_valid) begin
        ready_cycle[ready_wr] <= cycle;
        ready_wr              <= ready_wr + 3'd1;
      end
      if (report_issue) ready_rd <= ready_rd + 3'd1;
      req_q <= csr_xacc_req;
      if (csr_xacc_req && !req_q) begin
        access_timed <= core_ready;
        access_rise  <= cycle;
      end
      if (sched_xacc_go) access_timed <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  c_report_wait_max :
  cover property (disable iff (!rst_n) report_issue && report_wait == XQ_WAIT_MAX);
  c_access_wait_max_x :
  cover property (disable iff (!rst_n)
      sched_xacc_go && access_timed && access_wait == XACC_BOOK_MAX);

endmodule

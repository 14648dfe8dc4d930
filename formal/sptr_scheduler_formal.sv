// Formal harness of the Gate-X job scheduler under the specified traffic rates.
module sptr_scheduler_formal (
    input logic clk,
    input logic order_announce,
    input logic report_ready,
    input logic access_request,
    input logic sweep_end
);

  `include "sptr_msg.vh"
  `include "sptr_stage.vh"

  localparam JOB_DELAY = JOB_OFS - ANNOUNCE_OFS;
  localparam ACCESS_DONE_OFS = 3;  // go to done through the exposure access stages
  localparam AGE_W = 3;
  localparam WAIT_W = 4;

  // RESET
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // UNIT OUTPUTS
  logic                       sched_job_valid;
  logic [     JOB_KIND_W-1:0] sched_job_kind;
  logic                       sched_rpt_valid;
  logic                       sched_xacc_go;
  logic [                2:0] sched_queue_level;
  logic                       book_rpt;
  logic                       book_xacc;

  // TRAFFIC
  // Orders are announced at least ORDER_BEATS cycles apart and issue JOB_DELAY cycles later.
  // Records leave sptr_oot at least REPORT_BEATS cycles apart. A request rises at any time,
  // is held until done and is low in the cycle after, as the register block drives it.
  logic [      JOB_DELAY-1:0] announce_line;
  logic [ACCESS_DONE_OFS-1:0] go_line;
  logic                       core_ready;
  logic                       xacc_req;
  logic                       xacc_done;
  logic [                3:0] order_gap;
  logic [                2:0] report_gap;

  assign xacc_done = go_line[ACCESS_DONE_OFS-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announce_line <= '0;
      go_line       <= '0;
      core_ready    <= 1'b0;
      xacc_req      <= 1'b0;
      order_gap     <= 4'd15;
      report_gap    <= 3'd7;
    end else begin
      announce_line <= {announce_line, order_announce};
      go_line       <= {go_line, sched_xacc_go};
      core_ready    <= core_ready | sweep_end;
      xacc_req      <= xacc_req ? !xacc_done : access_request;
      order_gap     <= order_announce ? 4'd1 : (order_gap == 4'd15 ? order_gap : order_gap + 4'd1);
      report_gap    <= report_ready ? 3'd1 : (report_gap == 3'd7 ? report_gap : report_gap + 3'd1);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!order_announce || order_gap >= ORDER_BEATS);
      assume (!report_ready || report_gap >= REPORT_BEATS);
    end else begin
      assume (!order_announce && !report_ready);
    end
  end

  // UNIT
  assign book_rpt  = u_dut.book_rpt;
  assign book_xacc = u_dut.book_xacc;

  sptr_scheduler u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_ready       (core_ready),
      .rx_job_announce  (order_announce),
      .rx_job_valid     (announce_line[JOB_DELAY-1]),
      .rx_job_qty       ('0),
      .rx_job_price     ('0),
      .rx_job_settle    ('0),
      .tbl_ins_entry    ('0),
      .tbl_ins_perr     (1'b0),
      .oot_rpt_valid    (report_ready),
      .oot_rpt_handle   ('0),
      .oot_rpt_acct     ('0),
      .oot_rpt_side     (1'b0),
      .oot_rpt_issuer   ('0),
      .oot_rpt_outcome  ('0),
      .oot_rpt_close    (1'b0),
      .oot_rpt_qty_a    ('0),
      .oot_rpt_price_a  ('0),
      .oot_rpt_qty_b    ('0),
      .oot_rpt_price_b  ('0),
      .oot_rpt_settle   ('0),
      .oot_rpt_ins_entry('0),
      .oot_rpt_ins_perr (1'b0),
      .csr_xacc_req     (xacc_req),
      .expo_xacc_done   (xacc_done),
      .sched_job_valid  (sched_job_valid),
      .sched_job_kind   (sched_job_kind),
      .sched_job_qty    (),
      .sched_job_price  (),
      .sched_job_settle (),
      .sched_ins_entry  (),
      .sched_ins_perr   (),
      .sched_rpt_valid  (sched_rpt_valid),
      .sched_rpt_handle (),
      .sched_rpt_acct   (),
      .sched_rpt_side   (),
      .sched_rpt_issuer (),
      .sched_rpt_outcome(),
      .sched_rpt_close  (),
      .sched_xacc_go    (sched_xacc_go),
      .sched_queue_level(sched_queue_level)
  );

  // REPORT WAITS
  // Records book job A in arrival order, so a queue of ages gives the wait of the oldest.
  logic [AGE_W-1:0] report_age   [XQ_DEPTH];
  logic [      2:0] report_count;
  logic             report_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_count <= '0;
      report_over  <= 1'b0;
      for (int i = 0; i < XQ_DEPTH; i++) report_age[i] <= '0;
    end else begin
      for (int i = 0; i < XQ_DEPTH; i++) begin
        automatic int src = book_rpt ? i + 1 : i;
        automatic logic [AGE_W-1:0] age = (src < XQ_DEPTH) ? report_age[src] : '0;
        if (report_ready && i == int'(report_count) - (book_rpt ? 1 : 0)) begin
          report_age[i] <= AGE_W'(1);
        end else begin
          report_age[i] <= (age == '1) ? age : age + 1'b1;
        end
      end
      report_count <= report_count + report_ready - book_rpt;
      report_over  <= report_over | (report_count == XQ_DEPTH && report_ready && !book_rpt);
    end
  end

  // ACCESS WAIT
  logic [WAIT_W-1:0] access_wait;
  logic              xacc_waiting;

  assign xacc_waiting = u_dut.xacc_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_wait <= '0;
    end else if (xacc_waiting && !book_xacc) begin
      access_wait <= (access_wait == '1) ? access_wait : access_wait + 1'b1;
    end else begin
      access_wait <= '0;
    end
  end

  // ARRIVALS
  logic [ANNOUNCE_ARRIVE_OFS-1:0] order_line;
  logic [BOOK_ARRIVE_OFS-1:0] report_line;
  logic [BOOK_ARRIVE_OFS-1:0] access_line;
  logic order_arrival;
  logic report_arrival;
  logic arrival;
  logic arrival_last;

  assign order_arrival  = order_line[ANNOUNCE_ARRIVE_OFS-1];
  assign report_arrival = report_line[BOOK_ARRIVE_OFS-1];
  assign arrival        = order_arrival || report_arrival || sched_xacc_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_line   <= '0;
      report_line  <= '0;
      access_line  <= '0;
      arrival_last <= 1'b0;
    end else begin
      order_line   <= {order_line, order_announce};
      report_line  <= {report_line, book_rpt};
      access_line  <= {access_line, book_xacc};
      arrival_last <= arrival;
    end
  end

  // ACCESS IN FLIGHT
  logic access_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_open <= 1'b0;
    end else if (sched_xacc_go) begin
      access_open <= 1'b1;
    end else if (xacc_done) begin
      access_open <= 1'b0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      ap_report_wait : assert (report_count == 0 || report_age[0] <= XQ_WAIT_MAX);
      ap_queue_bound : assert (!report_over && report_count <= XQ_DEPTH);
      ap_queue_level : assert (sched_queue_level <= XQ_DEPTH);
      ap_access_wait : assert (!xacc_waiting || access_wait <= XACC_BOOK_MAX);
      ap_booking_with_request : assert (!book_xacc || (xacc_req && core_ready));
      ap_go_on_time : assert (sched_xacc_go == access_line[BOOK_ARRIVE_OFS-1]);
      ap_go_held : assert (!sched_xacc_go || (xacc_req && !access_open));
      ap_one_booking : assert (!(book_rpt && book_xacc));
      ap_no_booking_at_announce : assert (!order_announce || (!book_rpt && !book_xacc));
      ap_one_arrival : assert (32'(order_arrival) + 32'(report_arrival) + 32'(sched_xacc_go) <= 1);
      ap_arrivals_apart : assert (!(arrival && arrival_last));
      ap_order_slot :
      assert (!announce_line[JOB_DELAY-1] || (sched_job_valid && sched_job_kind == JOB_ORDER));
    end
  end

`ifdef COVER
  always_comb begin
    if (rst_n) begin
      cp_report_wait_max : cover (book_rpt && report_count != 0 && report_age[0] == XQ_WAIT_MAX);
      cp_access_wait_max : cover (book_xacc && access_wait == XACC_BOOK_MAX);
      cp_queue_two : cover (sched_queue_level == 2);
    end
  end
`endif

endmodule

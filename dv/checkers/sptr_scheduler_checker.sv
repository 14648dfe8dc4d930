// Assertions on the Gate-X job scheduler, bound to every sptr_scheduler.
module sptr_scheduler_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        core_ready,
    input logic        rx_job_announce,
    input logic        rx_job_valid,
    input logic        oot_rpt_valid,
    input logic [13:0] oot_rpt_handle,
    input logic        csr_xacc_req,
    input logic        expo_xacc_done,
    input logic        sched_job_valid,
    input logic [ 1:0] sched_job_kind,
    input logic        sched_rpt_valid,
    input logic [13:0] sched_rpt_handle,
    input logic        sched_xacc_go,
    input logic [ 2:0] sched_queue_level,
    input logic        book_rpt,
    input logic        book_xacc,
    input logic        xacc_waiting,
    input logic        queue_push,
    input logic        queue_pop
);

  // Shared localparam files, of which the checker uses a part.
  `include "sptr_stage.vh"

  // The assertions sample the reset through disable iff while the unit flops it
  // asynchronously, which lint reports on the unit's reset port.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic job_order;
  logic job_a;
  logic job_b;

  assign job_order = sched_job_valid && sched_job_kind == JOB_ORDER;
  assign job_a     = sched_job_valid && sched_job_kind == JOB_RPT_A;
  assign job_b     = sched_job_valid && sched_job_kind == JOB_RPT_B;

  // ORDER SLOTS
  // Every order job issues in its own cycle, and nothing is booked while an order is
  // announced, so its arrival is never displaced.
  a_order_slot :
  assert property (rx_job_valid |-> job_order);
  a_order_only_from_rx :
  assert property (job_order |-> rx_job_valid);
  a_no_booking_at_announce :
  assert property (rx_job_announce |-> !book_rpt && !book_xacc);
  a_one_booking :
  assert property (!(book_rpt && book_xacc));

  // REPORT JOBS
  a_b_follows_a :
  assert property (job_a |=> job_b);
  a_b_after_a :
  assert property (job_b |-> $past(job_a));
  a_context_with_b :
  assert property (sched_rpt_valid == job_b);
  a_a_is_booking :
  assert property (job_a == book_rpt);

  // ARRIVALS
  // Orders arrive at their j29, reports at job B's j29 and accesses on the go pulse. No two
  // arrivals are closer than EXPO_GAP.
  logic [J_EXPO_RD:1] order_history;
  logic [J_EXPO_RD:1] b_history;
  logic [EXPO_GAP-2:0] arrival_history;  // arrivals of the last EXPO_GAP - 1 cycles
  logic order_arrival;
  logic report_arrival;
  logic arrival;

  assign order_arrival  = order_history[J_EXPO_RD];
  assign report_arrival = b_history[J_EXPO_RD];
  assign arrival        = order_arrival || report_arrival || sched_xacc_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_history   <= '0;
      b_history       <= '0;
      arrival_history <= '0;
    end else begin
      order_history   <= {order_history[J_EXPO_RD-1:1], job_order};
      b_history       <= {b_history[J_EXPO_RD-1:1], job_b};
      arrival_history <= (EXPO_GAP - 1)'({arrival_history, arrival});
    end
  end

  a_arrivals_apart :
  assert property (arrival |-> arrival_history == '0);
  a_one_arrival :
  assert property ($onehot0({order_arrival, report_arrival, sched_xacc_go}));
  a_booking_to_report_arrival :
  assert property (book_rpt |-> ##BOOK_ARRIVE_OFS report_arrival);
  a_booking_to_access_arrival :
  assert property (book_xacc |-> ##BOOK_ARRIVE_OFS sched_xacc_go);
  a_announce_to_order_arrival :
  assert property (rx_job_announce |-> ##ANNOUNCE_ARRIVE_OFS order_arrival);

  // REPORT QUEUE
  a_queue_no_overflow :
  assert property (oot_rpt_valid |-> queue_push);
  a_queue_level :
  assert property (sched_queue_level <= XQ_DEPTH);
  a_queue_no_underflow :
  assert property (queue_pop |-> sched_queue_level != 0);

  // Every record issues job A within XQ_WAIT_MAX cycles of its arrival, and job B carries
  // the handle it was pushed with.
  longint unsigned cycle;
  longint unsigned pushed_at[$];
  logic [13:0] pushed_handle[$];
  logic [13:0] issued_handle[$];
  int unsigned oldest_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      pushed_at.delete();
      pushed_handle.delete();
      issued_handle.delete();
    end else begin
      cycle <= cycle + 1;
      if (job_b && issued_handle.size() != 0) begin
        void'(issued_handle.pop_front());
      end
      if (oot_rpt_valid) begin
        pushed_at.push_back(cycle);
        pushed_handle.push_back(oot_rpt_handle);
      end
      if (job_a && pushed_at.size() != 0) begin
        void'(pushed_at.pop_front());
        issued_handle.push_back(pushed_handle.pop_front());
      end
    end
  end

  always_comb begin
    oldest_wait = (pushed_at.size() == 0) ? 0 : int'(cycle - pushed_at[0]);
  end

  a_report_wait :
  assert property (pushed_at.size() != 0 |-> oldest_wait <= XQ_WAIT_MAX)
  else $error("a report waited %0d cycles in the queue", oldest_wait);
  a_a_has_record :
  assert property (job_a |-> pushed_at.size() != 0 || oot_rpt_valid);
  a_b_handle :
  assert property (job_b |-> issued_handle.size() != 0 && sched_rpt_handle == issued_handle[0]);

  // EXPOSURE ACCESS
  // A waiting access books within XACC_BOOK_MAX cycles, once per request, and never before
  // every sweep has ended.
  int unsigned access_wait;
  logic access_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_wait      <= 0;
      access_in_flight <= 1'b0;
    end else begin
      access_wait <= (xacc_waiting && !book_xacc) ? access_wait + 1 : 0;
      if (book_xacc) begin
        access_in_flight <= 1'b1;
      end else if (expo_xacc_done) begin
        access_in_flight <= 1'b0;
      end
    end
  end

  a_access_wait :
  assert property (xacc_waiting |-> access_wait <= XACC_BOOK_MAX)
  else $error("an access waited %0d cycles to book", access_wait);
  a_access_once :
  assert property (book_xacc |-> !access_in_flight && csr_xacc_req);
  a_access_ready :
  assert property (book_xacc |-> core_ready);
  a_go_in_flight :
  assert property (sched_xacc_go |-> access_in_flight);

  // COVER
  c_report_max_wait :
  cover property (pushed_at.size() != 0 && oldest_wait == XQ_WAIT_MAX);
  c_arrivals_at_gap :
  cover property (arrival ##EXPO_GAP arrival);
  c_queue_two :
  cover property (sched_queue_level == 2);

endmodule

// Unit bench of the report framer and the open-order table, checked by their bound checkers.
module tb_sptr_oot #(
    parameter int HANDLE_AW = 4
);
  `include "sptr_msg.vh"
  `include "sptr_reason.vh"
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"

  localparam int HANDLES = 1 << HANDLE_AW;
  localparam int FREE_DELAY = R_FREE;  // record at r0 or later to the handle push
  localparam int DRAIN_CYCLES = 200;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic             s_exe_tvalid;
  logic             s_exe_tready;
  logic [     63:0] s_exe_tdata;
  logic [      7:0] s_exe_tkeep;
  logic             s_exe_tlast;
  logic             core_ready;
  logic             xrx_rpt_valid;
  logic [      1:0] xrx_rpt_verdict;
  logic [      1:0] xrx_rpt_kind;
  logic [     15:0] xrx_rpt_handle;
  logic [     39:0] xrx_rpt_qty;
  logic [     31:0] xrx_rpt_price;
  logic             oot_sweep_done;
  logic             rx_job_valid;
  logic [     15:0] rx_job_acct;
  logic [     15:0] rx_job_instr;
  logic             rx_job_side;
  logic [     39:0] rx_job_qty;
  logic [     31:0] rx_job_price;
  logic [     31:0] rx_job_settle;
  logic [      9:0] ins_issuer;
  logic             expo_ord_take;
  logic             expo_ord_commit;
  logic             oot_hdl_valid;
  logic             oot_hdl_perr;
  logic [     13:0] oot_hdl_head;
  logic             oot_xlkp_valid;
  logic [     13:0] oot_xlkp_instr;
  logic [INS_W-1:0] tbl_x_ins_entry;
  logic             tbl_x_ins_perr;
  logic             oot_rpt_valid;
  logic [     13:0] oot_rpt_handle;
  logic [     11:0] oot_rpt_acct;
  logic             oot_rpt_side;
  logic [      9:0] oot_rpt_issuer;
  logic [      3:0] oot_rpt_outcome;
  logic             oot_rpt_close;
  logic [     39:0] oot_rpt_qty_a;
  logic [     31:0] oot_rpt_price_a;
  logic [     39:0] oot_rpt_qty_b;
  logic [     31:0] oot_rpt_price_b;
  logic [     31:0] oot_rpt_settle;
  logic [INS_W-1:0] oot_rpt_ins_entry;
  logic             oot_rpt_ins_perr;
  logic             expo_rpt_free;
  logic [     13:0] expo_rpt_free_handle;
  logic             csr_oot_req;
  logic             csr_oot_rdbk;
  logic [     15:0] csr_oot_index;
  logic [OOT_W-1:0] csr_oot_wdata;
  logic             csr_oot_inject;
  logic             oot_cmd_done;
  logic [OOT_W-1:0] oot_cmd_rdata;
  logic             oot_cmd_rperr;
  logic             csr_inject_free;
  logic             oot_inject_free_used;
  logic             oot_cnt_valid;
  logic [      3:0] oot_cnt_code;
  logic [     14:0] oot_free_count;
  logic [     14:0] oot_lost_count;
  logic             oot_overflow;
  logic             oot_perr_valid;
  logic [      3:0] oot_perr_table;
  logic [     15:0] oot_perr_index;

  assign core_ready = oot_sweep_done;

  sptr_xrx u_xrx (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_exe_tvalid   (s_exe_tvalid),
      .s_exe_tready   (s_exe_tready),
      .s_exe_tdata    (s_exe_tdata),
      .s_exe_tkeep    (s_exe_tkeep),
      .s_exe_tlast    (s_exe_tlast),
      .core_ready     (core_ready),
      .xrx_rpt_valid  (xrx_rpt_valid),
      .xrx_rpt_verdict(xrx_rpt_verdict),
      .xrx_rpt_kind   (xrx_rpt_kind),
      .xrx_rpt_handle (xrx_rpt_handle),
      .xrx_rpt_qty    (xrx_rpt_qty),
      .xrx_rpt_price  (xrx_rpt_price)
  );

  sptr_oot #(
      .HANDLE_AW(HANDLE_AW)
  ) u_oot (
      .clk                 (clk),
      .rst_n               (rst_n),
      .oot_sweep_done      (oot_sweep_done),
      .xrx_rpt_valid       (xrx_rpt_valid),
      .xrx_rpt_verdict     (xrx_rpt_verdict),
      .xrx_rpt_kind        (xrx_rpt_kind),
      .xrx_rpt_handle      (xrx_rpt_handle),
      .xrx_rpt_qty         (xrx_rpt_qty),
      .xrx_rpt_price       (xrx_rpt_price),
      .rx_job_valid        (rx_job_valid),
      .rx_job_acct         (rx_job_acct),
      .rx_job_instr        (rx_job_instr),
      .rx_job_side         (rx_job_side),
      .rx_job_qty          (rx_job_qty),
      .rx_job_price        (rx_job_price),
      .rx_job_settle       (rx_job_settle),
      .ins_issuer          (ins_issuer),
      .expo_ord_take       (expo_ord_take),
      .expo_ord_commit     (expo_ord_commit),
      .oot_hdl_valid       (oot_hdl_valid),
      .oot_hdl_perr        (oot_hdl_perr),
      .oot_hdl_head        (oot_hdl_head),
      .oot_xlkp_valid      (oot_xlkp_valid),
      .oot_xlkp_instr      (oot_xlkp_instr),
      .tbl_x_ins_entry     (tbl_x_ins_entry),
      .tbl_x_ins_perr      (tbl_x_ins_perr),
      .oot_rpt_valid       (oot_rpt_valid),
      .oot_rpt_handle      (oot_rpt_handle),
      .oot_rpt_acct        (oot_rpt_acct),
      .oot_rpt_side        (oot_rpt_side),
      .oot_rpt_issuer      (oot_rpt_issuer),
      .oot_rpt_outcome     (oot_rpt_outcome),
      .oot_rpt_close       (oot_rpt_close),
      .oot_rpt_qty_a       (oot_rpt_qty_a),
      .oot_rpt_price_a     (oot_rpt_price_a),
      .oot_rpt_qty_b       (oot_rpt_qty_b),
      .oot_rpt_price_b     (oot_rpt_price_b),
      .oot_rpt_settle      (oot_rpt_settle),
      .oot_rpt_ins_entry   (oot_rpt_ins_entry),
      .oot_rpt_ins_perr    (oot_rpt_ins_perr),
      .expo_rpt_free       (expo_rpt_free),
      .expo_rpt_free_handle(expo_rpt_free_handle),
      .csr_oot_req         (csr_oot_req),
      .csr_oot_rdbk        (csr_oot_rdbk),
      .csr_oot_index       (csr_oot_index),
      .csr_oot_wdata       (csr_oot_wdata),
      .csr_oot_inject      (csr_oot_inject),
      .oot_cmd_done        (oot_cmd_done),
      .oot_cmd_rdata       (oot_cmd_rdata),
      .oot_cmd_rperr       (oot_cmd_rperr),
      .csr_inject_free     (csr_inject_free),
      .oot_inject_free_used(oot_inject_free_used),
      .oot_cnt_valid       (oot_cnt_valid),
      .oot_cnt_code        (oot_cnt_code),
      .oot_free_count      (oot_free_count),
      .oot_lost_count      (oot_lost_count),
      .oot_overflow        (oot_overflow),
      .oot_perr_valid      (oot_perr_valid),
      .oot_perr_table      (oot_perr_table),
      .oot_perr_index      (oot_perr_index)
  );

  // The table unit is not present; its held entry is a fixed pattern.
  assign tbl_x_ins_entry = {INS_W{1'b1}};
  assign tbl_x_ins_perr  = 1'b0;

  // TEST STATE
  string test_name;
  int run_cycles;
  int errors;
  bit traffic_on;
  bit reports_dense;
  bit parity_on;
  int reports_sent;
  int reports_seen;
  int outcome_count[XOUT_COUNT];
  bit held[int];  // handles open at the venue: taken and not yet closed
  int last_report[int];  // cycle of the last report sent on a handle
  int locked;  // handle of an open commit in progress, never reported meanwhile
  bit corrupt[int];  // entries committed with inverted parity and not rewritten since
  bit commands_dense;
  bit need_outcomes;
  bit take_always;  // every order decision takes the head
  int boundary_fills;  // fills seen on that handle
  int boundary_handle;  // handle the order of a boundary case takes
  int wait_max[2];  // longest request to done, commit and read-back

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

  function automatic int pick_handle();
    int keys[$];
    int h;
    foreach (held[k]) if (k != locked) keys.push_back(k);
    if (keys.size() != 0 && $urandom_range(0, 9) < 8) begin
      h = keys[$urandom_range(0, keys.size()-1)];
    end else begin
      case ($urandom_range(
          0, 3
      ))
        0: h = $urandom_range(0, 16'hFFFF);
        1: h = HANDLES + $urandom_range(0, 3);
        default: h = $urandom_range(0, HANDLES - 1);
      endcase
      if (h == locked) h = HANDLES;
    end
    last_report[h] = cycle;
    return h;
  endfunction

  // REPORT DRIVER
  // One report: 0 good, 1 CRC error, 2 bad type, 3 short, 4 long, 5 bad keep, 6 bad length.
  task automatic send_report(input int flaw, input int handle = -1, input int kind = -1);
    logic [255:0] bytes;
    int beats;
    int bad_keep_beat;
    bytes = '0;
    bytes[7:0] = 8'h11 + 8'((kind < 0) ? $urandom_range(0, 3) : kind);
    bytes[15:8] = 8'd32;
    bytes[31:16] = 16'((handle < 0) ? pick_handle() : handle);
    // A closing report on a corrupt entry loses its handle until reset.
    if (flaw == 0 && bytes[7:0] != 8'h12 && corrupt.exists(int'(bytes[31:16]))) begin
      held.delete(int'(bytes[31:16]));
    end
    bytes[63:32] = $urandom;
    bytes[64+:40] = ($urandom_range(0, 3) == 0) ?
        40'($urandom_range(0, 3)) : {8'($urandom_range(0, 1)), 32'($urandom_range(0, 2000))};
    bytes[104+:120] = {$urandom, $urandom, $urandom, $urandom};
    if (flaw == 2) bytes[7:0] = ($urandom_range(0, 1) != 0) ? 8'h10 : 8'h15;
    if (flaw == 6) bytes[15:8] = 8'd31;
    bytes[224+:32] = crc32_bytes(bytes, 28);
    if (flaw == 1) bytes[224+$urandom_range(0, 31)] ^= 1'b1;
    beats = (flaw == 3) ? $urandom_range(1, 3) : (flaw == 4) ? $urandom_range(5, 7) : 4;
    bad_keep_beat = (flaw == 5) ? $urandom_range(0, 3) : -1;
    for (int b = 0; b < beats; b++) begin
      s_exe_tvalid <= 1'b1;
      s_exe_tdata  <= (b < 4) ? bytes[64*b+:64] : {$urandom, $urandom};
      s_exe_tkeep  <= (b == bad_keep_beat) ? 8'h7F : 8'hFF;
      s_exe_tlast  <= (b == beats - 1);
      @(negedge clk);
      while (!s_exe_tready) @(negedge clk);
    end
    s_exe_tvalid <= 1'b0;
    s_exe_tlast  <= 1'b0;
    reports_sent++;
  endtask

  task automatic report_traffic();
    while (traffic_on) begin
      int roll;
      roll = $urandom_range(0, 19);
      if (roll < 12) send_report(0);
      else send_report(roll - 12 > 6 ? 3 : roll - 12);
      if (!reports_dense && $urandom_range(0, 3) == 0) repeat ($urandom_range(1, 6)) @(negedge clk);
    end
  endtask

  // ORDER DRIVER
  // An order job every 8 to 12 cycles; its decision comes 32 cycles later.
  int decide_at[$];

  task automatic order_traffic();
    while (traffic_on) begin
      rx_job_valid  <= 1'b1;
      rx_job_acct   <= 16'($urandom_range(0, 4095));
      rx_job_instr  <= 16'($urandom_range(0, 16383));
      rx_job_side   <= 1'($urandom);
      rx_job_qty    <= {8'($urandom_range(0, 1)), 32'($urandom_range(1, 2000))};
      rx_job_price  <= $urandom;
      rx_job_settle <= $urandom;
      ins_issuer    <= 10'($urandom);
      decide_at.push_back(cycle + J_DECIDE);
      @(negedge clk);
      rx_job_valid <= 1'b0;
      repeat ($urandom_range(ORDER_BEATS - 1, ORDER_BEATS + 3)) @(negedge clk);
    end
  endtask

  always @(negedge clk) begin
    expo_ord_take   <= 1'b0;
    expo_ord_commit <= 1'b0;
    if (decide_at.size() != 0 && decide_at[0] == cycle) begin
      void'(decide_at.pop_front());
      if (take_always || $urandom_range(0, 9) < 8) begin
        expo_ord_take   <= 1'b1;
        expo_ord_commit <= oot_hdl_valid && !oot_hdl_perr;
        if (oot_hdl_valid && !oot_hdl_perr) begin
          held[int'(oot_hdl_head)] = 1'b1;
          corrupt.delete(int'(oot_hdl_head));
        end
      end
    end
  end

  // HANDLE RETURN
  // A closing record returns its handle at r34, between 34 and 38 cycles after the record,
  // and never two returns closer than 2 cycles.
  int free_at[$];
  int free_handle[$];
  int last_free;

  always @(posedge clk) begin
    if (rst_n && oot_rpt_valid) begin
      reports_seen++;
      if ((oot_rpt_outcome == XOUT_FILL || oot_rpt_outcome == XOUT_OVERFILL) &&
          int'(oot_rpt_handle) == boundary_handle) begin
        boundary_fills++;
      end
      outcome_count[oot_rpt_outcome]++;
      if (oot_rpt_close) begin
        int at;
        held.delete(int'(oot_rpt_handle));
        at = cycle + FREE_DELAY + $urandom_range(0, XQ_WAIT_MAX);
        if (at < last_free + 2) at = last_free + 2;
        last_free = at;
        free_at.push_back(at);
        free_handle.push_back(int'(oot_rpt_handle));
      end
    end
    if (rst_n && oot_cnt_valid) begin
      reports_seen++;
      outcome_count[oot_cnt_code]++;
    end
  end

  always @(negedge clk) begin
    expo_rpt_free <= 1'b0;
    if (free_at.size() != 0 && free_at[0] <= cycle) begin
      void'(free_at.pop_front());
      expo_rpt_free        <= 1'b1;
      expo_rpt_free_handle <= 14'(free_handle.pop_front());
    end
  end

  // SOFTWARE COMMANDS
  // Read-back of any handle; a commit rewrites a held handle open or closes it, or writes a
  // closed entry to a handle that is not held.
  task automatic command(input bit rdbk, input int index, input logic [OOT_W-1:0] entry,
                         input bit inject);
    int waited;
    @(negedge clk);
    csr_oot_req    <= 1'b1;
    csr_oot_rdbk   <= rdbk;
    csr_oot_index  <= 16'(index);
    csr_oot_wdata  <= entry;
    csr_oot_inject <= inject;
    @(posedge clk);
    waited = 0;
    while (!oot_cmd_done) begin
      @(posedge clk);
      waited++;
    end
    if (oot_sweep_done && waited > wait_max[rdbk]) wait_max[rdbk] = waited;
    if (!rdbk && inject) corrupt[index] = 1'b1;
    if (!rdbk && !inject) corrupt.delete(index);
    csr_oot_req <= 1'b0;
    @(negedge clk);
  endtask

  task automatic command_traffic();
    while (traffic_on) begin
      int h;
      logic [OOT_W-1:0] entry;
      repeat (commands_dense ? $urandom_range(0, 2) : $urandom_range(5, 60)) @(negedge clk);
      h = $urandom_range(0, HANDLES - 1);
      if ($urandom_range(0, 2) == 0) begin
        command(1'b1, h, '0, 1'b0);
      end else begin
        entry = {$urandom, $urandom, $urandom, $urandom, $urandom};
        entry[OOT_REM_LSB+:QTY_W] = 40'($urandom_range(0, 3000));
        // Open only a handle that is open at the venue and has no report in flight.
        entry[OOT_OPEN] = held.exists(h) && $urandom_range(0, 3) != 0 && !corrupt.exists(h) &&
            (!last_report.exists(h) || cycle - last_report[h] > 24);
        if (!entry[OOT_OPEN]) entry[OOT_REM_LSB+:QTY_W] = '0;
        if (entry[OOT_OPEN]) locked = h;
        command(1'b0, h, entry, parity_on && $urandom_range(0, 5) == 0);
        locked = -1;
        // A handle closed by software is never returned, so the bench stops reporting on it.
        if (!entry[OOT_OPEN]) held.delete(h);
      end
    end
  endtask

  task automatic free_inject_traffic();
    while (traffic_on) begin
      repeat ($urandom_range(50, 300)) @(negedge clk);
      if (parity_on) begin
        csr_inject_free <= 1'b1;
        @(negedge clk);
        while (!oot_inject_free_used && traffic_on) @(negedge clk);
        csr_inject_free <= 1'b0;
      end
    end
  endtask

  // RUN
  task automatic start_reset();
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    held.delete();
    decide_at.delete();
    free_at.delete();
    free_handle.delete();
    last_free = 0;
    locked = -1;
    last_report.delete();
    corrupt.delete();
    reports_sent = 0;
    reports_seen = 0;
    csr_oot_req <= 1'b0;
    csr_inject_free <= 1'b0;
    while (!s_exe_tready) @(negedge clk);
  endtask

  task automatic run_traffic(input int cycles);
    traffic_on = 1'b1;
    fork
      report_traffic();
      order_traffic();
      command_traffic();
      free_inject_traffic();
      begin
        repeat (cycles) @(negedge clk);
        traffic_on = 1'b0;
      end
    join
  endtask

  // A commit that opens a free handle, against the rule, and a fill that closes it: the push
  // finds the list full, is discarded and sets the sticky flag.
  task automatic overflow_case();
    logic [OOT_W-1:0] entry;
    int h;
    $assertoff(0, u_oot.u_oot_checker.a_free_of_held);
    $assertoff(0, u_oot.u_oot_checker.a_free_no_overflow);
    $assertoff(0, u_oot.u_oot_checker.a_list_closed);
    $assertoff(0, u_oot.u_oot_checker.a_record_held);
    h = $urandom_range(0, HANDLES - 1);
    entry = '0;
    entry[OOT_OPEN] = 1'b1;
    entry[OOT_REM_LSB+:QTY_W] = 40'd100;
    command(1'b0, h, entry, 1'b0);
    held[h] = 1'b1;
    locked  = -1;
    while (held.exists(h)) send_report(0);
    repeat (FREE_DELAY + XQ_WAIT_MAX + 8) @(negedge clk);
    if (!oot_overflow || oot_free_count != HANDLES) begin
      $error("overflow flag %0b, free count %0d after a push into a full list", oot_overflow,
             oot_free_count);
      errors++;
    end
    $asserton(0, u_oot.u_oot_checker.a_free_of_held);
    $asserton(0, u_oot.u_oot_checker.a_free_no_overflow);
  endtask

  // An order takes the head h, and a fill on h is anchored d cycles from a = j0 + 29, the
  // first anchor whose select sees the entry written at the decision. With a report of
  // another open handle just before, that report writes in the decision cycle and the entry
  // waits one cycle in its register.
  task automatic boundary_case(input int d, input bit with_push);
    int h;
    int other;
    int k;
    int fills_before;
    int keys[$];
    while (!oot_hdl_valid || oot_hdl_perr) @(negedge clk);
    h = int'(oot_hdl_head);
    boundary_handle = h;
    other = -1;
    foreach (held[x]) if (x != h) keys.push_back(x);
    if (keys.size() != 0) other = keys[0];
    k = cycle;
    fills_before = boundary_fills;
    fork
      begin
        rx_job_valid  <= 1'b1;
        rx_job_acct   <= 16'($urandom_range(0, 4095));
        rx_job_instr  <= 16'($urandom_range(0, 16383));
        rx_job_side   <= 1'($urandom);
        rx_job_qty    <= 40'd500;
        rx_job_price  <= $urandom;
        rx_job_settle <= $urandom;
        ins_issuer    <= 10'($urandom);
        decide_at.push_back(cycle + J_DECIDE);
        @(negedge clk);
        rx_job_valid <= 1'b0;
      end
      begin
        repeat (J_DECIDE - 3 - 3 - REPORT_BEATS + d) @(negedge clk);
        if (with_push && other >= 0) send_report(0, other, 1);
        else repeat (REPORT_BEATS) @(negedge clk);
        send_report(0, h, 0);
      end
    join
    repeat (XQ_OFS + 4) @(negedge clk);
    // The fill sees the new entry exactly when d >= 0.
    if ((boundary_fills != fills_before) != (d >= 0)) begin
      $error("fill %0d cycles from the boundary: %0s", d,
             (d >= 0) ? "missed the order's entry" : "saw the order's entry early");
      errors++;
    end
    repeat (R_FREE + XQ_WAIT_MAX + 8) @(negedge clk);
  endtask

  // One order takes handle 0 and a cancel returns it with inverted parity at the tail. Orders
  // then take every other handle and meet the corrupt head, which is lost, and the list is
  // left empty with no corrupt head showing.
  task automatic one_order();
    rx_job_valid  <= 1'b1;
    rx_job_acct   <= 16'($urandom_range(0, 4095));
    rx_job_instr  <= 16'($urandom_range(0, 16383));
    rx_job_side   <= 1'($urandom);
    rx_job_qty    <= 40'd500;
    rx_job_price  <= $urandom;
    rx_job_settle <= $urandom;
    ins_issuer    <= 10'($urandom);
    decide_at.push_back(cycle + J_DECIDE);
    @(negedge clk);
    rx_job_valid <= 1'b0;
    repeat (ORDER_BEATS - 1) @(negedge clk);
  endtask

  task automatic lost_head_case();
    int h;
    take_always = 1'b1;
    h = int'(oot_hdl_head);
    one_order();
    repeat (J_DECIDE) @(negedge clk);
    csr_inject_free <= 1'b1;
    send_report(0, h, RPT_CANCEL);
    while (!oot_inject_free_used) @(negedge clk);
    csr_inject_free <= 1'b0;
    repeat (8) @(negedge clk);
    for (int n = 0; n < HANDLES; n++) one_order();
    repeat (J_DECIDE + 8) @(negedge clk);
    if (oot_hdl_valid || oot_hdl_perr || oot_lost_count != 1 || oot_free_count != 0) begin
      $error("after the corrupt head: valid %0b perr %0b lost %0d free %0d", oot_hdl_valid,
             oot_hdl_perr, oot_lost_count, oot_free_count);
      errors++;
    end
  endtask

  task automatic read_all();
    for (int h = 0; h < HANDLES; h++) command(1'b1, h, '0, 1'b0);
  endtask

  initial begin
    errors = 0;
    s_exe_tvalid = 1'b0;
    s_exe_tlast = 1'b0;
    s_exe_tdata = '0;
    s_exe_tkeep = '0;
    rx_job_valid = 1'b0;
    expo_ord_take = 1'b0;
    expo_ord_commit = 1'b0;
    expo_rpt_free = 1'b0;
    expo_rpt_free_handle = '0;
    csr_oot_req = 1'b0;
    csr_oot_rdbk = 1'b0;
    csr_oot_index = '0;
    csr_oot_wdata = '0;
    csr_oot_inject = 1'b0;
    csr_inject_free = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    run_cycles = 20000;
    void'($value$plusargs("cycles=%d", run_cycles));
    reports_dense = test_name == "dense" || test_name == "commands";
    commands_dense = test_name == "commands";
    parity_on = test_name == "parity" || test_name == "commands";
    $display("test %0s, %0d handles, %0d cycles", test_name, HANDLES, run_cycles);

    start_reset();
    if (test_name == "reset") begin
      for (int r = 0; r < 4; r++) begin
        fork
          run_traffic(run_cycles);
          begin
            repeat ($urandom_range(100, run_cycles / 2)) @(negedge clk);
            rst_n <= 1'b0;
          end
        join_any
        disable fork;
        traffic_on = 1'b0;
        s_exe_tvalid <= 1'b0;
        rx_job_valid <= 1'b0;
        start_reset();
      end
    end
    if (test_name == "boundary") begin
      take_always = 1'b1;
      for (int d = -3; d <= 3; d++) begin
        boundary_case(d, 1'b0);
        boundary_case(d, 1'b1);
      end
    end else if (test_name == "lost_head") begin
      lost_head_case();
    end else if (test_name == "overflow") begin
      overflow_case();
    end else begin
      run_traffic(run_cycles);
    end
    repeat (DRAIN_CYCLES) @(negedge clk);
    read_all();

    if (reports_seen != reports_sent) begin
      $error("%0d reports sent, %0d outcomes seen", reports_sent, reports_seen);
      errors++;
    end
    $display("outcomes %p, free %0d, lost %0d, longest command wait %0d (commit) %0d (read-back)",
             outcome_count, oot_free_count, oot_lost_count, wait_max[0], wait_max[1]);
    // Random traffic must reach every outcome of the table. The directed tests and the
    // command test, whose injected commits lose most handles at small sizes, need not.
    need_outcomes = test_name == "mixed" || test_name == "dense" || test_name == "parity" ||
        test_name == "reset";
    for (int k = 0; k < XOUT_COUNT && need_outcomes; k++) begin
      if (k != XOUT_UNPRICED && k != XOUT_EXPO_PARITY && outcome_count[k] == 0 &&
          (parity_on || k != XOUT_ENTRY_PARITY)) begin
        $error("outcome %0d never seen", k);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

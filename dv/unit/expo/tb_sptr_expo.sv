module tb_sptr_expo #(
    parameter int INSTR_AW  = 4,
    parameter int ACCT_AW   = 3,
    parameter int ISSUER_AW = 2
);
  `include "sptr_stage.vh"
  `include "sptr_tbl.vh"

  // An access arrives at its own j29 in the first cycle with its request high, the sweep ended
  // and no job at j28 to j30, and its done pulse follows a fixed time later
  localparam int XACC_DONE_LAT = 3;  // arrival to expo_xacc_done
  localparam int XACC_WAIT_MAX = 6;  // request to done, after the sweep
  localparam int BLOCK_FIRST = J_EXPO_RD - 1;
  localparam int BLOCK_LAST = J_EXPO_RD + 1;
  localparam int EVENT_LAT = J_DECIDE - J_EXPO_RD;  // arrival to its parity event
  localparam int PRINT_LIMIT = 40;
  localparam int ACCT_SIZE = 1 << ACCT_AW;
  localparam int ISSUER_SIZE = 1 << ISSUER_AW;
  localparam int INSTR_SIZE = 1 << INSTR_AW;
  localparam int SWEEP_MAX = (ACCT_SIZE > ISSUER_SIZE ? ACCT_SIZE : ISSUER_SIZE) + 64;
  localparam longint unsigned MAX64 = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int GAP_BINS = 10;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // DUT PORTS
  logic                      expo_sweep_done;
  logic                      rx_job_valid;
  logic [              15:0] rx_job_acct;
  logic [              15:0] rx_job_instr;
  logic                      rx_job_side;
  logic [ISSUER_FIELD_W-1:0] ins_issuer;
  logic [              63:0] acc_buy_limit;
  logic [              63:0] acc_sell_limit;
  logic [              63:0] iss_limit;
  logic                      accr_valid;
  logic [              63:0] accr_notional;
  logic                      chk_other_ok;
  logic                      expo_acct_ok;
  logic                      expo_iss_ok;
  logic                      expo_perr;
  logic                      csr_xacc_req;
  logic [         XOP_W-1:0] csr_xacc_op;
  logic                      csr_xacc_target;
  logic [              11:0] csr_xacc_index;
  logic [              63:0] csr_xacc_a;
  logic [              63:0] csr_xacc_b;
  logic                      csr_xacc_inject;
  logic                      expo_xacc_done;
  logic [              63:0] expo_xacc_ra;
  logic [              63:0] expo_xacc_rb;
  logic                      expo_xacc_perr;
  logic                      expo_perr_valid;
  logic [      TBL_ID_W-1:0] expo_perr_table;
  logic [   TBL_INDEX_W-1:0] expo_perr_index;

  sptr_expo #(
      .INSTR_AW (INSTR_AW),
      .ACCT_AW  (ACCT_AW),
      .ISSUER_AW(ISSUER_AW)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .expo_sweep_done(expo_sweep_done),
      .rx_job_valid   (rx_job_valid),
      .rx_job_acct    (rx_job_acct),
      .rx_job_instr   (rx_job_instr),
      .rx_job_side    (rx_job_side),
      .ins_issuer     (ins_issuer),
      .acc_buy_limit  (acc_buy_limit),
      .acc_sell_limit (acc_sell_limit),
      .iss_limit      (iss_limit),
      .accr_valid     (accr_valid),
      .accr_notional  (accr_notional),
      .chk_other_ok   (chk_other_ok),
      .expo_acct_ok   (expo_acct_ok),
      .expo_iss_ok    (expo_iss_ok),
      .expo_perr      (expo_perr),
      .csr_xacc_req   (csr_xacc_req),
      .csr_xacc_op    (csr_xacc_op),
      .csr_xacc_target(csr_xacc_target),
      .csr_xacc_index (csr_xacc_index),
      .csr_xacc_a     (csr_xacc_a),
      .csr_xacc_b     (csr_xacc_b),
      .csr_xacc_inject(csr_xacc_inject),
      .expo_xacc_done (expo_xacc_done),
      .expo_xacc_ra   (expo_xacc_ra),
      .expo_xacc_rb   (expo_xacc_rb),
      .expo_xacc_perr (expo_xacc_perr),
      .expo_perr_valid(expo_perr_valid),
      .expo_perr_table(expo_perr_table),
      .expo_perr_index(expo_perr_index)
  );

  // ORDERS AND ACCESSES
  class order_t;
    int              id;
    int unsigned     start;  // j0 cycle
    int unsigned     arrival;
    int              acct;
    int              instr;
    int              issuer;
    bit              side;
    bit              acct_in;
    bit              iss_in;
    longint unsigned buy_limit;
    longint unsigned sell_limit;
    longint unsigned iss_limit;
    longint unsigned notional;
    bit              other_ok;
    bit              processed;
    bit              exp_perr;
    bit              exp_acct_ok;
    bit              exp_iss_ok;
    bit              exp_commit;
    bit              observed;
    bit              seen_perr;
    bit              seen_acct_ok;
    bit              seen_iss_ok;
  endclass

  class access_t;
    int              id;
    int              op;
    int              target;
    int              index;
    longint unsigned a;
    longint unsigned b;
    bit              inject;
    int unsigned     start;
    int unsigned     done;
    int unsigned     arrival;
    longint unsigned exp_ra;
    longint unsigned exp_rb;
    bit              exp_perr;
  endclass

  typedef struct {
    int          table_id;
    int          index;
    int unsigned cycle;
  } event_t;

  // CHECK COUNTERS
  typedef enum int {
    K_ACCT_OK,
    K_ISS_OK,
    K_PERR,
    K_XACC_RA,
    K_XACC_RB,
    K_XACC_PERR,
    K_XACC_WAIT,
    K_EVENT,
    K_PROTOCOL,
    K_RESET,
    K_COUNT
  } kind_t;

  string       kind_name  [K_COUNT];
  int unsigned checks     [K_COUNT];
  int unsigned fails      [K_COUNT];
  int unsigned fail_total;

  initial begin
    kind_name[K_ACCT_OK]   = "expo_acct_ok";
    kind_name[K_ISS_OK]    = "expo_iss_ok";
    kind_name[K_PERR]      = "expo_perr";
    kind_name[K_XACC_RA]   = "expo_xacc_ra";
    kind_name[K_XACC_RB]   = "expo_xacc_rb";
    kind_name[K_XACC_PERR] = "expo_xacc_perr";
    kind_name[K_XACC_WAIT] = "access wait bound";
    kind_name[K_EVENT]     = "parity events";
    kind_name[K_PROTOCOL]  = "done, sweep and arrival rules";
    kind_name[K_RESET]     = "outputs in reset";
  end

  int unsigned now;

  function automatic void fail(kind_t kind, string text);
    fails[kind]++;
    fail_total++;
    if (fail_total <= PRINT_LIMIT) $error("cycle %0d: %0s", now, text);
  endfunction

  function automatic void check_bit(kind_t kind, logic seen, bit expected, string what);
    checks[kind]++;
    if (seen !== expected)
      fail(kind, $sformatf("%0s %0s seen %b expected %b", kind_name[kind], what, seen, expected));
  endfunction

  function automatic void check_word(kind_t kind, logic [63:0] seen, longint unsigned expected,
                                     string what);
    checks[kind]++;
    if (seen !== expected)
      fail(kind, $sformatf(
           "%0s %0s seen %0d (0x%0h) expected %0d (0x%0h)",
           kind_name[kind],
           what,
           seen,
           seen,
           expected,
           expected
           ));
  endfunction

  // MODEL OF THE WORDS
  longint unsigned m_buy [int];
  longint unsigned m_sell[int];
  longint unsigned m_open[int];
  bit              m_abad[int];
  bit              m_ibad[int];

  function automatic longint unsigned word_of(ref longint unsigned words[int], input int index);
    return words.exists(index) ? words[index] : 64'd0;
  endfunction

  function automatic bit bad_of(ref bit flags[int], input int index);
    return flags.exists(index) ? flags[index] : 1'b0;
  endfunction

  function automatic void model_clear();
    m_buy.delete();
    m_sell.delete();
    m_open.delete();
    m_abad.delete();
    m_ibad.delete();
  endfunction

  // Signed adjustment with saturation at zero and at 2^64 - 1
  function automatic longint unsigned add_saturating(longint unsigned value,
                                                     longint unsigned delta);
    bit [64:0] sum;
    if (!delta[63]) begin
      sum = {1'b0, value} + {1'b0, delta};
      return sum[64] ? MAX64 : sum[63:0];
    end
    return (-delta > value) ? 64'd0 : value + delta;
  endfunction

  // COVER POINTS
  typedef enum int {
    C_GAP2,
    C_GAP3,
    C_GAP4,
    C_ACCT_AFTER_WRITE2,
    C_ACCT_AFTER_WRITE3,
    C_ACCT_AFTER_WRITE4,
    C_ISS_AFTER_WRITE2,
    C_ISS_AFTER_WRITE3,
    C_ISS_AFTER_WRITE4,
    C_ORDER_AFTER_ACCESS2,
    C_ACCESS_AFTER_ORDER2,
    C_COMMIT,
    C_EXACT_ACCT,
    C_EXACT_ISS,
    C_OVER_ACCT,
    C_OVER_ISS,
    C_SUM_WRAPS,
    C_OTHER_FAIL,
    C_ORDER_PERR,
    C_ORDER_PERR_BOTH,
    C_ACCESS_PERR,
    C_INJECT_WRITE,
    C_REPAIR,
    C_ADJUST_BAD,
    C_SAT_ZERO,
    C_SAT_MAX,
    C_ACCT_OUT,
    C_INSTR_OUT,
    C_ISSUER_OUT,
    C_ACCESS_IN_SWEEP,
    C_RESET_IN_TRAFFIC,
    C_COUNT
  } cover_t;

  string       cover_name[C_COUNT];
  int unsigned cover_hits[C_COUNT];
  bit          cover_need[C_COUNT];

  initial begin
    cover_name[C_GAP2]                = "arrivals 2 cycles apart";
    cover_name[C_GAP3]                = "arrivals 3 cycles apart";
    cover_name[C_GAP4]                = "arrivals 4 cycles apart";
    cover_name[C_ACCT_AFTER_WRITE2]   = "account word read 2 cycles after its write";
    cover_name[C_ACCT_AFTER_WRITE3]   = "account word read 3 cycles after its write";
    cover_name[C_ACCT_AFTER_WRITE4]   = "account word read 4 cycles after its write";
    cover_name[C_ISS_AFTER_WRITE2]    = "issuer word read 2 cycles after its write";
    cover_name[C_ISS_AFTER_WRITE3]    = "issuer word read 3 cycles after its write";
    cover_name[C_ISS_AFTER_WRITE4]    = "issuer word read 4 cycles after its write";
    cover_name[C_ORDER_AFTER_ACCESS2] = "order 2 cycles after an access to its account";
    cover_name[C_ACCESS_AFTER_ORDER2] = "access 2 cycles after an order of its account";
    cover_name[C_COMMIT]              = "order commits";
    cover_name[C_EXACT_ACCT]          = "account side taken exactly to its limit";
    cover_name[C_EXACT_ISS]           = "issuer taken exactly to its limit";
    cover_name[C_OVER_ACCT]           = "account side one cent over its limit";
    cover_name[C_OVER_ISS]            = "issuer one cent over its limit";
    cover_name[C_SUM_WRAPS]           = "open plus notional above 2^64 - 1";
    cover_name[C_OTHER_FAIL]          = "limits hold, other checks fail";
    cover_name[C_ORDER_PERR]          = "order reads a bad word";
    cover_name[C_ORDER_PERR_BOTH]     = "order reads two bad words";
    cover_name[C_ACCESS_PERR]         = "access reads a bad word";
    cover_name[C_INJECT_WRITE]        = "write with inverted parity";
    cover_name[C_REPAIR]              = "set repairs a bad word";
    cover_name[C_ADJUST_BAD]          = "adjust of a bad word";
    cover_name[C_SAT_ZERO]            = "adjust saturates at zero";
    cover_name[C_SAT_MAX]             = "adjust saturates at 2^64 - 1";
    cover_name[C_ACCT_OUT]            = "account field out of range";
    cover_name[C_INSTR_OUT]           = "instrument field out of range";
    cover_name[C_ISSUER_OUT]          = "issuer out of range";
    cover_name[C_ACCESS_IN_SWEEP]     = "access requested during the sweep";
    cover_name[C_RESET_IN_TRAFFIC]    = "reset in traffic";
  end

  function automatic void hit(cover_t point);
    cover_hits[point]++;
  endfunction

  int unsigned gap_hist                                                              [GAP_BINS];
  int unsigned acct_key_hist                                                         [GAP_BINS];
  int unsigned iss_key_hist                                                          [GAP_BINS];

  // TEST KNOBS
  string       test_name;
  bit          configured;
  int          run_cycles;
  int          job_spacing_mode;  // 0 random, 1 every 8 cycles
  int          access_pct;  // chance an idle access port starts an access in a cycle
  int          inject_pct;
  int          tight_pct;
  int          other_fail_pct;
  int          reset_every;  // cycles between resets in traffic, 0 for none
  int          out_of_range_pct;
  int          access_idle_max;  // extra idle cycles after each access, at most

  // STIMULUS KEYS
  typedef int key_list_t[$];
  key_list_t acct_keys;
  key_list_t iss_keys;
  key_list_t ins_keys;

  function automatic int pick(ref int keys[$]);
    return keys[$urandom_range(keys.size()-1)];
  endfunction

  function automatic void choose_keys();
    int value;
    acct_keys.delete();
    iss_keys.delete();
    ins_keys.delete();
    acct_keys.push_back($urandom_range(1) ? 0 : ACCT_SIZE - 1);
    while (acct_keys.size() < (ACCT_SIZE < 3 ? ACCT_SIZE : 3)) begin
      value = $urandom_range(ACCT_SIZE - 1);
      if (!(value inside {acct_keys})) acct_keys.push_back(value);
    end
    iss_keys.push_back($urandom_range(1) ? 0 : ISSUER_SIZE - 1);
    while (iss_keys.size() < (ISSUER_SIZE < 2 ? ISSUER_SIZE : 2)) begin
      value = $urandom_range(ISSUER_SIZE - 1);
      if (!(value inside {iss_keys})) iss_keys.push_back(value);
    end
    for (int i = 0; i < 4; i++) ins_keys.push_back($urandom_range(INSTR_SIZE - 1));
    ins_keys.push_back(INSTR_SIZE - 1);
  endfunction

  // Random value of random size, so small, wide and extreme values all occur
  function automatic longint unsigned rand_amount();
    longint unsigned value;
    value = {$urandom, $urandom};
    case ($urandom_range(
        9
    ))
      0: return 64'd0;
      1: return MAX64 - $urandom_range(3);
      2: return value >> $urandom_range(1, 63);
      3, 4: return value % 64'd1_000_000_000;
      default: return value % 64'd100_000_000_000;
    endcase
  endfunction

  // Limit against the value the order is expected to meet, mostly near the exact boundary
  function automatic longint unsigned rand_limit(longint unsigned open, longint unsigned notional);
    bit [64:0] sum;
    sum = {1'b0, open} + {1'b0, notional};
    if ($urandom_range(99) >= tight_pct) return ($urandom_range(3) == 0) ? MAX64 : MAX64 >> 1;
    if (sum[64]) return MAX64 - $urandom_range(1);
    case ($urandom_range(
        5
    ))
      0, 1, 2: return sum[63:0];
      3: return sum[63:0] - 1;
      4: return sum[63:0] + 1;
      default: return sum[63:0] - $urandom_range(1000);
    endcase
  endfunction

  // DRIVER STATE
  order_t inflight[$];
  int unsigned job_starts[$];  // j0 of recent jobs, for the access slot
  order_t pending[$];  // not yet through the model, in arrival order
  access_t active;
  access_t forced[$];
  bit req_drop;
  int access_idle;
  int job_count;
  int access_count;
  int unsigned last_job;
  int unsigned next_job;
  bit traffic_on;
  bit access_on;
  int reset_left;
  bit reset_release;
  bit access_after_reset;
  bit sweep_seen;
  int unsigned sweep_cycle;
  int unsigned reset_rise;
  bit monitor_on;
  int reset_edges;
  int resets_done;
  int unsigned last_arrival;
  bit any_arrival;
  int unsigned acct_last_use[int];
  int unsigned iss_last_use[int];
  int unsigned acct_last_write[int];
  int unsigned iss_last_write[int];
  int acct_last_kind[int];  // 0 order, 1 access
  event_t exp_events[$];
  event_t seen_events[$];
  int orders_checked;
  int accesses_checked;

  function automatic void drive_jobs_idle();
    rx_job_valid   = 1'b0;
    rx_job_acct    = $urandom;
    rx_job_instr   = $urandom;
    rx_job_side    = $urandom;
    ins_issuer     = $urandom;
    acc_buy_limit  = {$urandom, $urandom};
    acc_sell_limit = {$urandom, $urandom};
    iss_limit      = {$urandom, $urandom};
    accr_valid     = 1'b0;
    accr_notional  = {$urandom, $urandom};
    chk_other_ok   = 1'b0;
  endfunction

  function automatic void drive_access_idle();
    csr_xacc_req    = 1'b0;
    csr_xacc_op     = $urandom;
    csr_xacc_target = $urandom;
    csr_xacc_index  = $urandom;
    csr_xacc_a      = {$urandom, $urandom};
    csr_xacc_b      = {$urandom, $urandom};
    csr_xacc_inject = $urandom;
  endfunction

  function automatic void drive_access(access_t x);
    csr_xacc_req    = 1'b1;
    csr_xacc_op     = x.op;
    csr_xacc_target = x.target;
    csr_xacc_index  = x.index;
    csr_xacc_a      = x.a;
    csr_xacc_b      = x.b;
    csr_xacc_inject = x.inject;
  endfunction

  // Drop everything in flight: reset loses jobs and the pending access, and the sweep
  // clears every word
  function automatic void flush_state();
    inflight.delete();
    pending.delete();
    job_starts.delete();
    active = null;
    req_drop = 1'b0;
    access_idle = 0;
    exp_events.delete();
    seen_events.delete();
    acct_last_use.delete();
    iss_last_use.delete();
    acct_last_write.delete();
    iss_last_write.delete();
    acct_last_kind.delete();
    any_arrival = 1'b0;
    sweep_seen  = 1'b0;
    model_clear();
  endfunction

  function automatic order_t new_order();
    order_t o;
    longint unsigned open;
    o = new();
    o.id = job_count++;
    o.start = now;
    o.arrival = now + J_EXPO_RD;
    o.acct = pick(acct_keys);
    o.instr = pick(ins_keys);
    o.issuer = pick(iss_keys);
    o.side = $urandom_range(1);
    if ($urandom_range(99) < out_of_range_pct)
      o.acct = ACCT_SIZE + $urandom_range(65535 - ACCT_SIZE);
    if ($urandom_range(99) < out_of_range_pct && INSTR_AW < 16)
      o.instr = INSTR_SIZE + $urandom_range(65535 - INSTR_SIZE);
    if ($urandom_range(99) < out_of_range_pct && ISSUER_AW < ISSUER_FIELD_W)
      o.issuer = ISSUER_SIZE + $urandom_range((1 << ISSUER_FIELD_W) - 1 - ISSUER_SIZE);
    o.acct_in = o.acct < ACCT_SIZE;
    o.iss_in = o.instr < INSTR_SIZE && o.issuer < ISSUER_SIZE;
    o.notional = rand_amount();
    open = o.side ? word_of(m_sell, o.acct) : word_of(m_buy, o.acct);
    o.buy_limit = o.side ? rand_amount() : rand_limit(open, o.notional);
    o.sell_limit = o.side ? rand_limit(open, o.notional) : rand_amount();
    o.iss_limit = rand_limit(word_of(m_open, o.issuer), o.notional);

    // the other checks of an order out of range always fail, as UNKNOWN
    o.other_ok = o.acct_in && o.iss_in && $urandom_range(99) >= other_fail_pct;
    return o;
  endfunction

  function automatic access_t new_access();
    access_t x;
    longint unsigned current;
    x = new();
    x.op = $urandom_range(99) < 34 ? XOP_READ : ($urandom_range(1) ? XOP_SET : XOP_ADJUST);
    x.target = $urandom_range(1);
    x.index = x.target ? pick(iss_keys) : pick(acct_keys);
    current = x.target ? word_of(m_open, x.index) : word_of(m_buy, x.index);
    case (x.op)
      XOP_SET: begin
        x.a = ($urandom_range(3) == 0) ? current : rand_amount();
        x.b = rand_amount();
      end
      XOP_ADJUST: begin
        case ($urandom_range(
            7
        ))
          0: x.a = -current;
          1: x.a = -current - 1;
          2: x.a = -rand_amount();
          3: x.a = MAX64 - current + $urandom_range(2);
          4: x.a = 64'h7FFF_FFFF_FFFF_FFFF;
          default: x.a = ($urandom_range(1) ? 64'd1 : -64'd1) * ($urandom % 64'd1_000_000_000);
        endcase
        x.b = ($urandom_range(1) ? -rand_amount() : rand_amount());
      end
      default: begin
        x.a = {$urandom, $urandom};
        x.b = {$urandom, $urandom};
      end
    endcase
    x.inject = x.op != XOP_READ && $urandom_range(99) < inject_pct;
    return x;
  endfunction

  function automatic access_t read_access(int target, int index);
    access_t x;
    x = new();
    x.op = XOP_READ;
    x.target = target;
    x.index = index;
    x.a = {$urandom, $urandom};
    x.b = {$urandom, $urandom};
    x.inject = 1'b0;
    return x;
  endfunction

  // DRIVER
  always @(negedge clk) begin
    now++;
    drive_jobs_idle();

    // reset in traffic, with an access offered in the first cycle after it
    if (reset_left > 0) begin
      rst_n = 1'b0;
      monitor_on = 1'b1;
      drive_access_idle();
      flush_state();
      reset_left--;
      reset_release = reset_left == 0;
    end else if (reset_release) begin
      rst_n = 1'b1;
      reset_release = 1'b0;
      reset_rise = now;
      drive_access_idle();
      if (access_after_reset) begin
        active = new_access();
        active.id = access_count++;
        active.start = now;
        drive_access(active);
        hit(C_ACCESS_IN_SWEEP);
      end
    end else if (rst_n) begin

      // jobs and their later stages
      if (traffic_on && sweep_seen && now >= next_job) begin
        order_t o;
        o = new_order();
        inflight.push_back(o);
        pending.push_back(o);
        job_starts.push_back(now);
        if (job_starts.size() > 16) void'(job_starts.pop_front());
        rx_job_valid   = 1'b1;
        rx_job_acct    = o.acct;
        rx_job_instr   = o.instr;
        rx_job_side    = o.side;
        ins_issuer     = o.issuer;
        acc_buy_limit  = o.buy_limit;
        acc_sell_limit = o.sell_limit;
        iss_limit      = o.iss_limit;
        last_job       = now;
        if (job_spacing_mode == 1) next_job = now + 8;
        else
          case ($urandom_range(
              9
          ))
            0, 1, 2, 3: next_job = now + 8;
            4, 5, 6, 7: next_job = now + 8 + $urandom_range(1, 4);
            default: next_job = now + 8 + $urandom_range(5, 40);
          endcase
      end
      foreach (inflight[i]) begin
        if (inflight[i].start + J_ACCR_OUT == now) begin
          accr_valid    = 1'b1;
          accr_notional = inflight[i].notional;
        end
        if (inflight[i].start + J_DECIDE == now) chk_other_ok = inflight[i].other_ok;
      end

      // access port: the request is held until done and dropped in the next cycle
      if (req_drop) begin
        drive_access_idle();
        req_drop = 1'b0;
        access_idle = $urandom_range(access_idle_max);
      end else if (active != null) begin
        drive_access(active);
      end else if (access_idle > 0) begin
        drive_access_idle();
        access_idle--;
      end else begin
        drive_access_idle();
        if (forced.size() > 0 && (sweep_seen || $urandom_range(1))) active = forced.pop_front();
        else if (access_on && $urandom_range(99) < access_pct) active = new_access();
        if (active != null) begin
          active.id = access_count++;
          active.start = now;
          drive_access(active);
          if (!sweep_seen) hit(C_ACCESS_IN_SWEEP);
        end
      end
    end
  end

  // MODEL STEP, IN ARRIVAL ORDER

  function automatic void note_gap(int unsigned arrival);
    int unsigned gap;
    if (any_arrival) begin
      gap = arrival - last_arrival;
      checks[K_PROTOCOL]++;
      if (gap < 2) fail(K_PROTOCOL, $sformatf("two exposure arrivals %0d cycle apart", gap));
      gap_hist[gap<GAP_BINS?gap : GAP_BINS-1]++;
      if (gap == 2) hit(C_GAP2);
      if (gap == 3) hit(C_GAP3);
      if (gap == 4) hit(C_GAP4);
    end
    any_arrival  = 1'b1;
    last_arrival = arrival;
  endfunction

  function automatic void note_use(bit issuer, int index, int unsigned arrival, int kind);
    int unsigned distance;
    if (!issuer) begin
      if (acct_last_use.exists(index)) begin
        distance = arrival - acct_last_use[index];
        acct_key_hist[distance<GAP_BINS?distance : GAP_BINS-1]++;
        if (distance == 2 && kind == 0 && acct_last_kind[index] == 1) hit(C_ORDER_AFTER_ACCESS2);
        if (distance == 2 && kind == 1 && acct_last_kind[index] == 0) hit(C_ACCESS_AFTER_ORDER2);
      end
      if (acct_last_write.exists(index)) begin
        distance = arrival - acct_last_write[index];
        if (distance == 2) hit(C_ACCT_AFTER_WRITE2);
        if (distance == 3) hit(C_ACCT_AFTER_WRITE3);
        if (distance == 4) hit(C_ACCT_AFTER_WRITE4);
      end
      acct_last_use[index]  = arrival;
      acct_last_kind[index] = kind;
    end else begin
      if (iss_last_use.exists(index)) begin
        distance = arrival - iss_last_use[index];
        iss_key_hist[distance<GAP_BINS?distance : GAP_BINS-1]++;
      end
      if (iss_last_write.exists(index)) begin
        distance = arrival - iss_last_write[index];
        if (distance == 2) hit(C_ISS_AFTER_WRITE2);
        if (distance == 3) hit(C_ISS_AFTER_WRITE3);
        if (distance == 4) hit(C_ISS_AFTER_WRITE4);
      end
      iss_last_use[index] = arrival;
    end
  endfunction

  function automatic void expect_event(int table_id, int index, int unsigned cycle);
    event_t e;
    e.table_id = table_id;
    e.index = index;
    e.cycle = cycle;
    exp_events.push_back(e);
  endfunction

  function automatic void model_order(order_t o);
    bit abad, ibad;
    longint unsigned open, limit;
    bit [64:0] sum;
    note_gap(o.arrival);
    if (o.acct_in) note_use(0, o.acct, o.arrival, 0);
    if (o.iss_in) note_use(1, o.issuer, o.arrival, 0);

    // parity: only words whose index is in range count
    abad = o.acct_in && bad_of(m_abad, o.acct);
    ibad = o.iss_in && bad_of(m_ibad, o.issuer);
    o.exp_perr = abad || ibad;
    // two bad words of one order are reported in j32 and j33
    if (abad) expect_event(TID_AEXPO, o.acct, o.arrival + EVENT_LAT);
    if (ibad) expect_event(TID_IEXPO, o.issuer, o.arrival + EVENT_LAT + abad);
    if (abad || ibad) hit(C_ORDER_PERR);
    if (abad && ibad) hit(C_ORDER_PERR_BOTH);
    if (!o.acct_in) hit(C_ACCT_OUT);
    if (o.instr >= INSTR_SIZE) hit(C_INSTR_OUT);
    if (o.issuer >= ISSUER_SIZE) hit(C_ISSUER_OUT);

    // limits: an exposure taken exactly to its limit passes, and the sum never wraps
    open = o.side ? word_of(m_sell, o.acct) : word_of(m_buy, o.acct);
    limit = o.side ? o.sell_limit : o.buy_limit;
    sum = {1'b0, open} + {1'b0, o.notional};
    o.exp_acct_ok = sum <= {1'b0, limit};
    if (o.acct_in && sum == {1'b0, limit}) hit(C_EXACT_ACCT);
    if (o.acct_in && sum == {1'b0, limit} + 65'd1) hit(C_OVER_ACCT);
    if (sum[64]) hit(C_SUM_WRAPS);
    sum = {1'b0, word_of(m_open, o.issuer)} + {1'b0, o.notional};
    o.exp_iss_ok = sum <= {1'b0, o.iss_limit};
    if (o.iss_in && sum == {1'b0, o.iss_limit}) hit(C_EXACT_ISS);
    if (o.iss_in && sum == {1'b0, o.iss_limit} + 65'd1) hit(C_OVER_ISS);
    o.exp_commit = o.other_ok && o.exp_acct_ok && o.exp_iss_ok && !o.exp_perr;
    if (!o.other_ok && o.acct_in && o.iss_in && o.exp_acct_ok && o.exp_iss_ok && !o.exp_perr)
      hit(C_OTHER_FAIL);
    if (o.exp_commit) begin
      hit(C_COMMIT);
      if (o.side) m_sell[o.acct] = word_of(m_sell, o.acct) + o.notional;
      else m_buy[o.acct] = word_of(m_buy, o.acct) + o.notional;
      m_open[o.issuer] = word_of(m_open, o.issuer) + o.notional;
      acct_last_write[o.acct] = o.arrival;
      iss_last_write[o.issuer] = o.arrival;
    end
    o.processed = 1'b1;
  endfunction

  function automatic void model_access(access_t x);
    bit bad;
    longint unsigned old_a, old_b, new_a, new_b;
    note_gap(x.arrival);
    note_use(x.target, x.index, x.arrival, 1);
    if (x.target == 0) begin
      bad   = bad_of(m_abad, x.index);
      old_a = word_of(m_buy, x.index);
      old_b = word_of(m_sell, x.index);
    end else begin
      bad   = bad_of(m_ibad, x.index);
      old_a = word_of(m_open, x.index);
      old_b = 64'd0;
    end
    x.exp_perr = bad;
    x.exp_ra   = old_a;
    x.exp_rb   = old_b;
    if (bad) begin
      expect_event(x.target ? TID_IEXPO : TID_AEXPO, x.index, x.arrival + EVENT_LAT);
      hit(C_ACCESS_PERR);
    end
    new_a = old_a;
    new_b = old_b;
    case (x.op)
      XOP_SET: begin
        new_a = x.a;
        new_b = x.target ? 64'd0 : x.b;
        if (!bad) begin
          x.exp_ra = new_a;
          x.exp_rb = new_b;
        end
        if (bad && !x.inject) hit(C_REPAIR);
      end
      XOP_ADJUST: begin
        if (bad) hit(C_ADJUST_BAD);
        else begin
          new_a = add_saturating(old_a, x.a);
          if (x.target == 0) new_b = add_saturating(old_b, x.b);
          if (x.a[63] && -x.a > old_a || x.target == 0 && x.b[63] && -x.b > old_b) hit(C_SAT_ZERO);
          if (!x.a[63] && new_a == MAX64 && old_a + x.a != MAX64) hit(C_SAT_MAX);
          x.exp_ra = new_a;
          x.exp_rb = new_b;
        end
      end
      default: ;
    endcase

    // a set always writes; an adjust writes only a word that read good
    if (x.op == XOP_SET || x.op == XOP_ADJUST && !bad) begin
      if (x.inject) hit(C_INJECT_WRITE);
      if (x.target == 0) begin
        m_buy[x.index] = new_a;
        m_sell[x.index] = new_b;
        m_abad[x.index] = x.inject;
        acct_last_write[x.index] = x.arrival;
      end else begin
        m_open[x.index] = new_a;
        m_ibad[x.index] = x.inject;
        iss_last_write[x.index] = x.arrival;
      end
    end
  endfunction

  // Arrivals up to XACC_DONE_LAT cycles ago are all known, since a later done pulse can only
  // belong to a later arrival
  function automatic void model_step(access_t done_access);
    forever begin
      if (done_access != null && (pending.size() == 0 ||
                                  done_access.arrival < pending[0].arrival)) begin
        model_access(done_access);
        done_access = null;
      end else if (pending.size() > 0 && pending[0].arrival + XACC_DONE_LAT <= now) begin
        if (done_access != null) begin
          checks[K_PROTOCOL]++;
          if (done_access.arrival == pending[0].arrival)
            fail(K_PROTOCOL, $sformatf(
                 "access %0d arrives in the cycle of order %0d", done_access.id, pending[0].id));
        end
        model_order(pending.pop_front());
      end else break;
    end
  endfunction

  // ORDER CHECKS
  function automatic string order_text(order_t o);
    return $sformatf(
        {
          "order %0d (j0 %0d, account %0d side %0d, instrument %0d, issuer %0d, notional %0d,",
          " limits %0d %0d %0d, other %0b)"
        },
        o.id,
        o.start,
        o.acct,
        o.side,
        o.instr,
        o.issuer,
        o.notional,
        o.buy_limit,
        o.sell_limit,
        o.iss_limit,
        o.other_ok
    );
  endfunction

  function automatic void check_orders();
    while (inflight.size() > 0 && inflight[0].processed && inflight[0].observed) begin
      order_t o;
      o = inflight.pop_front();
      orders_checked++;
      check_bit(K_PERR, o.seen_perr, o.exp_perr, order_text(o));
      if (!o.exp_perr && o.acct_in)
        check_bit(K_ACCT_OK, o.seen_acct_ok, o.exp_acct_ok, order_text(o));
      if (!o.exp_perr && o.iss_in) check_bit(K_ISS_OK, o.seen_iss_ok, o.exp_iss_ok, order_text(o));
    end
  endfunction

  // PARITY EVENTS
  // An event is expected by the cycle it is due, since the model takes an arrival in its j32,
  // so both queues are complete up to the current cycle
  function automatic string event_text(event_t e);
    return $sformatf("table %0d index %0d at cycle %0d", e.table_id, e.index, e.cycle);
  endfunction

  function automatic void match_events();
    forever begin
      bit have_expected, have_seen;
      have_expected = exp_events.size() > 0 && exp_events[0].cycle <= now;
      have_seen = seen_events.size() > 0;
      if (!have_expected && !have_seen) break;
      checks[K_EVENT]++;
      if (have_expected && have_seen && exp_events[0].cycle == seen_events[0].cycle &&
          exp_events[0].table_id == seen_events[0].table_id &&
          exp_events[0].index == seen_events[0].index) begin
        void'(exp_events.pop_front());
        void'(seen_events.pop_front());
      end else if (have_expected && (!have_seen || exp_events[0].cycle <= seen_events[0].cycle))
          begin
        fail(K_EVENT, $sformatf(
             "parity event %0s missing%0s",
             event_text(
                 exp_events[0]
             ),
             have_seen ? {", seen ", event_text(
                 seen_events[0]
             )} : ""
             ));
        if (have_seen && exp_events[0].cycle == seen_events[0].cycle)
          void'(seen_events.pop_front());
        void'(exp_events.pop_front());
      end else begin
        fail(K_EVENT, $sformatf("unexpected parity event %0s", event_text(seen_events[0])));
        void'(seen_events.pop_front());
      end
    end
  endfunction

  // First cycle from the given one in which no job is at j28, j29 or j30
  function automatic int unsigned access_slot(int unsigned from);
    int unsigned slot;
    bit blocked;
    slot = from;
    do begin
      blocked = 1'b0;
      foreach (job_starts[i])
      if (slot >= job_starts[i] + BLOCK_FIRST && slot <= job_starts[i] + BLOCK_LAST) blocked = 1'b1;
      if (blocked) slot++;
    end while (blocked);
    return slot;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    access_t done_access;
    done_access = null;
    if (!monitor_on) begin
    end else if (!rst_n) begin
      reset_edges++;

      // the first edge in reset may still show the random start state
      if (reset_edges > 1) begin
        checks[K_RESET]++;
        if (expo_xacc_done !== 1'b0 || expo_perr_valid !== 1'b0 || expo_sweep_done !== 1'b0)
          fail(K_RESET, $sformatf(
               "in reset: done %b parity event %b sweep done %b",
               expo_xacc_done,
               expo_perr_valid,
               expo_sweep_done
               ));
      end
    end else begin
      reset_edges = 0;

      // sweep
      if (!sweep_seen && expo_sweep_done === 1'b1) begin
        sweep_seen  = 1'b1;
        sweep_cycle = now;
        checks[K_PROTOCOL]++;
        if (now - reset_rise > SWEEP_MAX)
          fail(K_PROTOCOL, $sformatf("sweep ended %0d cycles after reset", now - reset_rise));
      end else if (!sweep_seen && now - reset_rise == SWEEP_MAX + 1) begin
        checks[K_PROTOCOL]++;
        fail(K_PROTOCOL, "sweep did not end");
      end
      if (sweep_seen && expo_sweep_done !== 1'b1) begin
        checks[K_PROTOCOL]++;
        fail(K_PROTOCOL, "expo_sweep_done fell");
        sweep_seen = 1'b0;
      end

      // j32 flags
      foreach (inflight[i]) begin
        if (inflight[i].start + J_DECIDE == now) begin
          inflight[i].observed     = 1'b1;
          inflight[i].seen_perr    = expo_perr;
          inflight[i].seen_acct_ok = expo_acct_ok;
          inflight[i].seen_iss_ok  = expo_iss_ok;
        end
      end

      // parity events
      if (expo_perr_valid === 1'b1) begin
        event_t s;
        s.table_id = expo_perr_table;
        s.index = expo_perr_index;
        s.cycle = now;
        seen_events.push_back(s);
      end else if (expo_perr_valid !== 1'b0) begin
        checks[K_PROTOCOL]++;
        fail(K_PROTOCOL, "expo_perr_valid unknown");
      end

      // access done
      if (expo_xacc_done === 1'b1) begin
        checks[K_PROTOCOL]++;
        if (active == null || req_drop || !csr_xacc_req) begin
          fail(K_PROTOCOL, "expo_xacc_done without a pending request");
        end else if (!sweep_seen) begin
          fail(K_PROTOCOL, "expo_xacc_done before the sweep ended");
          done_access = active;
        end else begin
          done_access = active;
        end
        if (done_access != null) begin
          int unsigned from;
          done_access.done = now;
          done_access.arrival = now - XACC_DONE_LAT;
          from = (done_access.start > sweep_cycle) ? done_access.start : sweep_cycle;
          checks[K_XACC_WAIT]++;
          if (done_access.arrival != access_slot(from))
            fail(K_XACC_WAIT, $sformatf(
                 "access %0d arrived at %0d, the first free slot from %0d is %0d",
                 done_access.id,
                 done_access.arrival,
                 from,
                 access_slot(
                     from
                 )
                 ));
          checks[K_XACC_WAIT]++;
          if (now - from > XACC_WAIT_MAX)
            fail(K_XACC_WAIT, $sformatf(
                 "access %0d done %0d cycles after its request could proceed",
                 done_access.id,
                 now - from
                 ));
          req_drop = 1'b1;
          active   = null;
        end
      end else if (expo_xacc_done !== 1'b0) begin
        checks[K_PROTOCOL]++;
        fail(K_PROTOCOL, "expo_xacc_done unknown");
      end else if (active != null && sweep_seen && !req_drop) begin
        int unsigned from;
        from = (active.start > sweep_cycle) ? active.start : sweep_cycle;
        if (now - from == XACC_WAIT_MAX + 1) begin
          checks[K_XACC_WAIT]++;
          fail(K_XACC_WAIT, $sformatf(
               "access %0d still waiting after %0d cycles", active.id, XACC_WAIT_MAX + 1));
        end
      end

      model_step(done_access);

      if (done_access != null) begin
        string what;
        what = $sformatf(
            "access %0d (op %0d target %0d index %0d a 0x%0h b 0x%0h inject %0b, arrival %0d)",
            done_access.id,
            done_access.op,
            done_access.target,
            done_access.index,
            done_access.a,
            done_access.b,
            done_access.inject,
            done_access.arrival
        );
        accesses_checked++;
        check_word(K_XACC_RA, expo_xacc_ra, done_access.exp_ra, what);
        check_word(K_XACC_RB, expo_xacc_rb, done_access.exp_rb, what);
        check_bit(K_XACC_PERR, expo_xacc_perr, done_access.exp_perr, what);
      end
      check_orders();
      match_events();
    end
  end

  // PHASES
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_sweep();
    while (!sweep_seen) @(posedge clk);
  endtask

  task automatic reset_dut(int hold, bit with_access);
    access_after_reset = with_access;
    @(posedge clk);
    reset_left = hold;
    while (reset_left > 0 || reset_release || rst_n !== 1'b1) @(posedge clk);
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    access_on  = 1'b0;
    while (inflight.size() > 0 || pending.size() > 0 || active != null || forced.size() > 0 ||
           req_drop)
      @(posedge clk);
    wait_cycles(EVENT_LAT + 4);
  endtask

  // Read back every word of a small table, or the keys and the ends of a large one
  task automatic read_all_words();
    int acct_list[$], iss_list[$];
    if (ACCT_SIZE <= 64) for (int i = 0; i < ACCT_SIZE; i++) acct_list.push_back(i);
    else begin
      acct_list = acct_keys;
      acct_list.push_back(0);
      acct_list.push_back(ACCT_SIZE - 1);
      acct_list.push_back($urandom_range(ACCT_SIZE - 1));
    end
    if (ISSUER_SIZE <= 64) for (int i = 0; i < ISSUER_SIZE; i++) iss_list.push_back(i);
    else begin
      iss_list = iss_keys;
      iss_list.push_back(0);
      iss_list.push_back(ISSUER_SIZE - 1);
      iss_list.push_back($urandom_range(ISSUER_SIZE - 1));
    end
    foreach (acct_list[i]) forced.push_back(read_access(0, acct_list[i]));
    foreach (iss_list[i]) forced.push_back(read_access(1, iss_list[i]));
    drain();
  endtask

  task automatic run_traffic(int cycles);
    int unsigned stop;
    stop = now + cycles;
    traffic_on = 1'b1;
    access_on = 1'b1;
    while (now < stop) begin
      if (reset_every > 0 && $urandom_range(reset_every - 1) == 0) begin
        hit(C_RESET_IN_TRAFFIC);
        resets_done++;
        reset_dut(1 + $urandom_range(4), 1'b1);
        wait_sweep();

        // the sweep leaves every word zero
        access_on = 1'b0;
        foreach (acct_keys[i]) forced.push_back(read_access(0, acct_keys[i]));
        foreach (iss_keys[i]) forced.push_back(read_access(1, iss_keys[i]));
        access_on = 1'b1;
      end
      @(posedge clk);
    end
  endtask

  function automatic void configure();
    run_cycles       = 2_000_000;
    job_spacing_mode = 0;
    access_pct       = 20;
    inject_pct       = 3;
    tight_pct        = 50;
    other_fail_pct   = 20;
    reset_every      = 0;
    out_of_range_pct = 4;
    access_idle_max  = 0;
    for (int c = 0; c < C_COUNT; c++) cover_need[c] = 1'b1;
    cover_need[C_ISSUER_OUT] = ISSUER_AW < ISSUER_FIELD_W;
    cover_need[C_RESET_IN_TRAFFIC] = 1'b0;
    case (test_name)
      "mixed": ;
      "dense": begin
        run_cycles = 1_000_000;
        job_spacing_mode = 1;
        access_pct = 100;
        access_idle_max = 3;

        // with an order every 8 cycles every access waits for the slot 2 cycles after one
        cover_need[C_GAP3] = 1'b0;
        cover_need[C_GAP4] = 1'b0;
        cover_need[C_ACCT_AFTER_WRITE3] = 1'b0;
        cover_need[C_ACCT_AFTER_WRITE4] = 1'b0;
        cover_need[C_ISS_AFTER_WRITE3] = 1'b0;
        cover_need[C_ISS_AFTER_WRITE4] = 1'b0;
        cover_need[C_ORDER_AFTER_ACCESS2] = 1'b0;
      end
      "parity": begin
        run_cycles = 1_000_000;
        inject_pct = 25;
        access_pct = 40;
      end
      "limits": begin
        run_cycles = 1_000_000;
        tight_pct = 90;
        other_fail_pct = 5;
        inject_pct = 1;
        cover_need[C_ORDER_PERR_BOTH] = 1'b0;
      end
      "reset": begin
        run_cycles = 600_000;
        reset_every = 5000;
        cover_need[C_RESET_IN_TRAFFIC] = 1'b1;
      end
      default: begin
        $error("unknown test %0s", test_name);
        fail_total++;
      end
    endcase
  endfunction

  // MAIN
  initial begin
    now = 0;
    rst_n = 1'b1;
    monitor_on = 1'b0;
    reset_edges = 0;
    reset_left = 0;
    reset_release = 1'b0;
    traffic_on = 1'b0;
    access_on = 1'b0;
    job_count = 0;
    access_count = 0;
    next_job = 0;
    resets_done = 0;
    orders_checked = 0;
    accesses_checked = 0;
    drive_jobs_idle();
    drive_access_idle();
    flush_state();
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    configure();
    void'($value$plusargs("cycles=%d", run_cycles));
    configured = 1'b1;
    choose_keys();
    $display("test %0s, table sizes %0d %0d %0d, accounts %p, issuers %p", test_name, INSTR_SIZE,
             ACCT_SIZE, ISSUER_SIZE, acct_keys, iss_keys);

    // reset is asserted by an edge so that it acts whatever the start state
    #1 rst_n = 1'b0;
    monitor_on = 1'b1;
    reset_dut(4, 1'b1);
    wait_sweep();
    run_traffic(run_cycles);
    drain();
    read_all_words();

    $display("sptr_expo: %0d orders checked of %0d, %0d accesses checked of %0d, %0d resets",
             orders_checked, job_count, accesses_checked, access_count, resets_done);
    begin
      string line;
      line = "  arrival gaps:";
      for (int g = 2; g < GAP_BINS; g++) line = {line, $sformatf(" %0d:%0d", g, gap_hist[g])};
      $display("%0s (last bin and above)", line);
      line = "  same account word distances:";
      for (int g = 2; g < GAP_BINS; g++) line = {line, $sformatf(" %0d:%0d", g, acct_key_hist[g])};
      $display("%0s", line);
      line = "  same issuer word distances:";
      for (int g = 2; g < GAP_BINS; g++) line = {line, $sformatf(" %0d:%0d", g, iss_key_hist[g])};
      $display("%0s", line);
    end
    for (int k = 0; k < K_COUNT; k++)
    $display("  %0s: %0d checks, %0d failures", kind_name[k], checks[k], fails[k]);
    for (int c = 0; c < C_COUNT; c++) begin
      $display("  cover %0s: %0d%0s", cover_name[c], cover_hits[c],
               cover_need[c] ? "" : " (not required)");
      if (cover_need[c] && cover_hits[c] == 0) begin
        $error("cover point never hit: %0s", cover_name[c]);
        fail_total++;
      end
    end
    if (orders_checked == 0 || accesses_checked == 0) begin
      $error("no order or no access was checked");
      fail_total++;
    end
    if (fail_total == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", fail_total);
    $finish;
  end

  // Watchdog in cycles, past the run and the final reads
  initial begin
    wait (configured);
    repeat (run_cycles + 100_000) @(posedge clk);
    $error("watchdog: the bench did not finish in %0d cycles", run_cycles + 100_000);
    $display("TEST FAILED by the watchdog");
    $finish;
  end

endmodule

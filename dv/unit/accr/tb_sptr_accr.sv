module tb_sptr_accr;
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  `include "sptr_model_dpi.svh"

  localparam int DATE_LAT = J_DATE_OUT;
  localparam int LAT = J_ACCR_OUT;
  localparam int RING = 64;
  localparam int PRINT_LIMIT = 40;
  localparam int DN_LAST = 146096;
  localparam longint unsigned QTY_MAX = (64'd1 << QTY_W) - 1;
  localparam longint unsigned MILLION = 1_000_000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT PORTS
  logic                rx_job_valid;
  logic [   QTY_W-1:0] rx_job_qty;
  logic [ PRICE_W-1:0] rx_job_price;
  logic [COUPON_W-1:0] ins_coupon;
  logic [  CONV_W-1:0] ins_conv;
  logic [  FREQ_W-1:0] ins_freq;
  logic                date_valid;
  logic [  DATE_W-1:0] date_start;
  logic [  DATE_W-1:0] date_settle;
  logic [DAYNUM_W-1:0] date_act_days;
  logic [         8:0] date_period_days;
  logic                accr_valid;
  logic [AMOUNT_W-1:0] accr_principal;
  logic [AMOUNT_W-1:0] accr_accrued;
  logic [AMOUNT_W-1:0] accr_notional;

  sptr_accr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_job_valid    (rx_job_valid),
      .rx_job_qty      (rx_job_qty),
      .rx_job_price    (rx_job_price),
      .ins_coupon      (ins_coupon),
      .ins_conv        (ins_conv),
      .ins_freq        (ins_freq),
      .date_valid      (date_valid),
      .date_start      (date_start),
      .date_settle     (date_settle),
      .date_act_days   (date_act_days),
      .date_period_days(date_period_days),
      .accr_valid      (accr_valid),
      .accr_principal  (accr_principal),
      .accr_accrued    (accr_accrued),
      .accr_notional   (accr_notional)
  );

  // JOBS AND EXPECTED RESULTS
  typedef struct {
    longint unsigned qty;
    int unsigned     price;
    int unsigned     coupon;
    int              conv;
    int              freq;
    bit [31:0]       start;
    bit [31:0]       settle;
    bit [31:0]       prev;
    bit [31:0]       next;
    int              act_days;
    int              period_days;
    int              gap;
    int              phase;
    bit              reset_before;
    int              n;
    int              d;
    longint unsigned principal;
    longint unsigned accrued;
  } job_t;

  job_t        job_q     [   $];
  job_t        ring      [RING];
  bit          ring_valid[RING];
  int unsigned cycle;
  bit          driving;

  // CHECK COUNTERS
  typedef enum int {
    K_VALID,
    K_PRINCIPAL,
    K_ACCRUED,
    K_NOTIONAL,
    K_BENCH,
    K_COUNT
  } kind_t;

  string       kind_name  [K_COUNT];
  int unsigned checks     [K_COUNT];
  int unsigned fails      [K_COUNT];
  int unsigned fail_total;
  int unsigned jobs_sent;
  int unsigned jobs_seen;
  int unsigned phase_jobs [     16];
  string       phase_name [     16];
  bit          d_seen     [int];
  int unsigned skipped;

  initial begin
    kind_name[K_VALID]     = "accr_valid";
    kind_name[K_PRINCIPAL] = "accr_principal";
    kind_name[K_ACCRUED]   = "accr_accrued";
    kind_name[K_NOTIONAL]  = "accr_notional";
    kind_name[K_BENCH]     = "stimulus self-check";
  end

  function automatic string job_text(job_t j);
    return $sformatf(
        {"phase %0s qty %0d price %0d coupon %0d conv %0d freq %0d start %08h settle %08h",
         " act %0d period %0d (model N %0d D %0d)"},
        phase_name[j.phase],
        j.qty,
        j.price,
        j.coupon,
        j.conv,
        j.freq,
        j.start,
        j.settle,
        j.act_days,
        j.period_days,
        j.n,
        j.d
    );
  endfunction

  function automatic void fail(kind_t kind, string text);
    fails[kind]++;
    fail_total++;
    if (fail_total <= PRINT_LIMIT) $error("%0s", text);
  endfunction

  function automatic void check(kind_t kind, logic [63:0] seen, logic [63:0] expected, job_t j);
    checks[kind]++;
    if (seen !== expected)
      fail(kind, $sformatf(
           "%0s seen %0d (0x%0h) expected %0d (0x%0h): %0s",
           kind_name[kind],
           seen,
           seen,
           expected,
           expected,
           job_text(
               j
           )
           ));
  endfunction

  // CALENDAR ARITHMETIC FOR STIMULUS ONLY
  function automatic bit [31:0] dword(int year, int month, int day);
    return {year[15:0], month[7:0], day[7:0]};
  endfunction

  function automatic int month_days(int year, int month);
    bit leap;
    leap = (year % 4 == 0) && ((year % 100 != 0) || (year % 400 == 0));
    case (month)
      2: return leap ? 29 : 28;
      4, 6, 9, 11: return 30;
      default: return 31;
    endcase
  endfunction

  function automatic bit [31:0] date_of(int dn);
    int z, era, doe, yoe, y, doy, mp, d, m;
    z   = dn - 25567 + 719468;
    era = (z >= 0 ? z : z - 146096) / 146097;
    doe = z - era * 146097;
    yoe = (doe - doe / 1460 + doe / 36524 - doe / 146096) / 365;
    y   = yoe + era * 400;
    doy = doe - (365 * yoe + yoe / 4 - yoe / 100);
    mp  = (5 * doy + 2) / 153;
    d   = doy - (153 * mp + 2) / 5 + 1;
    m   = mp < 10 ? mp + 3 : mp - 9;
    if (m <= 2) y = y + 1;
    return dword(y, m, d);
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic longint unsigned rand_bits(int width);
    longint unsigned value;
    value = {$urandom, $urandom};
    if (width >= 64) return value;
    return value & ((64'd1 << width) - 1);
  endfunction

  // Random value of random length, so small and full-width values both occur
  function automatic longint unsigned rand_wide(int width);
    case ($urandom_range(
        7
    ))
      0: return (64'd1 << width) - 1;
      1: return rand_bits(rand_range(1, 12));
      2, 3: return rand_bits(rand_range(1, width));
      default: return rand_bits(width);
    endcase
  endfunction

  function automatic longint gcd(longint a, longint b);
    longint t;
    while (b != 0) begin
      t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic longint mod_inverse(longint a, longint m);
    longint t, new_t, r, new_r, q, tmp;
    t = 0;
    new_t = 1;
    r = m;
    new_r = a % m;
    while (new_r != 0) begin
      q = r / new_r;
      tmp = t - q * new_t;
      t = new_t;
      new_t = tmp;
      tmp = r - q * new_r;
      r = new_r;
      new_r = tmp;
    end
    if (r != 1) return -1;
    if (t < 0) t = t + m;
    return t;
  endfunction

  function automatic longint unsigned mul_mod(longint unsigned a, longint unsigned b,
                                              longint unsigned m);
    bit [127:0] product;
    product = 128'(a) * 128'(b);
    return 64'(product % 128'(m));
  endfunction

  // EXPECTED VALUES FROM THE MODEL
  function automatic void expect_job(ref job_t j);
    int n, d;
    longint unsigned principal, accrued;
    if (j.conv <= 4) begin
      sptr_m_day_count(j.conv, j.freq, j.start, j.settle, j.prev, j.next, n, d);
    end else begin
      n = 0;
      d = 360;
    end
    j.n = n;
    j.d = d;
    sptr_m_amounts(j.qty, j.price, j.coupon, n, d, principal, accrued);
    j.principal = principal;
    j.accrued   = accrued;
  endfunction

  // Fill the day inputs that sptr_date would give for these dates
  function automatic void fill_days(ref job_t j);
    j.act_days = sptr_m_day_number(j.settle) - sptr_m_day_number(j.start);
    j.period_days = sptr_m_day_number(j.next) - sptr_m_day_number(j.prev);
  endfunction

  // COVER POINTS, counted on the jobs sent
  localparam int COVER_COUNT = 22;
  string       cover_name[COVER_COUNT];
  int unsigned cover_hits[COVER_COUNT];
  bit          top_rem_d [int];

  initial begin
    cover_name[0]  = "quantity 2^40 - 1";
    cover_name[1]  = "price 2^32 - 1";
    cover_name[2]  = "coupon 2^32 - 1";
    cover_name[3]  = "all three at their maximum";
    cover_name[4]  = "N above 2,047";
    cover_name[5]  = "N of 146,096 or more";
    cover_name[6]  = "30/360 and 30E/360 differ on the same dates";
    cover_name[7]  = "30/360 start on the 31st";
    cover_name[8]  = "30/360 end on the 31st after a start on the 30th or 31st";
    cover_name[9]  = "30/360 start on a February month end";
    cover_name[10] = "30/360 end on a February month end";
    cover_name[11] = "accrued remainder zero";
    cover_name[12] = "accrued remainder divisor - 1";
    cover_name[13] = "principal remainder zero";
    cover_name[14] = "principal remainder 999,999";
    cover_name[15] = "N zero";
    cover_name[16] = "N of 2^18 - 1";
    cover_name[17] = "accrued reciprocal estimate one low, before truncation";
    cover_name[18] = "accrued fraction within 2^-10 above the reciprocal error";
    cover_name[19] = "principal reciprocal estimate one low, before truncation";
    cover_name[20] = "accrued fraction within 2^-10 below the reciprocal error";
    cover_name[21] = "principal fraction within 2^-10 of the reciprocal error";
  end

  // Reciprocal estimate of floor(dividend / divisor) as the pricing datapath note defines it,
  // before its partial products are cut: floor(dividend × floor(2^shift / divisor) / 2^shift)
  function automatic bit estimate_low(bit [127:0] dividend, longint unsigned divisor, int shift,
                                      output bit above_bound, output bit below_bound);
    bit [255:0] reciprocal, estimate, quotient, error_scaled, fraction_scaled;
    reciprocal = (256'd1 << shift) / divisor;
    estimate = (256'(dividend) * reciprocal) >> shift;
    quotient = 256'(dividend) / divisor;
    // Error times 2^shift × divisor against the fraction times the same scale
    error_scaled = (256'(dividend) << shift) - 256'(dividend) * reciprocal * divisor;
    fraction_scaled = (256'(dividend) % divisor) << shift;
    above_bound = 1'b0;
    below_bound = 1'b0;
    // Only where the error is at least 1/8, near the largest operands
    if (error_scaled >= ((256'(divisor) << shift) >> 3)) begin
      above_bound = fraction_scaled >= error_scaled &&
          fraction_scaled - error_scaled < ((256'(divisor) << shift) >> 10);
      below_bound = fraction_scaled < error_scaled &&
          error_scaled - fraction_scaled < ((256'(divisor) << shift) >> 10);
    end
    return estimate != quotient;
  endfunction

  function automatic void cover_job(job_t j);
    bit [127:0] numerator;
    longint unsigned divisor, remainder;
    int n_other, d_other;
    if (j.qty == QTY_MAX) cover_hits[0]++;
    if (j.price == 32'hFFFF_FFFF) cover_hits[1]++;
    if (j.coupon == 32'hFFFF_FFFF) cover_hits[2]++;
    if (j.qty == QTY_MAX && j.price == 32'hFFFF_FFFF && j.coupon == 32'hFFFF_FFFF) cover_hits[3]++;
    if (j.conv > 4) return;
    if (j.n > 2047) cover_hits[4]++;
    if (j.n >= 146096) cover_hits[5]++;
    if (j.conv <= 1) begin
      sptr_m_day_count(1 - j.conv, j.freq, j.start, j.settle, j.prev, j.next, n_other, d_other);
      if (n_other != j.n) cover_hits[6]++;
      if (j.start[7:0] == 31) cover_hits[7]++;
      if (j.settle[7:0] == 31 && j.start[7:0] >= 30) cover_hits[8]++;
      if (j.start[15:8] == 2 && j.start[7:0] >= 28 && j.start[7:0] == month_days(j.start[31:16], 2))
        cover_hits[9]++;
      if (j.settle[15:8] == 2 && j.settle[7:0] >= 28 && j.settle[7:0] == month_days(
              j.settle[31:16], 2
          ))
        cover_hits[10]++;
    end
    if (j.n > 0 && j.qty != 0 && j.coupon != 0) begin
      divisor   = longint'(j.d) * MILLION;
      numerator = 128'(j.qty) * 128'(j.coupon) * 128'(j.n);
      remainder = 64'(numerator % 128'(divisor));
      if (remainder == 0) cover_hits[11]++;
      if (remainder == divisor - 1) begin
        cover_hits[12]++;
        top_rem_d[j.d] = 1'b1;
      end
    end
    if (j.qty != 0 && j.price != 0) begin
      if (mul_mod(j.qty, j.price, MILLION) == 0) cover_hits[13]++;
      if (mul_mod(j.qty, j.price, MILLION) == MILLION - 1) cover_hits[14]++;
    end
    if (j.n == 0) cover_hits[15]++;
    if (j.n == 262143) cover_hits[16]++;
    if (j.n > 0) begin
      bit above, below;
      numerator = 128'(j.qty) * 128'(j.coupon) * 128'(j.n);
      if (estimate_low(numerator / 64, longint'(j.d) * 15625, 86, above, below)) cover_hits[17]++;
      if (above) cover_hits[18]++;
      if (below) cover_hits[20]++;
    end
    begin
      bit above, below;
      if (estimate_low((128'(j.qty) * 128'(j.price)) / 64, 15625, 68, above, below))
        cover_hits[19]++;
      if (above || below) cover_hits[21]++;
    end
  endfunction

  task automatic send(job_t j, int phase, int gap = 0);
    j.phase = phase;
    j.gap   = gap;
    expect_job(j);
    cover_job(j);
    if (j.conv <= 4) d_seen[j.d] = 1'b1;
    phase_jobs[phase]++;
    while (job_q.size() >= 256) @(negedge clk);
    job_q.push_back(j);
  endtask

  // Dates as sptr_date derives them: coupon dates from a maturity, start from the dated date
  // or the previous coupon date
  function automatic job_t dated_job(int conv, int freq);
    job_t j;
    int unsigned prev, next;
    int sdn, mdn, ddn;
    sdn = rand_range(0, DN_LAST);
    mdn = sdn + rand_range(1, 15000);
    j.conv = conv;
    j.freq = freq;
    j.settle = date_of(sdn);
    sptr_m_coupon_dates(j.settle, date_of(mdn), freq, $urandom_range(1), prev, next);
    j.prev  = prev;
    j.next  = next;
    j.start = j.prev;
    if (conv != 4 && $urandom_range(4) == 0) begin
      ddn = sdn - rand_range(0, ($urandom_range(3) == 0) ? sdn : 3000);
      if (ddn < 0) ddn = 0;
      j.start = date_of(ddn);
    end
    fill_days(j);
    return j;
  endfunction

  // DRIVER AND MONITOR
  int gap_left;
  int reset_left;
  int unsigned resets_done;
  int unsigned jobs_dropped;
  bit checked[RING];

  always @(posedge clk or negedge rst_n)
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;

  task automatic drive_job_idle();
    rx_job_valid = 1'b0;
    rx_job_qty   = {$urandom, $urandom};
    rx_job_price = $urandom;
    ins_coupon   = $urandom;
    ins_conv     = $urandom;
    ins_freq     = $urandom;
  endtask

  task automatic drive_date_idle();
    date_valid       = 1'b0;
    date_start       = $urandom;
    date_settle      = $urandom;
    date_act_days    = $urandom;
    date_period_days = $urandom;
  endtask

  always @(negedge clk) begin
    job_t j;
    int   slot;
    // Reset in traffic: every job in flight is lost and nothing is valid
    if (driving && reset_left > 0) begin
      checks[K_VALID]++;
      if (accr_valid !== 1'b0)
        fail(K_VALID, $sformatf("accr_valid is %b in reset, cycle %0d", accr_valid, cycle));
      reset_left--;
      drive_job_idle();
      drive_date_idle();
      if (reset_left == 0) rst_n = 1'b1;
    end
    if (rst_n && driving && job_q.size() > 0 && job_q[0].reset_before && gap_left == 0) begin
      job_q[0].reset_before = 1'b0;
      rst_n = 1'b0;
      reset_left = 3;
      resets_done++;
      for (int s = 0; s < RING; s++) begin
        if (ring_valid[s] && !checked[s]) jobs_dropped++;
        ring_valid[s] = 1'b0;
      end
      drive_job_idle();
      drive_date_idle();
    end else if (rst_n && driving) begin
      // Results of the job issued LAT cycles ago
      slot = (cycle + RING - LAT) % RING;
      checks[K_VALID]++;
      if (accr_valid !== ring_valid[slot])
        fail(K_VALID, $sformatf(
             "accr_valid seen %b expected %b in cycle %0d", accr_valid, ring_valid[slot], cycle));
      else if (ring_valid[slot]) begin
        jobs_seen++;
        compare(ring[slot]);
      end
      checked[slot] = 1'b1;

      // Day inputs of the job issued DATE_LAT cycles ago
      slot = (cycle + RING - DATE_LAT) % RING;
      if (ring_valid[slot]) begin
        date_valid       = 1'b1;
        date_start       = ring[slot].start;
        date_settle      = ring[slot].settle;
        date_act_days    = ring[slot].act_days;
        date_period_days = ring[slot].period_days;
      end else begin
        drive_date_idle();
      end

      // Job inputs of this cycle
      slot = cycle % RING;
      ring_valid[slot] = 1'b0;
      if (gap_left > 0) begin
        gap_left--;
        drive_job_idle();
      end else if (job_q.size() > 0 && job_q[0].gap > 0) begin
        gap_left = job_q[0].gap - 1;
        job_q[0].gap = 0;
        drive_job_idle();
      end else if (job_q.size() > 0) begin
        j = job_q.pop_front();
        rx_job_valid = 1'b1;
        rx_job_qty = j.qty[QTY_W-1:0];
        rx_job_price = j.price;
        ins_coupon = j.coupon;
        ins_conv = j.conv[CONV_W-1:0];
        ins_freq = j.freq[FREQ_W-1:0];
        ring[slot] = j;
        ring_valid[slot] = 1'b1;
        checked[slot] = 1'b0;
        jobs_sent++;
      end else begin
        drive_job_idle();
      end
    end
  end

  task automatic compare(job_t j);
    check(K_PRINCIPAL, accr_principal, j.principal, j);
    if (j.conv <= 4) begin
      check(K_ACCRUED, accr_accrued, j.accrued, j);
      check(K_NOTIONAL, accr_notional, j.principal + j.accrued, j);
    end else begin
      // The accrued amount of an undefined convention is free, the sum is not
      check(K_NOTIONAL, accr_notional, accr_principal + accr_accrued, j);
    end
  endtask

  // STIMULUS PHASES
  localparam int PH_RANDOM = 0;
  localparam int PH_MAX = 1;
  localparam int PH_LONG = 2;
  localparam int PH_EVERY_D = 3;
  localparam int PH_THIRTY = 4;
  localparam int PH_REM_ACCR = 5;
  localparam int PH_REM_PRIN = 6;
  localparam int PH_BOUND = 7;
  localparam int PH_UNDEFINED = 8;
  localparam int PH_RESET = 9;
  localparam int PH_LAST = 9;

  initial begin
    phase_name[PH_RANDOM]    = "random";
    phase_name[PH_MAX]       = "maximum";
    phase_name[PH_LONG]      = "long-span";
    phase_name[PH_EVERY_D]   = "every-D";
    phase_name[PH_THIRTY]    = "30/360";
    phase_name[PH_REM_ACCR]  = "accrued-remainder";
    phase_name[PH_REM_PRIN]  = "principal-remainder";
    phase_name[PH_BOUND]     = "error-bound";
    phase_name[PH_UNDEFINED] = "undefined-convention";
    phase_name[PH_RESET]     = "reset";
  end

  function automatic int rand_conv();
    return rand_range(0, 4);
  endfunction

  task automatic phase_random(int count);
    job_t j;
    for (int i = 0; i < count; i++) begin
      j = dated_job(rand_conv(), rand_range(0, 3));
      j.qty = rand_wide(QTY_W);
      j.price = rand_wide(PRICE_W);
      j.coupon = rand_wide(COUPON_W);
      send(j, PH_RANDOM, $urandom_range(3) == 0 ? rand_range(1, 5) : 0);
    end
  endtask

  // Largest quantity, price and coupon with the largest spans and smallest bases
  task automatic phase_max();
    job_t j;
    bit [31:0] starts[] = '{dword(1900, 1, 1), dword(1900, 1, 31), dword(1900, 2, 28)};
    bit [31:0] settles[] = '{dword(2299, 12, 31), dword(2299, 12, 30), dword(2300, 1, 1)};
    for (int conv = 0; conv < 4; conv++)
      foreach (starts[si])
        foreach (settles[ti])
          for (int v = 0; v < 4; v++) begin
            j.conv   = conv;
            j.freq   = rand_range(0, 3);
            j.start  = starts[si];
            j.prev   = starts[si];
            j.settle = settles[ti];
            j.next   = date_of(sptr_m_day_number(j.prev) + rand_range(28, 366));
            fill_days(j);
            j.qty = QTY_MAX;
            j.price = 32'hFFFF_FFFF;
            j.coupon = 32'hFFFF_FFFF;
            if (v == 1) j.qty = QTY_MAX - rand_range(0, 1000);
            if (v == 2) j.coupon = 32'hFFFF_FFFF - rand_range(0, 1000);
            if (v == 3) j.price = 32'hFFFF_FFFF - rand_range(0, 1000);
            send(j, PH_MAX);
          end

    // ACT/ACT ICMA at the smallest and largest bases, span up to the whole period
    for (int f = 0; f < 4; f++) begin
      int lengths[];
      case (f)
        0: lengths = '{365, 366};
        1: lengths = '{181, 184};
        2: lengths = '{89, 92};
        default: lengths = '{28, 31};
      endcase
      foreach (lengths[li])
      for (int k = 0; k < 3; k++) begin
        int pdn;
        pdn = rand_range(0, DN_LAST - 400);
        j.conv = 4;
        j.freq = f;
        j.prev = date_of(pdn);
        j.start = j.prev;
        j.next = date_of(pdn + lengths[li]);
        j.settle = date_of(pdn + lengths[li] - 1 - k);
        fill_days(j);
        j.qty = QTY_MAX;
        j.price = 32'hFFFF_FFFF;
        j.coupon = 32'hFFFF_FFFF;
        send(j, PH_MAX);
      end
    end
  endtask

  // Long spans from a far dated date
  task automatic phase_long(int count);
    job_t j;
    int sdn, span;
    for (int i = 0; i < count; i++) begin
      case (i % 4)
        0: span = rand_range(140000, DN_LAST);
        1: span = rand_range(2040, 2060);
        2: span = rand_range(65530, 65545);
        default: span = rand_range(2000, DN_LAST);
      endcase
      sdn = rand_range(span, DN_LAST);
      j = dated_job(rand_range(0, 3), rand_range(0, 3));
      j.settle = date_of(sdn);
      j.start = date_of(sdn - span);
      fill_days(j);
      j.qty = (i % 3 == 0) ? QTY_MAX : rand_wide(QTY_W);
      j.price = rand_wide(PRICE_W);
      j.coupon = (i % 5 == 0) ? 32'hFFFF_FFFF : rand_wide(COUPON_W);
      send(j, PH_LONG, $urandom_range(5) == 0 ? 1 : 0);
    end
  endtask

  // Every base the unit can see, each span from zero to the whole period
  task automatic phase_every_d(int per_length);
    job_t j;
    int pdn, span;
    for (int f = 0; f < 4; f++) begin
      int lo, hi;
      case (f)
        0: begin
          lo = 365;
          hi = 366;
        end
        1: begin
          lo = 181;
          hi = 184;
        end
        2: begin
          lo = 89;
          hi = 92;
        end
        default: begin
          lo = 28;
          hi = 31;
        end
      endcase
      for (int length = lo; length <= hi; length++)
      for (int i = 0; i < per_length; i++) begin
        case (i % 5)
          0: span = 0;
          1: span = 1;
          2: span = length - 1;
          default: span = rand_range(0, length - 1);
        endcase
        pdn = rand_range(0, DN_LAST - 400);
        j.conv = 4;
        j.freq = f;
        j.prev = date_of(pdn);
        j.start = j.prev;
        j.next = date_of(pdn + length);
        j.settle = date_of(pdn + span);
        fill_days(j);
        j.qty = rand_wide(QTY_W);
        j.price = rand_wide(PRICE_W);
        j.coupon = rand_wide(COUPON_W);
        checks[K_BENCH]++;
        if (j.period_days != length) fail(K_BENCH, "stimulus period length is off");
        expect_job(j);
        checks[K_BENCH]++;
        if (j.d != (f == 0 ? 1 : f == 1 ? 2 : f == 2 ? 4 : 12) * length)
          fail(K_BENCH, $sformatf(
               "model base %0d for frequency code %0d and period %0d", j.d, f, length));
        send(j, PH_EVERY_D, $urandom_range(7) == 0 ? 1 : 0);
      end
    end

    // Every base of the reciprocal table through annual periods of 336 to 372 days
    for (int length = 336; length <= 372; length++)
      for (int i = 0; i < per_length; i++) begin
        span = (i % 3 == 0) ? length - 1 : rand_range(0, length - 1);
        pdn = rand_range(0, DN_LAST - 400);
        j.conv = 4;
        j.freq = 0;
        j.prev = date_of(pdn);
        j.start = j.prev;
        j.next = date_of(pdn + length);
        j.settle = date_of(pdn + span);
        fill_days(j);
        j.qty = rand_wide(QTY_W);
        j.price = rand_wide(PRICE_W);
        j.coupon = rand_wide(COUPON_W);
        send(j, PH_EVERY_D, $urandom_range(7) == 0 ? 1 : 0);
      end

    // The fixed bases
    for (int i = 0; i < 4 * per_length; i++) begin
      j = dated_job(2 + (i % 2), rand_range(0, 3));
      j.qty = rand_wide(QTY_W);
      j.price = rand_wide(PRICE_W);
      j.coupon = rand_wide(COUPON_W);
      send(j, PH_EVERY_D);
    end
  endtask

  // 30/360 and 30E/360 over the same spans across the 30th, the 31st and February ends
  task automatic phase_thirty(int count);
    job_t j;
    int y1, m1, d1, y2, m2, d2, months, pick;
    for (int i = 0; i < count; i++) begin
      y1 = rand_range(1900, 2290);
      if ($urandom_range(3) == 0) y1 = 4 * rand_range(475, 572);
      m1   = rand_range(1, 12);
      pick = $urandom_range(7);
      case (pick)
        0: d1 = 30;
        1: d1 = 31;
        2: d1 = month_days(y1, m1);
        3: d1 = 29;
        4: d1 = 28;
        5: d1 = 1;
        default: d1 = rand_range(1, 31);
      endcase
      if (d1 > month_days(y1, m1)) d1 = month_days(y1, m1);
      months = ($urandom_range(3) == 0) ? rand_range(0, 4000) : rand_range(0, 24);
      m2 = m1 + months;
      y2 = y1 + (m2 - 1) / 12;
      m2 = (m2 - 1) % 12 + 1;
      if (y2 > 2299) begin
        y2 = 2299;
        m2 = rand_range(m1, 12);
      end
      pick = $urandom_range(7);
      case (pick)
        0: d2 = 30;
        1: d2 = 31;
        2: d2 = month_days(y2, m2);
        3: d2 = 29;
        4: d2 = 28;
        5: d2 = 1;
        default: d2 = rand_range(1, 31);
      endcase
      if (d2 > month_days(y2, m2)) d2 = month_days(y2, m2);
      if (y2 == y1 && m2 == m1 && d2 < d1) d2 = d1;
      for (int conv = 0; conv < 2; conv++) begin
        j.conv   = conv;
        j.freq   = rand_range(0, 3);
        j.start  = dword(y1, m1, d1);
        j.prev   = j.start;
        j.settle = dword(y2, m2, d2);
        j.next   = date_of(sptr_m_day_number(j.prev) + rand_range(28, 366));
        fill_days(j);
        j.qty = rand_wide(QTY_W);
        j.price = rand_wide(PRICE_W);
        j.coupon = rand_wide(COUPON_W);
        send(j, PH_THIRTY);
      end
    end
  endtask

  // A job of the convention with spans drawn until the model's N and D suit the remainder
  function automatic bit pick_days(ref job_t j, input int conv, input bit need_coprime);
    int n, d;
    for (int tries = 0; tries < 200; tries++) begin
      if (conv == 4) begin
        int pdn, length, f;
        int lengths[4][2];
        f = rand_range(0, 3);
        lengths[0] = '{365, 366};
        lengths[1] = '{181, 184};
        lengths[2] = '{89, 92};
        lengths[3] = '{28, 31};
        length = rand_range(lengths[f][0], lengths[f][1]);
        if (tries % 2 == 1) begin
          f = 0;
          length = rand_range(336, 372);
        end
        pdn = rand_range(0, DN_LAST - 400);
        j.conv = 4;
        j.freq = f;
        j.prev = date_of(pdn);
        j.start = j.prev;
        j.next = date_of(pdn + length);
        j.settle = date_of(pdn + rand_range(1, length - 1));
        fill_days(j);
      end else begin
        j = dated_job(conv, rand_range(0, 3));
        if ($urandom_range(2) == 0) begin
          j.start = date_of(sptr_m_day_number(j.settle) - rand_range(1, 60000));
          fill_days(j);
        end
      end
      sptr_m_day_count(j.conv, j.freq, j.start, j.settle, j.prev, j.next, n, d);
      if (n <= 0 || d <= 0) continue;
      if (!need_coprime || gcd(n, longint'(d) * MILLION) == 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // qty × coupon × N mod (D × 10^6) at zero and at D × 10^6 − 1
  task automatic phase_rem_accr(int count);
    job_t j;
    int n, d;
    longint unsigned divisor, factor, inverse, base, qty, steps, remainder;
    bit [127:0] numerator;
    for (int i = 0; i < count; i++) begin
      bit top;
      top = i % 2;
      if (!pick_days(j, i % 5, top)) begin
        skipped++;
        continue;
      end
      sptr_m_day_count(j.conv, j.freq, j.start, j.settle, j.prev, j.next, n, d);
      divisor = longint'(d) * MILLION;
      j.price = rand_wide(PRICE_W);
      if (top) begin
        // Coupon coprime to the divisor, then the quantity is the residue's inverse image
        do j.coupon = $urandom; while (gcd(j.coupon, divisor) != 1);
        factor = mul_mod(j.coupon, n, divisor);
        inverse = mod_inverse(factor, divisor);
        base = mul_mod(divisor - 1, inverse, divisor);
      end else begin
        j.coupon = (i % 4 == 0) ? 32'hFFFF_FFFF : rand_wide(COUPON_W);
        if (j.coupon == 0) j.coupon = 1;
        factor = mul_mod(j.coupon, n, divisor);
        base   = divisor / gcd(factor, divisor);
      end
      steps = (QTY_MAX - base) / (top ? divisor : base);
      case (i % 3)
        0: qty = base + (top ? divisor : base) * steps;
        1: qty = base;
        default: qty = base + (top ? divisor : base) * (({$urandom, $urandom}) % (steps + 1));
      endcase
      j.qty = qty;
      numerator = 128'(j.qty) * 128'(j.coupon) * 128'(n);
      remainder = 64'(numerator % 128'(divisor));
      checks[K_BENCH]++;
      if (remainder != (top ? divisor - 1 : 0) || j.qty > QTY_MAX || j.qty == 0)
        fail(K_BENCH, $sformatf(
             "accrued remainder stimulus: qty %0d remainder %0d of %0d", j.qty, remainder, divisor
             ));
      send(j, PH_REM_ACCR);
    end
  endtask

  // qty × price mod 10^6 at zero and at 10^6 − 1
  task automatic phase_rem_prin(int count);
    job_t j;
    longint unsigned base, qty, steps, inverse;
    for (int i = 0; i < count; i++) begin
      bit top;
      top = i % 2;
      j = dated_job(rand_conv(), rand_range(0, 3));
      j.coupon = rand_wide(COUPON_W);
      if (top) begin
        do
        j.price = (i % 8 == 1) ? 32'hFFFF_FFFF - rand_range(0, 20) : $urandom;
        while (gcd(
            j.price, MILLION
        ) != 1);
        inverse = mod_inverse(j.price % MILLION, MILLION);
        base = mul_mod(MILLION - 1, inverse, MILLION);
        steps = (QTY_MAX - base) / MILLION;
        qty = base + MILLION * ((i % 3 == 0) ? steps : ({$urandom, $urandom} % (steps + 1)));
      end else begin
        j.price = (i % 4 == 0) ? 32'hFFFF_FFFF : rand_wide(PRICE_W);
        if (j.price == 0) j.price = 1;
        base  = MILLION / gcd(j.price, MILLION);
        steps = QTY_MAX / base;
        qty   = base * ((i % 3 == 0) ? steps : 1 + ({$urandom, $urandom} % steps));
      end
      j.qty = qty;
      checks[K_BENCH]++;
      if (mul_mod(j.qty, j.price, MILLION) != (top ? MILLION - 1 : 0) || j.qty > QTY_MAX)
        fail(K_BENCH, $sformatf("principal remainder stimulus: qty %0d price %0d", j.qty, j.price));
      send(j, PH_REM_PRIN);
    end
  endtask

  // Largest quantity with quantity × factor ≡ target (mod modulus), stepping down by the
  // period of the solutions; zero when the target cannot be reached
  function automatic longint unsigned solve_qty(longint unsigned factor, longint unsigned modulus,
                                                longint unsigned target, int step_down);
    longint unsigned f, g, period, inverse, q0, steps;
    f = factor % modulus;
    g = gcd(f, modulus);
    if (target % g != 0) return 0;
    period = modulus / g;
    inverse = (period == 1) ? 0 : mod_inverse((f / g) % period, period);
    q0 = (period == 1) ? 0 : mul_mod(target / g, inverse, period);
    if (q0 > QTY_MAX) return 0;
    steps = (QTY_MAX - q0) / period;
    if (steps < step_down) return 0;
    return q0 + period * (steps - step_down);
  endfunction

  // Residues of the reduced dividend by the reduced divisor at and around the fractions where
  // the reciprocal estimate turns from one low to exact
  function automatic void bound_residues(longint unsigned reduced, ref longint unsigned list[$]);
    list.delete();
    for (int r = 0; r < 4; r++) list.push_back(r);
    for (int k = 1; k <= 36; k++)
    for (int delta = -1; delta <= 1; delta++) list.push_back(reduced * k / 100 + longint'(delta));
    list.push_back(reduced - 2);
    list.push_back(reduced - 1);
  endfunction

  // Residues in steps of 2^-10 from the reciprocal's own error at this dividend up past the
  // share of the partial products that the multiplier leaves out
  function automatic void add_error_residues(bit [127:0] dividend, longint unsigned reduced,
                                             int shift, ref longint unsigned list[$]);
    bit [255:0] leftover, error_residue;
    leftover = (256'd1 << shift) % reduced;
    error_residue = (256'(dividend) * leftover) >> shift;
    for (int k = -4; k <= 72; k++)
    list.push_back(
        64'((error_residue + 256'(reduced) + 256'((longint'(reduced) * k) / 1024)) % reduced));
  endfunction

  // Operands at the division's error bound for every base, and for the principal
  task automatic phase_bound_sweep();
    job_t j;
    longint unsigned residues[$];
    longint unsigned modulus, reduced, target, factor, achieved;
    bit [127:0] numerator;
    int n, d, spans[3];
    spans = '{262143, 146096, 146097};

    // Accrued: ACT/ACT ICMA with annual periods gives every base from 336 to 372
    for (int base = 336; base <= 372 + 2; base++)
      foreach (spans[si]) begin
        int pdn;
        pdn = rand_range(0, 2000);
        if (base <= 372) begin
          j.conv = 4;
          j.freq = 0;
          j.prev = date_of(pdn);
          j.next = date_of(pdn + base);
        end else begin
          // ACT/360 and ACT/365 Fixed
          j.conv = base - 373 + 2;
          j.freq = rand_range(0, 3);
          j.prev = date_of(pdn);
          j.next = date_of(pdn + 182);
        end
        j.start = j.prev;
        // The nearest span at or below the nominal one whose residues are reachable one by one
        n = spans[si];
        d = (base <= 372) ? base : (base == 373 ? 360 : 365);
        modulus = longint'(d) * MILLION;
        for (int tries = 0; tries < 500; tries++) begin
          if (gcd(mul_mod(32'hFFFF_FFFF, n, modulus), modulus) <= 16 * gcd(32'hFFFF_FFFF, modulus))
            break;
          n--;
        end
        j.settle = date_of(pdn + n);
        fill_days(j);
        sptr_m_day_count(j.conv, j.freq, j.start, j.settle, j.prev, j.next, n, d);
        modulus = longint'(d) * MILLION;
        reduced = modulus / 64;
        bound_residues(reduced, residues);
        add_error_residues(128'(QTY_MAX) * 128'(32'hFFFF_FFFF) * 128'(n) / 64, reduced, 86,
                           residues);
        foreach (residues[ri]) begin
          bit placed;
          placed   = 1'b0;
          j.coupon = 32'hFFFF_FFFF;
          // A coupon that leaves the residues reachable in small steps where one exists
          if (ri % 4 == 3)
            for (int tries = 0; tries < 100; tries++) begin
              j.coupon = 32'hFFFF_FFFF - rand_range(1, 5000);
              if (gcd(mul_mod(j.coupon, n, modulus), modulus) <= 64 * 8) break;
            end
          factor = mul_mod(j.coupon, n, modulus);
          // Reach the residue with the low six bits free, nearest the largest quantity
          for (int t = 0; t < 64 * 64 && !placed; t++) begin
            target = (64 * residues[ri] + t) % modulus;
            j.qty  = solve_qty(factor, modulus, target, ri % 3);
            if (j.qty != 0) placed = 1'b1;
          end
          checks[K_BENCH]++;
          if (!placed) begin
            fail(K_BENCH, $sformatf(
                 "bound stimulus: no quantity for residue %0d of base %0d", residues[ri], d));
            continue;
          end
          numerator = 128'(j.qty) * 128'(j.coupon) * 128'(n);
          achieved  = 64'((numerator / 64) % 128'(reduced));
          if ((achieved + reduced - residues[ri]) % reduced > 64 || j.qty > QTY_MAX)
            fail(K_BENCH, $sformatf(
                 "bound stimulus: residue %0d, %0d meant, base %0d", achieved, residues[ri], d));
          j.price = rand_wide(PRICE_W);
          send(j, PH_BOUND, (ri % 5 == 4) ? 1 : 0);
        end
      end

    // Principal with the largest price and quantity
    reduced = MILLION / 64;
    bound_residues(reduced, residues);
    add_error_residues(128'(QTY_MAX) * 128'(32'hFFFF_FFFF) / 64, reduced, 68, residues);
    for (int rep = 0; rep < 4; rep++)
      foreach (residues[ri]) begin
        bit placed;
        j = dated_job(rand_conv(), rand_range(0, 3));
        j.coupon = rand_wide(COUPON_W);
        j.price = 32'hFFFF_FFFF;
        if (rep != 0)
          for (int tries = 0; tries < 100; tries++) begin
            j.price = 32'hFFFF_FFFF - rand_range(1, 100000);
            if (gcd(j.price, MILLION) <= 64) break;
          end
        placed = 1'b0;
        for (int t = 0; t < 64 * 8 && !placed; t++) begin
          target = (64 * residues[ri] + t) % MILLION;
          j.qty  = solve_qty(j.price, MILLION, target, rep);
          if (j.qty != 0) placed = 1'b1;
        end
        checks[K_BENCH]++;
        if (!placed) begin
          fail(K_BENCH, $sformatf(
               "bound stimulus: no quantity for principal residue %0d", residues[ri]));
          continue;
        end
        achieved = ((128'(j.qty) * 128'(j.price)) / 64) % 128'(reduced);
        if ((achieved + reduced - residues[ri]) % reduced > 8)
          fail(K_BENCH, $sformatf(
               "bound stimulus: principal residue %0d, %0d meant", achieved, residues[ri]));
        send(j, PH_BOUND);
      end
  endtask

  // Undefined convention codes: principal exact, accrued free
  task automatic phase_undefined(int count);
    job_t j;
    for (int i = 0; i < count; i++) begin
      j = dated_job(0, rand_range(0, 3));
      j.conv = rand_range(5, 7);
      j.qty = rand_wide(QTY_W);
      j.price = rand_wide(PRICE_W);
      j.coupon = rand_wide(COUPON_W);
      send(j, PH_UNDEFINED, $urandom_range(1));
    end
  endtask

  // Largest numerators for every base, with the remainder just below the divisor or zero.
  // A reciprocal estimate errs most there.
  task automatic phase_bound();
    job_t j;
    int n, d;
    longint unsigned divisor, inverse, base, residue;
    bit [127:0] numerator;
    for (int config_index = 0; config_index < 24; config_index++)
      for (int rep = 0; rep < 40; rep++) begin
        bit found;
        found = 1'b0;
        // Dates with the largest span of the configuration and N coprime to the divisor
        for (int tries = 0; tries < 400 && !found; tries++) begin
          int span, pdn;
          if (config_index < 4) begin
            j.conv = config_index;
            j.freq = rand_range(0, 3);
            span = DN_LAST - tries - rand_range(0, (rep % 4 == 0) ? 0 : 3000);
            pdn = rand_range(0, DN_LAST - span);
            j.start = date_of(pdn);
            j.prev = j.start;
            j.settle = date_of(pdn + span);
            j.next = date_of(pdn + rand_range(28, 366));
          end else begin
            int f, length;
            f = (config_index - 4) / 5;
            case (f)
              0: length = 365 + (config_index - 4) % 2;
              1: length = 181 + (config_index - 4) % 5 % 4;
              2: length = 89 + (config_index - 4) % 5 % 4;
              default: length = 28 + (config_index - 4) % 5 % 4;
            endcase
            j.conv = 4;
            j.freq = f;
            pdn = rand_range(0, DN_LAST - 400);
            j.prev = date_of(pdn);
            j.start = j.prev;
            j.next = date_of(pdn + length);
            span = length - 1 - ((rep % 4 == 0) ? tries : rand_range(0, length - 2));
            if (span < 1) span = 1;
            j.settle = date_of(pdn + span);
          end
          fill_days(j);
          sptr_m_day_count(j.conv, j.freq, j.start, j.settle, j.prev, j.next, n, d);
          if (n > 0 && gcd(n, longint'(d) * MILLION) == 1) found = 1'b1;
        end
        if (!found) begin
          skipped++;
          continue;
        end
        divisor  = longint'(d) * MILLION;

        // Largest coupon coprime to the divisor, then the largest quantity with the residue
        j.coupon = 32'hFFFF_FFFF - ((rep % 2 == 0) ? 0 : rand_range(0, 100000));
        while (gcd(j.coupon, divisor) != 1) j.coupon--;
        case (rep % 5)
          0, 1: residue = divisor - 1;
          2: residue = divisor - 2;
          3: residue = 0;
          default: residue = divisor - 1 - rand_range(0, 1000);
        endcase
        inverse = mod_inverse(mul_mod(j.coupon, n, divisor), divisor);
        base = mul_mod(residue, inverse, divisor);
        j.qty = base + divisor * ((QTY_MAX - base) / divisor);
        if (rep % 8 == 7) j.qty = base + divisor * rand_range(0, int'((QTY_MAX - base) / divisor));
        j.price   = rand_wide(PRICE_W);
        numerator = 128'(j.qty) * 128'(j.coupon) * 128'(n);
        checks[K_BENCH]++;
        if (64'(numerator % 128'(divisor)) != residue || j.qty > QTY_MAX)
          fail(K_BENCH, $sformatf(
               "bound stimulus: qty %0d coupon %0d N %0d D %0d", j.qty, j.coupon, n, d));
        send(j, PH_BOUND, $urandom_range(3) == 0 ? 1 : 0);
      end
  endtask

  // Resets in traffic, each followed by a job in the first cycle after it
  task automatic phase_reset(int count);
    job_t j;
    for (int i = 0; i < count; i++) begin
      j = dated_job(rand_conv(), rand_range(0, 3));
      j.qty = rand_wide(QTY_W);
      j.price = rand_wide(PRICE_W);
      j.coupon = rand_wide(COUPON_W);
      j.reset_before = (i % 41 == 40);
      send(j, PH_RESET, (j.reset_before || $urandom_range(4) != 0) ? 0 : 1);
    end
  endtask

  int unsigned end_errors;

  function automatic void end_fail(string text);
    end_errors++;
    $error("%0s", text);
  endfunction

  // MAIN
  initial begin
    cycle   = 0;
    rst_n   = 1'b0;
    driving = 1'b0;
    drive_job_idle();
    drive_date_idle();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    driving = 1'b1;

    phase_max();
    phase_every_d(400);
    phase_thirty(20000);
    phase_rem_accr(20000);
    phase_rem_prin(10000);
    phase_long(10000);
    phase_bound();
    phase_bound_sweep();
    phase_undefined(2000);
    phase_random(100000);
    phase_reset(1000);

    while (job_q.size() != 0) @(negedge clk);
    repeat (LAT + 4) @(negedge clk);
    driving = 1'b0;

    $display("sptr_accr: %0d jobs sent, %0d results seen", jobs_sent, jobs_seen);
    for (int p = 0; p <= PH_LAST; p++)
    $display("  phase %0s: %0d jobs", phase_name[p], phase_jobs[p]);
    $display("  bases seen: %0d distinct, remainder jobs skipped: %0d", d_seen.num(), skipped);
    for (int k = 0; k < K_COUNT; k++)
    $display("  %0s: %0d checks, %0d failures", kind_name[k], checks[k], fails[k]);
    $display("  resets in traffic: %0d, jobs lost in them: %0d", resets_done, jobs_dropped);
    if (resets_done == 0 || jobs_dropped == 0) end_fail("no reset in traffic was exercised");
    for (int c = 0; c < COVER_COUNT; c++) begin
      $display("  cover %0s: %0d", cover_name[c], cover_hits[c]);
      if (cover_hits[c] == 0) end_fail($sformatf("cover point never hit: %0s", cover_name[c]));
    end
    $display("  bases with a remainder of divisor - 1: %0d of %0d", top_rem_d.num(), d_seen.num());
    if (top_rem_d.num() != d_seen.num() || d_seen.num() != 37)
      end_fail("not every base was hit with a remainder of divisor - 1");
    if (jobs_seen + jobs_dropped != jobs_sent)
      end_fail($sformatf(
               "%0d jobs sent, %0d results, %0d lost in reset", jobs_sent, jobs_seen, jobs_dropped
               ));
    if (skipped != 0) end_fail($sformatf("%0d remainder jobs could not be built", skipped));
    if (fail_total == 0 && end_errors == 0) $display("TEST PASSED");
    else
      $display(
          "TEST FAILED with %0d check failures and %0d end-of-run errors", fail_total, end_errors
      );
    $finish;
  end

  // Watchdog in cycles
  initial begin
    repeat (5_000_000) @(posedge clk);
    $error("watchdog: the bench did not finish in 5,000,000 cycles");
    $display("TEST FAILED by the watchdog");
    $finish;
  end

endmodule

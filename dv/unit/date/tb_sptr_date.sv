module tb_sptr_date;
  `include "sptr_msg.vh"
  `include "sptr_tbl.vh"
  `include "sptr_stage.vh"
  `include "sptr_model_dpi.svh"

  localparam int LAT = J_DATE_OUT;
  localparam int RING = 16;
  localparam int FIRST_YEAR = 1900;
  localparam int LAST_YEAR = 2299;
  localparam int PRINT_LIMIT = 40;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT PORTS
  logic                 rx_job_valid;
  logic [   DATE_W-1:0] rx_job_settle;
  logic [   DATE_W-1:0] csr_busdate;
  logic [   DATE_W-1:0] ins_mat;
  logic [   DATE_W-1:0] ins_dated;
  logic [   DATE_W-1:0] ins_first;
  logic [   FREQ_W-1:0] ins_freq;
  logic                 ins_eom;
  logic                 date_valid;
  logic                 date_settle_ok;
  logic                 date_bus_ok;
  logic                 date_table_ok;
  logic                 date_before_dated;
  logic                 date_before_first;
  logic                 date_early;
  logic                 date_late;
  logic                 date_weekend;
  logic                 date_matured;
  logic [ DAYNUM_W-1:0] date_settle_dn;
  logic [WEEKDAY_W-1:0] date_settle_wd;
  logic [   DATE_W-1:0] date_prev;
  logic [   DATE_W-1:0] date_next;
  logic [   DATE_W-1:0] date_start;
  logic [   DATE_W-1:0] date_settle;
  logic [ DAYNUM_W-1:0] date_act_days;
  logic [          8:0] date_period_days;

  sptr_date dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rx_job_valid     (rx_job_valid),
      .rx_job_settle    (rx_job_settle),
      .csr_busdate      (csr_busdate),
      .ins_mat          (ins_mat),
      .ins_dated        (ins_dated),
      .ins_first        (ins_first),
      .ins_freq         (ins_freq),
      .ins_eom          (ins_eom),
      .date_valid       (date_valid),
      .date_settle_ok   (date_settle_ok),
      .date_bus_ok      (date_bus_ok),
      .date_table_ok    (date_table_ok),
      .date_before_dated(date_before_dated),
      .date_before_first(date_before_first),
      .date_early       (date_early),
      .date_late        (date_late),
      .date_weekend     (date_weekend),
      .date_matured     (date_matured),
      .date_settle_dn   (date_settle_dn),
      .date_settle_wd   (date_settle_wd),
      .date_prev        (date_prev),
      .date_next        (date_next),
      .date_start       (date_start),
      .date_settle      (date_settle),
      .date_act_days    (date_act_days),
      .date_period_days (date_period_days)
  );

  // JOBS AND EXPECTED RESULTS
  typedef struct {
    bit [31:0] settle;
    bit [31:0] bus;
    bit [31:0] mat;
    bit [31:0] dated;
    bit [31:0] first;
    bit [1:0]  freq;
    bit        eom;
    int        gap;
    int        phase;
    bit        reset_before;
    bit        settle_ok;
    bit        bus_ok;
    bit        table_ok;
    bit        all_ok;
    bit        before_dated;
    bit        before_first;
    bit        early;
    bit        late;
    bit        weekend;
    bit        matured;
    int        settle_dn;
    int        weekday;
    bit [31:0] prev;
    bit [31:0] next;
    bit [31:0] start;
    int        act_days;
    int        period_days;
  } job_t;

  job_t        job_q     [   $];
  job_t        ring      [RING];
  bit          ring_valid[RING];
  int unsigned cycle;
  bit          driving;
  bit          all_sent;

  // CHECK COUNTERS
  typedef enum int {
    K_VALID,
    K_SETTLE_OK,
    K_BUS_OK,
    K_TABLE_OK,
    K_BEFORE_DATED,
    K_BEFORE_FIRST,
    K_EARLY,
    K_LATE,
    K_WEEKEND,
    K_MATURED,
    K_DAYNUM,
    K_WEEKDAY,
    K_PREV,
    K_NEXT,
    K_START,
    K_SETTLE,
    K_ACT_DAYS,
    K_PERIOD_DAYS,
    K_BENCH,
    K_COUNT
  } kind_t;

  string       kind_name   [K_COUNT];
  int unsigned checks      [K_COUNT];
  int unsigned fails       [K_COUNT];
  int unsigned fail_total;
  int unsigned jobs_sent;
  int unsigned jobs_seen;
  int unsigned phase_jobs  [     16];
  string       phase_name  [     16];
  int unsigned sweep_valid;

  initial begin
    kind_name[K_VALID]        = "date_valid";
    kind_name[K_SETTLE_OK]    = "date_settle_ok";
    kind_name[K_BUS_OK]       = "date_bus_ok";
    kind_name[K_TABLE_OK]     = "date_table_ok";
    kind_name[K_BEFORE_DATED] = "date_before_dated";
    kind_name[K_BEFORE_FIRST] = "date_before_first";
    kind_name[K_EARLY]        = "date_early";
    kind_name[K_LATE]         = "date_late";
    kind_name[K_WEEKEND]      = "date_weekend";
    kind_name[K_MATURED]      = "date_matured";
    kind_name[K_DAYNUM]       = "date_settle_dn";
    kind_name[K_WEEKDAY]      = "date_settle_wd";
    kind_name[K_PREV]         = "date_prev";
    kind_name[K_NEXT]         = "date_next";
    kind_name[K_START]        = "date_start";
    kind_name[K_SETTLE]       = "date_settle";
    kind_name[K_ACT_DAYS]     = "date_act_days";
    kind_name[K_PERIOD_DAYS]  = "date_period_days";
    kind_name[K_BENCH]        = "stimulus self-check";
  end

  function automatic string job_text(job_t j);
    return $sformatf(
        "phase %0s settle %08h bus %08h mat %08h dated %08h first %08h freq %0d eom %0d",
        phase_name[j.phase],
        j.settle,
        j.bus,
        j.mat,
        j.dated,
        j.first,
        j.freq,
        j.eom
    );
  endfunction

  function automatic void fail(kind_t kind, string text);
    fails[kind]++;
    fail_total++;
    if (fail_total <= PRINT_LIMIT) $error("%0s", text);
  endfunction

  function automatic void check(kind_t kind, logic [63:0] seen, logic [63:0] expected, job_t j);
    checks[kind]++;
    if (seen !== expected) begin
      fails[kind]++;
      fail_total++;
      if (fail_total <= PRINT_LIMIT)
        $error(
            "%0s seen %0d (0x%0h) expected %0d (0x%0h): %0s",
            kind_name[kind],
            seen,
            seen,
            expected,
            expected,
            job_text(
                j
            )
        );
    end
  endfunction

  // CALENDAR ARITHMETIC FOR STIMULUS ONLY
  function automatic bit [31:0] dword(int year, int month, int day);
    return {year[15:0], month[7:0], day[7:0]};
  endfunction

  function automatic int year_of(bit [31:0] d);
    return int'(d[31:16]);
  endfunction

  function automatic int month_of(bit [31:0] d);
    return int'(d[15:8]);
  endfunction

  function automatic int day_of(bit [31:0] d);
    return int'(d[7:0]);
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

  // Day number from 1900-01-01 of any proleptic Gregorian date
  function automatic int dn_of(bit [31:0] d);
    int y, m, dd, era, yoe, doy, doe;
    y  = year_of(d);
    m  = month_of(d);
    dd = day_of(d);
    if (m <= 2) y = y - 1;
    era = (y >= 0 ? y : y - 399) / 400;
    yoe = y - era * 400;
    doy = (153 * (m > 2 ? m - 3 : m + 9) + 2) / 5 + dd - 1;
    doe = yoe * 365 + yoe / 4 - yoe / 100 + doy;
    return era * 146097 + doe - 719468 + 25567;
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

  localparam int DN_LAST = 146096;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit [31:0] rand_date();
    return date_of(rand_range(0, DN_LAST));
  endfunction

  function automatic bit [31:0] clamp_date(int dn);
    if (dn < 0) dn = 0;
    if (dn > DN_LAST) dn = DN_LAST;
    return date_of(dn);
  endfunction

  // EXPECTED VALUES FROM THE MODEL
  function automatic void expect_job(ref job_t j);
    int unsigned prev, next;
    int sdn, bdn, mdn, ddn, fdn;
    j.settle_ok = sptr_m_date_ok(j.settle) != 0;
    j.bus_ok = sptr_m_date_ok(j.bus) != 0;
    j.table_ok = (sptr_m_date_ok(j.mat) != 0) && (sptr_m_date_ok(j.dated) != 0) &&
        (sptr_m_date_ok(j.first) != 0);
    j.all_ok = j.settle_ok && j.bus_ok && j.table_ok;
    if (!j.all_ok) return;
    sdn = sptr_m_day_number(j.settle);
    bdn = sptr_m_day_number(j.bus);
    mdn = sptr_m_day_number(j.mat);
    ddn = sptr_m_day_number(j.dated);
    fdn = sptr_m_day_number(j.first);
    j.settle_dn = sdn;
    j.weekday = sptr_m_weekday(j.settle);
    j.before_dated = sdn < ddn;
    j.before_first = sdn < fdn;
    j.early = sdn < bdn;
    j.late = sdn > bdn + 30;
    j.weekend = j.weekday >= 5;
    j.matured = sdn >= mdn;
    sptr_m_coupon_dates(j.settle, j.mat, j.freq, j.eom, prev, next);
    j.prev = prev;
    j.next = next;
    j.start = j.before_first ? j.dated : j.prev;
    j.act_days = sdn - sptr_m_day_number(j.start);
    j.period_days = sptr_m_day_number(j.next) - sptr_m_day_number(j.prev);
  endfunction

  // COVER POINTS, counted on the expected values of the jobs sent
  localparam int COVER_COUNT = 26;
  string       cover_name[COVER_COUNT];
  int unsigned cover_hits[COVER_COUNT];

  initial begin
    cover_name[0]  = "settlement invalid";
    cover_name[1]  = "business date invalid";
    cover_name[2]  = "table date invalid";
    cover_name[3]  = "29 February 2000 as settlement";
    cover_name[4]  = "29 February 1900, 2100 or 2200 as settlement";
    cover_name[5]  = "before the dated date";
    cover_name[6]  = "before the first coupon date";
    cover_name[7]  = "early by one day";
    cover_name[8]  = "business date + 30, not late";
    cover_name[9]  = "business date + 31, late";
    cover_name[10] = "weekend";
    cover_name[11] = "settlement on maturity";
    cover_name[12] = "settlement the day before maturity";
    cover_name[13] = "settlement on a coupon date";
    cover_name[14] = "settlement the day before a coupon date";
    cover_name[15] = "end-of-month coupon in February";
    cover_name[16] = "clamped coupon in February";
    cover_name[17] = "frequency 1";
    cover_name[18] = "frequency 2";
    cover_name[19] = "frequency 4";
    cover_name[20] = "frequency 12";
    cover_name[21] = "maturity day 29 to 31 without end-of-month";
    cover_name[22] = "maturity day 29 to 31 with end-of-month";
    cover_name[23] = "coupon date before 1900";
    cover_name[24] = "coupon date after 2299";
    cover_name[25] = "accrual span above 2,047 days";
  end

  function automatic void cover_job(job_t j);
    bit [31:0] feb29;
    if (!j.settle_ok) cover_hits[0]++;
    if (!j.bus_ok) cover_hits[1]++;
    if (!j.table_ok) cover_hits[2]++;
    if (j.settle == dword(2000, 2, 29) && j.settle_ok) cover_hits[3]++;
    if ((j.settle == dword(
            1900, 2, 29
        ) || j.settle == dword(
            2100, 2, 29
        ) || j.settle == dword(
            2200, 2, 29
        )) && !j.settle_ok)
      cover_hits[4]++;
    if (!j.all_ok) return;
    if (j.before_dated) cover_hits[5]++;
    if (j.before_first) cover_hits[6]++;
    if (j.settle_dn == sptr_m_day_number(j.bus) - 1) cover_hits[7]++;
    if (j.settle_dn == sptr_m_day_number(j.bus) + 30 && !j.late) cover_hits[8]++;
    if (j.settle_dn == sptr_m_day_number(j.bus) + 31 && j.late) cover_hits[9]++;
    if (j.weekend) cover_hits[10]++;
    if (j.settle == j.mat) cover_hits[11]++;
    if (j.settle_dn == sptr_m_day_number(j.mat) - 1) cover_hits[12]++;
    if (j.settle == j.prev) cover_hits[13]++;
    if (j.settle_dn == sptr_m_day_number(j.next) - 1) cover_hits[14]++;
    if (j.eom && month_of(j.prev) == 2) cover_hits[15]++;
    if (!j.eom && month_of(j.prev) == 2 && day_of(j.mat) > day_of(j.prev)) cover_hits[16]++;
    cover_hits[17+j.freq]++;
    if (day_of(j.mat) >= 29 && !j.eom) cover_hits[21]++;
    if (day_of(j.mat) >= 29 && j.eom) cover_hits[22]++;
    if (year_of(j.prev) < FIRST_YEAR) cover_hits[23]++;
    if (year_of(j.next) > LAST_YEAR) cover_hits[24]++;
    if (!j.before_dated && j.act_days > 2047) cover_hits[25]++;
  endfunction

  // Queue a job; the generator waits while the driver is behind
  task automatic send(job_t j, int phase, int gap = 0);
    j.phase = phase;
    j.gap   = gap;
    expect_job(j);
    cover_job(j);
    phase_jobs[phase]++;
    while (job_q.size() >= 256) @(negedge clk);
    job_q.push_back(j);
  endtask

  function automatic job_t make_job(bit [31:0] settle, bit [31:0] bus, bit [31:0] mat,
                                    bit [31:0] dated, bit [31:0] first, int freq, int eom);
    job_t j;
    j.settle = settle;
    j.bus = bus;
    j.mat = mat;
    j.dated = dated;
    j.first = first;
    j.freq = freq[1:0];
    j.eom = eom[0];
    return j;
  endfunction

  // Valid surroundings for a settlement day number
  function automatic job_t around(bit [31:0] settle, int sdn);
    int mdn, ddn, fdn;
    mdn = sdn + rand_range(-400, 12000);
    ddn = sdn - rand_range(-60, 4000);
    fdn = ddn + rand_range(0, 900);
    return make_job(
        settle,
        clamp_date(
            sdn - rand_range(-3, 33)
        ),
        clamp_date(
            mdn
        ),
        clamp_date(
            ddn
        ),
        clamp_date(
            fdn
        ),
        rand_range(
            0, 3
        ),
        rand_range(
            0, 1)
    );
  endfunction

  // DRIVER AND MONITOR
  int gap_left;
  int reset_left;
  int unsigned resets_done;
  int unsigned jobs_dropped;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;

  task automatic drive_idle();
    rx_job_valid  = 1'b0;
    rx_job_settle = $urandom;
    csr_busdate   = $urandom;
    ins_mat       = $urandom;
    ins_dated     = $urandom;
    ins_first     = $urandom;
    ins_freq      = $urandom;
    ins_eom       = $urandom;
  endtask

  always @(negedge clk) begin
    job_t j;
    int   slot;
    // Reset in traffic: every job in flight is lost and nothing is valid
    if (driving && reset_left > 0) begin
      checks[K_VALID]++;
      if (date_valid !== 1'b0)
        fail(K_VALID, $sformatf("date_valid is %b in reset, cycle %0d", date_valid, cycle));
      reset_left--;
      drive_idle();
      if (reset_left == 0) rst_n = 1'b1;
    end
    if (rst_n && driving && job_q.size() > 0 && job_q[0].reset_before && gap_left == 0) begin
      job_q[0].reset_before = 1'b0;
      rst_n = 1'b0;
      reset_left = 3;
      resets_done++;
      for (int s = 0; s < RING; s++) begin
        if (ring_valid[s]) jobs_dropped++;
        ring_valid[s] = 1'b0;
      end
      drive_idle();
    end else if (rst_n && driving) begin
      // Check the job driven LAT cycles ago
      slot = (cycle + RING - LAT) % RING;
      check(K_VALID, date_valid, ring_valid[slot], ring[slot]);
      if (ring_valid[slot] && date_valid === 1'b1) begin
        jobs_seen++;
        compare(ring[slot]);
      end
      ring_valid[slot] = 1'b0;

      // Drive this cycle
      slot = cycle % RING;
      ring_valid[slot] = 1'b0;
      if (gap_left > 0) begin
        gap_left--;
        drive_idle();
      end else if (job_q.size() > 0 && job_q[0].gap > 0) begin
        gap_left = job_q[0].gap - 1;
        job_q[0].gap = 0;
        drive_idle();
      end else if (job_q.size() > 0) begin
        j = job_q.pop_front();
        rx_job_valid = 1'b1;
        rx_job_settle = j.settle;
        csr_busdate = j.bus;
        ins_mat = j.mat;
        ins_dated = j.dated;
        ins_first = j.first;
        ins_freq = j.freq;
        ins_eom = j.eom;
        ring[slot] = j;
        ring_valid[slot] = 1'b1;
        jobs_sent++;
      end else begin
        drive_idle();
      end
    end
  end

  task automatic compare(job_t j);
    check(K_SETTLE_OK, date_settle_ok, j.settle_ok, j);
    check(K_BUS_OK, date_bus_ok, j.bus_ok, j);
    check(K_TABLE_OK, date_table_ok, j.table_ok, j);
    if (!j.all_ok) return;
    check(K_BEFORE_DATED, date_before_dated, j.before_dated, j);
    check(K_BEFORE_FIRST, date_before_first, j.before_first, j);
    check(K_EARLY, date_early, j.early, j);
    check(K_LATE, date_late, j.late, j);
    check(K_WEEKEND, date_weekend, j.weekend, j);
    check(K_MATURED, date_matured, j.matured, j);
    check(K_DAYNUM, date_settle_dn, j.settle_dn, j);
    check(K_WEEKDAY, date_settle_wd, j.weekday, j);
    check(K_PREV, date_prev, j.prev, j);
    check(K_NEXT, date_next, j.next, j);
    check(K_START, date_start, j.start, j);
    check(K_SETTLE, date_settle, j.settle, j);
    check(K_PERIOD_DAYS, date_period_days, j.period_days, j);
    // A settlement before the dated date is rejected, so its span has no value to check
    if (!j.before_dated) check(K_ACT_DAYS, date_act_days, j.act_days, j);
  endtask

  // STIMULUS PHASES
  localparam int PH_SWEEP = 0;
  localparam int PH_INVALID = 1;
  localparam int PH_WINDOW = 2;
  localparam int PH_MATURED = 3;
  localparam int PH_COUPON = 4;
  localparam int PH_ON_COUPON = 5;
  localparam int PH_START = 6;
  localparam int PH_RANDOM = 7;
  localparam int PH_GARBAGE = 8;
  localparam int PH_RANGE_END = 9;
  localparam int PH_RESET = 10;

  initial begin
    phase_name[PH_SWEEP]     = "sweep";
    phase_name[PH_INVALID]   = "invalid";
    phase_name[PH_WINDOW]    = "window";
    phase_name[PH_MATURED]   = "matured";
    phase_name[PH_COUPON]    = "coupon";
    phase_name[PH_ON_COUPON] = "on-coupon";
    phase_name[PH_START]     = "start";
    phase_name[PH_RANDOM]    = "random";
    phase_name[PH_GARBAGE]   = "garbage";
    phase_name[PH_RANGE_END] = "range-end";
    phase_name[PH_RESET]     = "reset";
  end

  // Every year, month and day 1 to 31 as settlement
  task automatic phase_sweep();
    job_t j;
    int   sdn;
    for (int y = FIRST_YEAR; y <= LAST_YEAR; y++)
      for (int m = 1; m <= 12; m++)
        for (int d = 1; d <= 31; d++) begin
          sdn = dn_of(dword(y, m, d > month_days(y, m) ? month_days(y, m) : d));
          j   = around(dword(y, m, d), sdn);
          if (d <= month_days(y, m)) begin
            sweep_valid++;
            checks[K_BENCH]++;
            if (date_of(sdn) != dword(y, m, d) || sptr_m_day_number(dword(y, m, d)) != sdn) begin
              fails[K_BENCH]++;
              fail_total++;
              if (fail_total <= PRINT_LIMIT)
                $error("stimulus calendar disagrees with the model at %04d-%02d-%02d", y, m, d);
            end
          end
          send(j, PH_SWEEP);
        end
  endtask

  // Each edge word in every date input, the others valid
  task automatic phase_invalid();
    int years[] = '{
        0,
        1000,
        1899,
        1900,
        1901,
        1904,
        1996,
        1999,
        2000,
        2004,
        2023,
        2024,
        2100,
        2104,
        2200,
        2299,
        2300,
        2400,
        65535
    };
    int months[] = '{0, 1, 2, 3, 4, 6, 9, 11, 12, 13, 14, 255};
    int days[] = '{0, 1, 27, 28, 29, 30, 31, 32, 255};
    job_t j;
    bit [31:0] w;
    int sdn;
    foreach (years[yi])
      foreach (months[mi])
        foreach (days[di]) begin
          w = dword(years[yi], months[mi], days[di]);
          for (int pos = 0; pos < 5; pos++) begin
            sdn = rand_range(3000, DN_LAST - 13000);
            j   = around(date_of(sdn), sdn);
            case (pos)
              0: j.settle = w;
              1: j.bus = w;
              2: j.mat = w;
              3: j.dated = w;
              default: j.first = w;
            endcase
            send(j, PH_INVALID, $urandom_range(3) == 0 ? 1 : 0);
          end
        end

    // Every month-end day, 28 to 32, in every year of the range for each input
    for (int y = FIRST_YEAR - 1; y <= LAST_YEAR + 1; y++)
      for (int m = 1; m <= 12; m++)
        for (int d = 28; d <= 32; d++) begin
          if (d < 29 && m != 2) continue;
          sdn = rand_range(3000, DN_LAST - 13000);
          j   = around(date_of(sdn), sdn);
          case ($urandom_range(
              4
          ))
            0: j.settle = dword(y, m, d);
            1: j.bus = dword(y, m, d);
            2: j.mat = dword(y, m, d);
            3: j.dated = dword(y, m, d);
            default: j.first = dword(y, m, d);
          endcase
          send(j, PH_INVALID);
        end
  endtask

  // Settlement around the business date
  task automatic phase_window(int count);
    int   offsets[] = '{-400, -31, -30, -29, -2, -1, 0, 1, 2, 28, 29, 30, 31, 32, 60, 400};
    job_t j;
    int bdn, sdn;
    for (int i = 0; i < count; i++) begin
      bdn = (i % 50 == 0) ? rand_range(DN_LAST - 40, DN_LAST) : rand_range(0, DN_LAST);
      sdn = bdn + offsets[i%$size(offsets)];
      if (i % 7 == 3) sdn = bdn + rand_range(-40, 40);
      if (sdn < 0 || sdn > DN_LAST) sdn = bdn;
      j = around(date_of(sdn), sdn);
      j.bus = date_of(bdn);
      send(j, PH_WINDOW, $urandom_range(7) == 0 ? rand_range(1, 3) : 0);
    end
  endtask

  // Settlement around maturity
  task automatic phase_matured(int count);
    job_t j;
    int sdn, mdn;
    for (int i = 0; i < count; i++) begin
      mdn = rand_range(2, DN_LAST - 2);
      sdn = mdn + (i % 5) - 2;
      j = around(date_of(sdn), sdn);
      j.mat = date_of(mdn);
      send(j, PH_MATURED);
    end
  endtask

  // Every frequency and flag against maturity days near the month end
  task automatic phase_coupon();
    int   mat_days[] = '{1, 15, 27, 28, 29, 30, 31};
    job_t j;
    int mdn, sdn, md;
    bit [31:0] mat;
    for (int f = 0; f < 4; f++)
      for (int e = 0; e < 2; e++)
        for (int m = 1; m <= 12; m++)
          foreach (mat_days[di])
            for (int rep = 0; rep < 12; rep++) begin
              int y;
              y = rand_range(1905, 2295);
              // Leap February maturities need a leap year
              if (m == 2 && rep % 2 == 0) y = 4 * rand_range(477, 573);
              if (m == 2 && rep == 1) y = 2000;
              md = mat_days[di];
              if (md > month_days(y, m)) md = month_days(y, m);
              mat = dword(y, m, md);
              mdn = dn_of(mat);
              case (rep % 4)
                0: sdn = mdn - rand_range(0, 800);
                1: sdn = mdn - rand_range(0, 12000);
                2: sdn = mdn + rand_range(-40, 40);
                default: sdn = rand_range(0, DN_LAST);
              endcase
              if (sdn < 0 || sdn > DN_LAST) sdn = rand_range(0, DN_LAST);
              j = around(date_of(sdn), sdn);
              j.mat = mat;
              j.freq = f;
              j.eom = e;
              send(j, PH_COUPON);
            end
  endtask

  // Settlement on, just before and just after coupon dates
  task automatic phase_on_coupon(int count);
    job_t j;
    int unsigned prev, next;
    int mdn, sdn, cdn, md, y, m;
    bit [31:0] mat;
    for (int i = 0; i < count; i++) begin
      y = rand_range(1901, 2298);
      m = rand_range(1, 12);
      case (i % 4)
        0: md = month_days(y, m);
        1: md = rand_range(28, month_days(y, m));
        default: md = rand_range(1, month_days(y, m));
      endcase
      mat = dword(y, m, md);
      mdn = dn_of(mat);
      sdn = mdn - rand_range(0, 9000);
      if (sdn < 0) sdn = rand_range(0, mdn);
      sptr_m_coupon_dates(date_of(sdn), mat, i % 4, (i / 4) % 2, prev, next);
      case ((i / 8) % 6)
        0, 1: cdn = sptr_m_day_number(prev);
        2: cdn = sptr_m_day_number(prev) - 1;
        3: cdn = sptr_m_day_number(prev) + 1;
        4: cdn = sptr_m_day_number(next);
        default: cdn = sptr_m_day_number(next) - 1;
      endcase
      if (cdn < 0 || cdn > DN_LAST) cdn = sdn;
      j = around(date_of(cdn), cdn);
      j.mat = mat;
      j.freq = i % 4;
      j.eom = (i / 4) % 2;
      send(j, PH_ON_COUPON);
    end
  endtask

  // Settlement around the dated and first coupon dates
  task automatic phase_start(int count);
    job_t j;
    int ddn, fdn, sdn;
    for (int i = 0; i < count; i++) begin
      ddn = rand_range(0, DN_LAST - 2000);
      fdn = ddn + ((i % 9 == 0) ? rand_range(0, 3) : rand_range(0, 1500));
      case (i % 8)
        0: sdn = ddn - 1;
        1: sdn = ddn;
        2: sdn = ddn + 1;
        3: sdn = fdn - 1;
        4: sdn = fdn;
        5: sdn = fdn + 1;
        6: sdn = rand_range(ddn, fdn);
        default: sdn = ddn + rand_range(0, 3000);
      endcase
      if (sdn < 0 || sdn > DN_LAST) sdn = ddn;
      j = around(date_of(sdn), sdn);
      j.dated = date_of(ddn);
      j.first = date_of(fdn);
      j.mat = clamp_date(fdn + rand_range(0, 12000));
      send(j, PH_START, $urandom_range(5) == 0 ? 1 : 0);
    end
  endtask

  // Any valid dates in any relation, with random gaps
  task automatic phase_random(int count);
    job_t j;
    for (int i = 0; i < count; i++) begin
      j = make_job(
          rand_date(),
          rand_date(),
          rand_date(),
          rand_date(),
          rand_date(),
          rand_range(
              0, 3
          ),
          rand_range(
              0, 1)
      );
      if (i % 3 == 0) j = around(j.settle, dn_of(j.settle));
      send(j, PH_RANDOM, $urandom_range(3) == 0 ? rand_range(1, 4) : 0);
    end
  endtask

  // Random words, mostly invalid
  task automatic phase_garbage(int count);
    job_t j;
    int   sdn;
    for (int i = 0; i < count; i++) begin
      sdn = rand_range(0, DN_LAST);
      j   = around(date_of(sdn), sdn);
      if ($urandom_range(1)) j.settle = $urandom;
      if ($urandom_range(1)) j.bus = $urandom;
      if ($urandom_range(1)) j.mat = $urandom;
      if ($urandom_range(1)) j.dated = $urandom;
      if ($urandom_range(1)) j.first = $urandom;
      send(j, PH_GARBAGE, $urandom_range(1));
    end
  endtask

  // Dates at both ends of the range, where derived coupon dates leave it
  task automatic phase_range_end(int count);
    job_t j;
    int sdn, mdn;
    for (int i = 0; i < count; i++) begin
      if (i % 2 == 0) begin
        sdn = rand_range(0, 400);
        mdn = rand_range(0, 1200);
      end else begin
        sdn = rand_range(DN_LAST - 400, DN_LAST);
        mdn = rand_range(DN_LAST - 2000, DN_LAST);
      end
      j = around(date_of(sdn), sdn);
      j.mat = date_of(mdn);
      j.dated = clamp_date(sdn - rand_range(0, 500));
      j.first = clamp_date(dn_of(j.dated) + rand_range(0, 500));
      j.bus = clamp_date(sdn - rand_range(0, 30));
      send(j, PH_RANGE_END);
    end

    // Settlement and maturity at opposite ends of the range, the largest month distances
    for (int sm = 1; sm <= 12; sm++)
      for (int mm = 1; mm <= 12; mm++)
        for (int f = 0; f < 4; f++)
          for (int e = 0; e < 2; e++)
            for (int swap = 0; swap < 2; swap++) begin
              bit [31:0] early_date, late_date;
              early_date = dword(FIRST_YEAR, swap ? mm : sm, rand_range(1, 28));
              late_date = dword(
                  LAST_YEAR,
                  swap ? sm : mm,
                  month_days(
                      LAST_YEAR, swap ? sm : mm
                  ) - rand_range(
                      0, 3)
              );
              if (swap) begin
                sdn = dn_of(late_date);
                j = around(late_date, sdn);
                j.mat = early_date;
              end else begin
                sdn = dn_of(early_date);
                j = around(early_date, sdn);
                j.mat = late_date;
              end
              j.freq = f;
              j.eom  = e;
              send(j, PH_RANGE_END);
            end
  endtask

  // Resets in traffic, each followed by a job in the first cycle after it
  task automatic phase_reset(int count);
    job_t j;
    int   sdn;
    for (int i = 0; i < count; i++) begin
      sdn = rand_range(0, DN_LAST);
      j = around(date_of(sdn), sdn);
      j.reset_before = (i % 23 == 22);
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
    int unsigned seen_before;
    cycle   = 0;
    rst_n   = 1'b0;
    driving = 1'b0;
    drive_idle();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    driving = 1'b1;

    phase_sweep();
    phase_invalid();
    phase_window(20000);
    phase_matured(5000);
    phase_coupon();
    phase_on_coupon(20000);
    phase_start(20000);
    phase_range_end(4000);
    phase_random(40000);
    phase_garbage(10000);
    phase_reset(1000);

    while (job_q.size() != 0) @(negedge clk);
    repeat (LAT + 4) @(negedge clk);
    driving = 1'b0;

    $display("sptr_date: %0d jobs sent, %0d results seen", jobs_sent, jobs_seen);
    for (int p = 0; p <= PH_RESET; p++)
    $display("  phase %0s: %0d jobs", phase_name[p], phase_jobs[p]);
    $display("  valid settlement dates in the sweep: %0d", sweep_valid);
    for (int k = 0; k < K_COUNT; k++)
    $display("  %0s: %0d checks, %0d failures", kind_name[k], checks[k], fails[k]);
    for (int c = 0; c < COVER_COUNT; c++) begin
      $display("  cover %0s: %0d", cover_name[c], cover_hits[c]);
      if (cover_hits[c] == 0) end_fail($sformatf("cover point never hit: %0s", cover_name[c]));
    end
    if (sweep_valid != 146097)
      end_fail($sformatf("sweep covered %0d valid dates, not 146097", sweep_valid));
    $display("  resets in traffic: %0d, jobs lost in them: %0d", resets_done, jobs_dropped);
    if (resets_done == 0 || jobs_dropped == 0) end_fail("no reset in traffic was exercised");
    if (jobs_seen + jobs_dropped != jobs_sent)
      end_fail($sformatf(
               "%0d jobs sent, %0d results, %0d lost in reset", jobs_sent, jobs_seen, jobs_dropped
               ));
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

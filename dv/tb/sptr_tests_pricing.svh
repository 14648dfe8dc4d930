// PRICING TESTS

localparam longint unsigned PR_ALL = 64'hFFFF_FFFF_FFFF_FFFF;
localparam longint unsigned PR_FACE_MAX = 64'h00FF_FFFF_FFFF;
localparam int PR_ACC_REJ = 40;  // maximum notional zero, so a priced order shows its amounts
localparam int PR_ACC_PASS = 41;  // no limit
localparam int PR_ISSUER = 5;
// With this reference price and the widest collar every price is inside the collar
localparam int unsigned PR_REF = 32'h8000_0000;

// Instrument fields as committed, for the test's own intent
int unsigned pr_conv[int];
int unsigned pr_freq[int];
int unsigned pr_eom[int];
int unsigned pr_coupon[int];
int unsigned pr_mat[int];
int unsigned pr_dated[int];
int unsigned pr_first[int];

int unsigned pr_bus;
int pr_intent[32];
int pr_tally0[32];
int pr_orders;
int pr_accrued_shown;
int pr_long_shown;

function automatic int unsigned pr_date_of(int dn);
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
  return dw(y, m, d);
endfunction

function automatic int unsigned pr_add(int unsigned d, int n);
  return pr_date_of(sptr_m_day_number(d) + n);
endfunction

function automatic longint unsigned pr_rand_wide(int width);
  longint unsigned v;
  v = {$urandom, $urandom};
  case ($urandom % 4)
    0: return (64'd1 << width) - 1;
    1: return v & ((64'd1 << (1 + $urandom % width)) - 1);
    default: return v & ((64'd1 << width) - 1);
  endcase
endfunction

task automatic pr_setup();
  reg_wr(12'h018, dw(2026, 12, 21));
  pr_bus = dw(2026, 12, 21);
  commit_iss(PR_ISSUER, 1, PR_ALL);
  commit_acc(PR_ACC_REJ, 1, 0, PR_FACE_MAX, 0, PR_ALL, PR_ALL, 16'hFFFF, 16'hFFFF);
  commit_acc(PR_ACC_PASS, 1, 0, PR_FACE_MAX, PR_ALL, PR_ALL, PR_ALL, 16'hFFFF, 16'hFFFF);
  reg_wr(12'h008, 0);
  wait_quiet();
  for (int r = 0; r < 32; r++) begin
    pr_tally0[r] = tally[r];
    pr_intent[r] = 0;
  end
  pr_orders = 0;
  pr_accrued_shown = 0;
  pr_long_shown = 0;
endtask

task automatic pr_ins(int idx, int conv, int freq, int eom, int unsigned coupon, int unsigned mat,
                      int unsigned dated, int unsigned first);
  commit_ins(idx, 1, conv, freq, eom, PR_ISSUER, coupon, mat, dated, first, PR_REF, 65535);
  pr_conv[idx]   = conv;
  pr_freq[idx]   = freq;
  pr_eom[idx]    = eom;
  pr_coupon[idx] = coupon;
  pr_mat[idx]    = mat;
  pr_dated[idx]  = dated;
  pr_first[idx]  = first;
endtask

// The reason the order is meant to get, from the specification's check order
function automatic int pr_reason(
    int idx, longint unsigned qty, int unsigned price, int unsigned settle, int unsigned bus,
    bit pass, output longint unsigned principal, output longint unsigned accrued, output int n);
  int unsigned prev, next, start;
  int sdn, d;
  principal = 0;
  accrued = 0;
  n = 0;
  if (!sptr_m_date_ok(
          settle
      ) || !sptr_m_date_ok(
          bus
      ) || !sptr_m_date_ok(
          pr_mat[idx]
      ) || !sptr_m_date_ok(
          pr_dated[idx]
      ) || !sptr_m_date_ok(
          pr_first[idx]
      ) || qty == 0)
    return RSN_DATE_QTY;
  sdn = sptr_m_day_number(settle);
  if (sdn < sptr_m_day_number(pr_dated[idx])) return RSN_DATE_QTY;
  if (pr_conv[idx] > 4 || (pr_conv[idx] == 4 && sdn < sptr_m_day_number(pr_first[idx])))
    return RSN_UNSUPPORTED;
  sptr_m_coupon_dates(settle, pr_mat[idx], pr_freq[idx], pr_eom[idx], prev, next);
  start = (sdn < sptr_m_day_number(pr_first[idx])) ? pr_dated[idx] : prev;
  sptr_m_day_count(pr_conv[idx], pr_freq[idx], start, settle, prev, next, n, d);
  sptr_m_amounts(qty, price, pr_coupon[idx], n, d, principal, accrued);
  if (sdn < sptr_m_day_number(bus) || sdn > sptr_m_day_number(bus) + 30) return RSN_SETTLE_WINDOW;
  if (sptr_m_weekday(settle) >= 5) return RSN_SETTLE_WEEKEND;
  if (sdn >= sptr_m_day_number(pr_mat[idx])) return RSN_SETTLE_MATURITY;
  if (!pass && principal + accrued > 0) return RSN_MAX_NOTIONAL;
  return RSN_PASS;
endfunction

task automatic pr_set_bus(int unsigned bus);
  if (bus == pr_bus) return;
  wait_quiet();
  reg_wr(12'h018, bus);
  pr_bus = bus;
endtask

// Send one order; the amounts are checked against the model in the record or the pass
task automatic pr_order(int idx, longint unsigned qty, int unsigned price, int unsigned settle,
                        int unsigned bus, bit pass);
  longint unsigned principal, accrued;
  int reason, n;
  pr_set_bus(bus);
  reason = pr_reason(idx, qty, price, settle, bus, pass, principal, accrued, n);
  pr_intent[reason]++;
  pr_orders++;
  if (reason >= RSN_SETTLE_WINDOW && reason != RSN_PASS && accrued > 0) pr_accrued_shown++;
  if (reason >= RSN_SETTLE_WINDOW && reason != RSN_PASS && n > 2047 && accrued > 0) pr_long_shown++;
  send(order(pass ? PR_ACC_PASS : PR_ACC_REJ, idx, $urandom % 2, price, qty, settle));
endtask

// A weekday settlement with a business date that makes it valid
task automatic pr_priced(int idx, longint unsigned qty, int unsigned price, int unsigned settle,
                         bit pass);
  int unsigned bus;
  bus = pr_add(settle, -($urandom % 4));
  if (!sptr_m_date_ok(bus)) bus = settle;
  pr_order(idx, qty, price, settle, bus, pass);
endtask

// Every order got the reason it was meant to get, and amounts were shown
task automatic pr_finish(string what, int need_accrued, int need_long = 0);
  wait_quiet();
  for (int r = 0; r < 32; r++)
    if (tally[r] - pr_tally0[r] != pr_intent[r]) begin
      $error("%s: %0d records with reason %0d, the test meant %0d", what, tally[r] - pr_tally0[r],
             r, pr_intent[r]);
      n_err++;
    end
  $display("%s: %0d orders, %0d rejects showing accrued interest, %0d of them over 2,047 days",
           what, pr_orders, pr_accrued_shown, pr_long_shown);
  for (int r = 0; r < 32; r++) if (pr_intent[r] > 0) $display("  reason %0d: %0d", r, pr_intent[r]);
  if (pr_accrued_shown < need_accrued) begin
    $error("%s: only %0d rejects showed accrued interest, %0d needed", what, pr_accrued_shown,
           need_accrued);
    n_err++;
  end
  if (pr_long_shown < need_long) begin
    $error("%s: only %0d rejects showed a span over 2,047 days, %0d needed", what, pr_long_shown,
           need_long);
    n_err++;
  end
  check_exposure();
  check_counters();
endtask

// Every convention, frequency and end-of-month flag, wide amounts, back to back
task automatic t_pricing_conv();
  int idx, y, m, d;
  int unsigned mat, dated, first, s, prev, next;
  pr_setup();
  for (int conv = 0; conv < 5; conv++)
    for (int freq = 0; freq < 4; freq++)
      for (int eom = 0; eom < 2; eom++) begin
        idx = 100 + conv * 8 + freq * 2 + eom;
        y   = 2027 + $urandom % 30;
        m   = 1 + $urandom % 12;
        d   = ($urandom % 3 == 0) ? month_days(y, m) : 1 + $urandom % month_days(y, m);
        mat = dw(y, m, d);
        sptr_m_coupon_dates(dw(2026, 1, 1), mat, freq, eom, prev, next);
        dated = pr_add(prev, -(30 + $urandom % 300));
        first = prev;
        pr_ins(idx, conv, freq, eom, (conv == 0) ? 32'hFFFF_FFFF : 32'(pr_rand_wide(32)), mat,
               dated, first);
      end
  wait_quiet();
  for (int rep = 0; rep < 8; rep++)
    for (int conv = 0; conv < 5; conv++)
      for (int freq = 0; freq < 4; freq++)
        for (int eom = 0; eom < 2; eom++) begin
          idx = 100 + conv * 8 + freq * 2 + eom;
          s   = settle_day($urandom % 20);
          if (rep < 6) pr_order(idx, pr_rand_wide(40), pr_rand_wide(32), s, pr_bus, 0);
          else
            pr_order(idx, 1 + $urandom % 5_000_000, 90_000_000 + $urandom % 20_000_000, s, pr_bus,
                     1);
        end
  pr_finish("pricing_conv", 200);
endtask

// 29 February 2000 is a date, 29 February 2100 is not
task automatic t_pricing_feb29();
  int unsigned s;
  pr_setup();
  for (int conv = 0; conv < 5; conv++) begin
    // coupons on 29 February 2000 and 31 August
    pr_ins(100 + conv, conv, 1, 1, 6_125_000, dw(2010, 8, 31), dw(1999, 2, 28), dw(1999, 8, 31));
    // quarterly on the 15th, a period across 29 February
    pr_ins(110 + conv, conv, 2, 0, 4_750_000, dw(2010, 5, 15), dw(1998, 5, 15), dw(1998, 8, 15));
    // annual with maturity on 29 February 2000 and a leap first coupon
    pr_ins(120 + conv, conv, 0, 0, 7_000_000, dw(2000, 2, 29), dw(1996, 2, 29), dw(1997, 2, 28));
    // February month ends in 2100, a common year
    pr_ins(130 + conv, conv, 1, 1, 5_500_000, dw(2105, 8, 31), dw(2090, 2, 28), dw(2090, 8, 31));
  end
  wait_quiet();
  for (int conv = 0; conv < 5; conv++) begin
    for (int k = -2; k <= 2; k++) begin
      s = pr_add(dw(2000, 2, 29), k);
      pr_priced(100 + conv, 1_000_000 + $urandom % 1_000_000_000, 99_000_000, s, 0);
      pr_priced(110 + conv, 1_000_000 + $urandom % 1_000_000_000, 101_000_000, s, 0);
      pr_priced(120 + conv, 1_000_000 + $urandom % 1_000_000_000, 100_000_000, s, 0);
    end
    pr_priced(100 + conv, 2_000_000, 99_000_000, dw(2000, 2, 29), 1);
    pr_priced(110 + conv, 2_000_000, 99_000_000, dw(2000, 2, 29), 1);

    // 2100: the settlement, the business date and a table date invalid
    pr_order(130 + conv, 5_000_000, 100_000_000, dw(2100, 2, 29), dw(2100, 2, 26), 0);
    pr_order(130 + conv, 5_000_000, 100_000_000, dw(2100, 3, 1), dw(2100, 2, 29), 0);
    pr_priced(130 + conv, 5_000_000, 100_000_000, dw(2100, 2, 26), 0);
    pr_priced(130 + conv, 5_000_000, 100_000_000, dw(2100, 3, 1), 0);
    pr_priced(130 + conv, 5_000_000, 100_000_000, dw(2100, 3, 1), 1);
  end
  wait_quiet();
  pr_ins(140, 0, 1, 0, 5_000_000, dw(2100, 2, 29), dw(2090, 1, 15), dw(2090, 8, 29));
  pr_ins(141, 0, 1, 0, 5_000_000, dw(2110, 2, 28), dw(2100, 2, 29), dw(2100, 8, 28));
  pr_ins(142, 0, 1, 0, 5_000_000, dw(2110, 2, 28), dw(2090, 2, 28), dw(1900, 2, 29));
  wait_quiet();
  for (int i = 140; i <= 142; i++)
    pr_order(i, 5_000_000, 100_000_000, dw(2100, 3, 1), dw(2100, 3, 1), 0);
  pr_finish("pricing_feb29", 40);
endtask

// Settlement on a coupon date, and the days either side of it
task automatic t_pricing_on_coupon();
  int idx;
  int unsigned mat, prev, next, c;
  pr_setup();
  for (int conv = 0; conv < 5; conv++)
    for (int freq = 0; freq < 4; freq++) begin
      idx = 100 + conv * 4 + freq;
      mat = dw(2031 + $urandom % 10, 1 + $urandom % 12, 1 + $urandom % 28);
      if (freq == 3 && conv == 0) mat = dw(2035, 3, 31);
      pr_ins(idx, conv, freq, $urandom % 2, 1_000_000 + $urandom % 9_000_000, mat, dw(2010, 1, 15),
             dw(2010, 7, 15));
    end
  wait_quiet();
  for (int conv = 0; conv < 5; conv++)
    for (int freq = 0; freq < 4; freq++) begin
      idx = 100 + conv * 4 + freq;
      for (int rep = 0; rep < 4; rep++) begin
        sptr_m_coupon_dates(pr_add(dw(2027, 1, 1), $urandom % 700), pr_mat[idx], freq, pr_eom[idx],
                            prev, next);
        c = prev;
        pr_priced(idx, 10_000 + $urandom % 100_000_000, 95_000_000 + $urandom % 10_000_000, c,
                  rep == 3);
        pr_priced(idx, 10_000 + $urandom % 100_000_000, 95_000_000 + $urandom % 10_000_000, pr_add(
                  c, 1), 0);
        pr_priced(idx, 10_000 + $urandom % 100_000_000, 95_000_000 + $urandom % 10_000_000, pr_add(
                  c, -1), 0);
        pr_priced(idx, 10_000 + $urandom % 100_000_000, 95_000_000 + $urandom % 10_000_000, next,
                  0);
      end
    end
  pr_finish("pricing_on_coupon", 100);
endtask

// End-of-month bonds against clamped ones, settled around every month end
task automatic t_pricing_eom();
  int idx, k;
  int unsigned mats[] = '{
      dw(2031, 2, 28),
      dw(2032, 2, 29),
      dw(2031, 4, 30),
      dw(2031, 8, 31),
      dw(2031, 9, 30),
      dw(2031, 6, 30),
      dw(2031, 12, 31),
      dw(2031, 5, 29)
  };
  int unsigned s;
  pr_setup();
  k = 0;
  foreach (mats[mi])
    for (int eom = 0; eom < 2; eom++)
      for (int freq = 0; freq < 4; freq++) begin
        idx = 100 + k;
        pr_ins(idx, k % 5, freq, eom, 3_000_000 + 125_000 * k, mats[mi], dw(2020, 1, 31), dw(
               2020, 2, 29));
        k++;
      end
  wait_quiet();
  for (int y = 2027; y <= 2028; y++)
    for (int m = 1; m <= 12; m++) begin
      int unsigned ends[4];
      ends[0] = dw(y, m, month_days(y, m));
      ends[1] = pr_add(ends[0], 1);
      ends[2] = pr_add(ends[0], -1);
      ends[3] = dw(y, m, 30 > month_days(y, m) ? month_days(y, m) : 30);
      for (int e = 0; e < 4; e++) begin
        s = ends[e];
        for (int i = 0; i < 6; i++) begin
          idx = 100 + $urandom % k;
          pr_priced(idx, 1000 + $urandom % 1_000_000_000, 100_000_000, s, i == 5);
        end
      end
    end
  pr_finish("pricing_eom", 300);
endtask

// Settlement before the first coupon date under every convention
task automatic t_pricing_before_first();
  int unsigned s;
  pr_setup();
  for (int conv = 0; conv < 5; conv++) begin
    // long first period: dated 2026-06-15, first coupon a year later
    pr_ins(100 + conv, conv, 1, 0, 4_500_000, dw(2036, 6, 15), dw(2026, 6, 15), dw(2027, 6, 15));
    // short first period
    pr_ins(110 + conv, conv, 1, 0, 5_250_000, dw(2036, 6, 15), dw(2026, 11, 2), dw(2026, 12, 15));
    // end-of-month bond dated on the 31st
    pr_ins(120 + conv, conv, 3, 1, 6_000_000, dw(2031, 1, 31), dw(2026, 10, 31), dw(2027, 1, 31));
  end
  wait_quiet();
  for (int conv = 0; conv < 5; conv++) begin
    for (int i = 0; i < 8; i++) begin
      s = settle_day($urandom % 20);
      pr_order(100 + conv, 1000 + $urandom % 2_000_000_000, 99_000_000 + $urandom % 2_000_000, s,
               pr_bus, i == 7);
      pr_order(110 + conv, 1000 + $urandom % 2_000_000_000, 99_000_000 + $urandom % 2_000_000, s,
               pr_bus, i == 7);
      pr_order(120 + conv, 1000 + $urandom % 2_000_000_000, 99_000_000 + $urandom % 2_000_000, s,
               pr_bus, 0);
    end
    // on the dated date, the day before it, on the first coupon date and the day before it
    pr_order(110 + conv, 1_000_000, 100_000_000, dw(2026, 11, 2), dw(2026, 11, 2), 0);
    pr_order(110 + conv, 1_000_000, 100_000_000, dw(2026, 11, 1), dw(2026, 10, 30), 0);
    pr_order(110 + conv, 1_000_000, 100_000_000, dw(2026, 12, 15), dw(2026, 12, 14), 0);
    pr_order(110 + conv, 1_000_000, 100_000_000, dw(2026, 12, 14), dw(2026, 12, 14), 0);
    pr_order(100 + conv, 1_000_000, 100_000_000, dw(2026, 6, 15), dw(2026, 6, 15), 0);
    pr_order(100 + conv, 1_000_000, 100_000_000, dw(2027, 6, 15), dw(2027, 6, 14), 0);
    pr_order(100 + conv, 1_000_000, 100_000_000, dw(2027, 6, 14), dw(2027, 6, 14), 0);
    pr_order(120 + conv, 1_000_000, 100_000_000, dw(2026, 11, 2), dw(2026, 11, 2), 0);
  end
  pr_finish("pricing_before_first", 80);
endtask

// A first period far above 2,047 days, priced exactly
task automatic t_pricing_long_first();
  int unsigned s;
  longint unsigned principal, accrued;
  int n, reason;
  pr_setup();
  for (int conv = 0; conv < 5; conv++)
    for (int freq = 0; freq < 4; freq++)
      pr_ins(100 + conv * 4 + freq, conv, freq, 0, 5_000_000, dw(2030, 1, 15), dw(2020, 1, 15), dw(
             2030, 1, 15));
  for (int conv = 0; conv < 4; conv++)
    pr_ins(130 + conv, conv, 1, 1, 32'hFFFF_FFFF, dw(2299, 12, 31), dw(1900, 1, 1), dw(2299, 12, 31
           ));
  wait_quiet();

  // 30/360 from 2020-01-15 to 2026-01-15 is exactly 2,160 days
  reason = pr_reason(100, 1_000_000, 100_000_000, dw(2026, 1, 15), dw(2026, 1, 15), 0, principal,
                     accrued, n);
  if (n != 2160 || reason != RSN_MAX_NOTIONAL || accrued != 64'd30_000_000) begin
    $error("long first period: model N %0d, reason %0d, accrued %0d; 2160, %0d and 30000000 meant",
           n, reason, RSN_MAX_NOTIONAL, accrued);
    n_err++;
  end
  for (int conv = 0; conv < 5; conv++)
    for (int freq = 0; freq < 4; freq++) begin
      pr_order(100 + conv * 4 + freq, 1_000_000, 100_000_000, dw(2026, 1, 15), dw(2026, 1, 15), 0);
      pr_order(100 + conv * 4 + freq, pr_rand_wide(40), pr_rand_wide(32), dw(2026, 1, 15), dw(
               2026, 1, 15), 0);
      pr_order(100 + conv * 4 + freq, 3_000_000, 101_000_000, dw(2026, 1, 15), dw(2026, 1, 15), 1);
    end
  for (int i = 0; i < 20; i++) begin
    s = pr_add(dw(2026, 1, 15), $urandom % 25);
    pr_order(100 + $urandom % 20, pr_rand_wide(40), pr_rand_wide(32), s, dw(2026, 1, 15),
             $urandom % 4 == 0);
  end

  // Spans of the whole range, largest amounts
  for (int conv = 0; conv < 4; conv++) begin
    pr_order(130 + conv, PR_FACE_MAX, 32'hFFFF_FFFF, dw(2299, 12, 30), dw(2299, 12, 30), 0);
    pr_order(130 + conv, PR_FACE_MAX, 32'hFFFF_FFFF, dw(2299, 12, 1), dw(2299, 11, 30), 0);
    pr_order(130 + conv, pr_rand_wide(40), pr_rand_wide(32), dw(2299, 12, 15), dw(2299, 12, 1), 0);
  end
  pr_finish("pricing_long_first", 40, 40);
endtask

// 30/360 bond basis against 30E/360 on the same dates
task automatic t_pricing_30e();
  int unsigned s, prev, next;
  int differ, n0, n1, d0, d1;
  int unsigned mats[] = '{
      dw(2031, 8, 31),
      dw(2031, 8, 30),
      dw(2031, 8, 29),
      dw(2031, 2, 28),
      dw(2032, 2, 29),
      dw(2031, 3, 31),
      dw(2031, 5, 31),
      dw(2031, 10, 31)
  };
  pr_setup();
  foreach (mats[mi])
    for (int eom = 0; eom < 2; eom++)
      for (int conv = 0; conv < 2; conv++) begin
        pr_ins(100 + mi * 4 + eom * 2 + conv, conv, (mi % 2 == 0) ? 1 : 3, eom, 7_375_000, mats[mi],
               dw(2020, 1, 31), dw(2020, 2, 29));
      end
  wait_quiet();
  differ = 0;
  for (int y = 2027; y <= 2028; y++)
    for (int m = 1; m <= 12; m++)
      for (int day = 28; day <= 31; day++) begin
        if (day > month_days(y, m)) continue;
        s = dw(y, m, day);
        foreach (mats[mi])
        for (int eom = 0; eom < 2; eom++) begin
          longint unsigned qty;
          qty = 1000 + $urandom % 4_000_000_000;
          for (int conv = 0; conv < 2; conv++)
          pr_priced(100 + mi * 4 + eom * 2 + conv, qty, 100_000_000, s, ($urandom % 16) == 0);
          sptr_m_coupon_dates(s, mats[mi], (mi % 2 == 0) ? 1 : 3, eom, prev, next);
          sptr_m_day_count(0, 1, prev, s, prev, next, n0, d0);
          sptr_m_day_count(1, 1, prev, s, prev, next, n1, d1);
          if (n0 != n1) differ++;
        end
      end
  $display("pricing_30e: %0d order pairs on which the two conventions differ", differ);
  if (differ < 20) begin
    $error("pricing_30e: only %0d order pairs where 30/360 and 30E/360 differ", differ);
    n_err++;
  end
  pr_finish("pricing_30e", 500);
endtask

// Random instruments and settlements over the whole date range, wide amounts
task automatic t_pricing_random();
  int unsigned mat, dated, first, s, bus;
  int mdn, ddn, bdn;
  pr_setup();
  for (int i = 0; i < 60; i++) begin
    mdn = 2000 + $urandom % 144000;
    mat = pr_date_of(mdn);
    if ($urandom % 3 == 0)
      mat = dw(mat >> 16, (mat >> 8) & 8'hFF, month_days(mat >> 16, (mat >> 8) & 8'hFF));
    ddn = sptr_m_day_number(mat) - 1 - $urandom % 15000;
    if (ddn < 0) ddn = 0;
    dated = pr_date_of(ddn);
    first = pr_add(dated, $urandom % 3000);
    pr_ins(100 + i, $urandom % 5, $urandom % 4, $urandom % 2, 32'(pr_rand_wide(32)), mat, dated,
           first);
  end
  wait_quiet();
  // A business date inside one instrument's life per group, so most orders are priced
  for (int group = 0; group < 40; group++) begin
    int idx, life;
    idx = 100 + $urandom % 60;
    ddn = sptr_m_day_number(pr_dated[idx]);
    life = sptr_m_day_number(pr_mat[idx]) - ddn;
    bdn = ddn + ((group % 4 == 0) ? $urandom % (life + 1) :
                 ($urandom % 2) ? 2048 + $urandom % 1000 : $urandom % 400);
    if (bdn > 146096) bdn = 146096;
    bus = pr_date_of(bdn);
    for (int i = 0; i < 25; i++) begin
      s = pr_date_of(bdn + $urandom % 31);
      pr_order((i % 5 == 4) ? 100 + $urandom % 60 : idx, pr_rand_wide(40), pr_rand_wide(32), s, bus,
               $urandom % 8 == 0);
    end
  end
  pr_finish("pricing_random", 100);
endtask

task automatic run_pricing(input string name, output bit found);
  found = 1;
  case (name)
    "pricing_conv": t_pricing_conv();
    "pricing_feb29": t_pricing_feb29();
    "pricing_on_coupon": t_pricing_on_coupon();
    "pricing_eom": t_pricing_eom();
    "pricing_before_first": t_pricing_before_first();
    "pricing_long_first": t_pricing_long_first();
    "pricing_30e": t_pricing_30e();
    "pricing_random": t_pricing_random();
    default: found = 0;
  endcase
endtask

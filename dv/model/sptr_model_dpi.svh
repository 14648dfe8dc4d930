// DPI-C imports of the reference model
import "DPI-C" function int sptr_m_date_ok(input int unsigned date);
import "DPI-C" function int sptr_m_day_number(input int unsigned date);
import "DPI-C" function int sptr_m_weekday(input int unsigned date);
import "DPI-C" function void sptr_m_coupon_dates(input int unsigned settle, input int unsigned maturity,
                                                 input int freq_code, input int eom,
                                                 output int unsigned prev, output int unsigned next);
import "DPI-C" function void sptr_m_day_count(input int conv, input int freq_code,
                                              input int unsigned start, input int unsigned settle,
                                              input int unsigned prev, input int unsigned next,
                                              output int n, output int d);
import "DPI-C" function void sptr_m_amounts(input longint unsigned qty, input int unsigned price,
                                            input int unsigned coupon, input int n, input int d,
                                            output longint unsigned principal,
                                            output longint unsigned accrued);
import "DPI-C" function int unsigned sptr_m_crc32_order(input longint unsigned b0, input longint unsigned b1,
                                                        input longint unsigned b2, input longint unsigned b3,
                                                        input longint unsigned b4, input longint unsigned b5,
                                                        input longint unsigned b6, input longint unsigned b7);
import "DPI-C" function void sptr_m_reset(input int instr_aw, input int acct_aw, input int issuer_aw);
import "DPI-C" function void sptr_m_set_kill(input int on);
import "DPI-C" function void sptr_m_set_busdate(input int unsigned date);
import "DPI-C" function void sptr_m_set_seq_last(input int unsigned seq);
import "DPI-C" function int unsigned sptr_m_get_seq_last();
import "DPI-C" function void sptr_m_stage_word(input int table_id, input int word, input int unsigned value);
import "DPI-C" function void sptr_m_commit(input int table_id, input int index, input int bad_parity);
import "DPI-C" function void sptr_m_readback(input int table_id, input int index, input int word,
                                             output int unsigned value, output int perr);
import "DPI-C" function void sptr_m_xacc(input int op, input int target, input int index,
                                         input longint unsigned a, input longint unsigned b,
                                         input int bad_parity, output longint unsigned ra,
                                         output longint unsigned rb, output int perr);
import "DPI-C" function void sptr_m_inject_bucket();
import "DPI-C" function void sptr_m_inject_bucket_withdraw();
import "DPI-C" function void sptr_m_bucket(input int acct, output int level,
                                           output longint unsigned last_tick, output int perr);
import "DPI-C" function void sptr_m_msg_beat(input longint unsigned data, input int keep, input int last);
import "DPI-C" function void sptr_m_msg_end(input longint unsigned tick, output int is_pass,
                                            output longint unsigned r0, output longint unsigned r1,
                                            output longint unsigned r2, output longint unsigned r3);
import "DPI-C" function int sptr_m_msg_count();
import "DPI-C" function longint unsigned sptr_m_acct_open(input int acct, input int sell);
import "DPI-C" function longint unsigned sptr_m_issuer_open(input int issuer);
import "DPI-C" function void sptr_m_reset_x(input int instr_aw, input int acct_aw, input int issuer_aw,
                                           input int handle_aw);
import "DPI-C" function int sptr_m_last_handle();
import "DPI-C" function longint unsigned sptr_m_pass_beat(input int index);
import "DPI-C" function int sptr_m_order_flip(input int ingress);
import "DPI-C" function int unsigned sptr_m_order_window(input int reports);
import "DPI-C" function int sptr_m_order_window_take(input int ingress, input int reason);
import "DPI-C" function int unsigned sptr_m_release_passes();
import "DPI-C" function int unsigned sptr_m_limit_compares();
import "DPI-C" function void sptr_m_rpt_beat(input longint unsigned data, input int keep, input int last);
import "DPI-C" function int sptr_m_rpt_classify();
import "DPI-C" function int sptr_m_rpt_apply();
import "DPI-C" function int sptr_m_rpt_pending();
import "DPI-C" function void sptr_m_inject_free();
import "DPI-C" function void sptr_m_rsv(input int handle, output longint unsigned value, output int perr);
import "DPI-C" function void sptr_m_fnet(input int acct, output longint unsigned value, output int perr);
import "DPI-C" function int sptr_m_free_count();
import "DPI-C" function int sptr_m_free_handle(input int position);
import "DPI-C" function int sptr_m_free_bad(input int position);
import "DPI-C" function int sptr_m_lost();
import "DPI-C" function int sptr_m_lost_position();
import "DPI-C" function int sptr_m_free_overflow();
import "DPI-C" function int unsigned sptr_m_xcount(input int outcome);

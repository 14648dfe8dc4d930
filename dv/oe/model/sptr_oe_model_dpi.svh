// DPI-C imports of the order-entry reference model and venue

// SET-UP
import "DPI-C" function void sptr_oe_reset(input int sess_aw, input int sbuf_aw, input int desc_aw,
                                           input int seed);
import "DPI-C" function void sptr_oe_reg_write(input int address, input int unsigned data,
                                               input longint unsigned cycle);
import "DPI-C" function void sptr_oe_set_window(input int which, input int cycles);
import "DPI-C" function void sptr_oe_set_rx_buffer(input int rbuf_aw);
import "DPI-C" function void sptr_oe_set_host_fifo(input int host_aw);

// VENUE
import "DPI-C" function void sptr_oe_v_config(input int session, input longint unsigned mac,
                                              input int unsigned ip, input int port,
                                              input int unsigned iss, input int mss,
                                              input int window);
import "DPI-C" function void sptr_oe_v_set_rcv_window(input int session, input int window,
                                                      input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_set_ack_delay(input int session, input int cycles);
import "DPI-C" function void sptr_oe_v_set_rto(input int session, input int cycles,
                                               input int max_cycles);
import "DPI-C" function void sptr_oe_v_set_shrink(input int session, input int on);
import "DPI-C" function void sptr_oe_v_set_segment_min(input int session, input int bytes);
import "DPI-C" function void sptr_oe_v_rx_error_next(input int session);
import "DPI-C" function void sptr_oe_v_set_segment_max(input int session, input int bytes);
import "DPI-C" function void sptr_oe_v_set_close_on_fin(input int session, input int on);
import "DPI-C" function void sptr_oe_v_send(input int session, input int bytes,
                                            input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_close(input int session, input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_abort(input int session, input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_set_impair(input int session, input int to_engine,
                                                  input int kind, input int percent);
import "DPI-C" function void sptr_oe_v_drop_next(input int session, input int to_engine,
                                                input int count);
import "DPI-C" function void sptr_oe_v_keep_next(input int session, input int count);
import "DPI-C" function void sptr_oe_v_release(input int session, input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_set_silent(input int session, input int on);
import "DPI-C" function void sptr_oe_v_set_probe_answer(input int session, input int on);
import "DPI-C" function void sptr_oe_v_send_rst(input int session, input int offset,
                                               input int with_ack, input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_set_refuse(input int session, input int mode);
import "DPI-C" function void sptr_oe_v_send_syn(input int session, input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_send_answer(input int session, input int rst,
                                                  input int unsigned ack,
                                                  input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_send_stray(input int session, input int kind,
                                                 input int offset, input longint unsigned cycle);
import "DPI-C" function void sptr_oe_v_host_frame(input int kind, input int length,
                                                 input longint unsigned cycle);
import "DPI-C" function int sptr_oe_v_state(input int session);
import "DPI-C" function int sptr_oe_v_rx_length(input int session);
import "DPI-C" function int sptr_oe_v_rx_byte(input int session, input int offset);
import "DPI-C" function int sptr_oe_v_tx_length(input int session);
import "DPI-C" function int sptr_oe_v_tx_acked(input int session);
import "DPI-C" function int unsigned sptr_oe_v_count(input int session, input int kind);

// MAC
import "DPI-C" function int sptr_oe_mac_tx_beat(input longint unsigned data, input int keep,
                                                input int last, input int bad_fcs,
                                                input longint unsigned offered,
                                                input longint unsigned cycle);
import "DPI-C" function int sptr_oe_mac_other_length();
import "DPI-C" function longint unsigned sptr_oe_mac_other_beat(input int index);
import "DPI-C" function int sptr_oe_mac_rx_poll(input longint unsigned cycle);
import "DPI-C" function longint unsigned sptr_oe_mac_rx_beat(input int index,
                                                             input longint unsigned cycle,
                                                             output int keep, output int last,
                                                             output int error);

// ENGINE PORTS
import "DPI-C" function void sptr_oe_app_beat(input longint unsigned data, input int keep,
                                              input int last, input int unsigned tuser,
                                              input longint unsigned cycle);
import "DPI-C" function void sptr_oe_vrd(input int unsigned data, input longint unsigned cycle);
import "DPI-C" function int sptr_oe_sts(input longint unsigned record, input longint unsigned cycle,
                                        output longint unsigned expected);
import "DPI-C" function void sptr_oe_rx_beat(input longint unsigned data, input int keep,
                                             input int last, input int dest, input int user,
                                             input longint unsigned cycle);
import "DPI-C" function void sptr_oe_host_tx_beat(input longint unsigned data, input int keep,
                                                  input int last, input longint unsigned cycle);
import "DPI-C" function void sptr_oe_host_rx_beat(input longint unsigned data, input int keep,
                                                  input int last, input int user,
                                                  input longint unsigned cycle);
import "DPI-C" function void sptr_oe_parity(input int ram, input int session, input int which,
                                           input longint unsigned cycle);
import "DPI-C" function int sptr_oe_reg_read(input int address, input int unsigned data,
                                             input longint unsigned cycle,
                                             output int unsigned expected);
import "DPI-C" function int sptr_oe_event(input int unsigned word, input longint unsigned cycle,
                                          output int unsigned expected);

// RESULTS
import "DPI-C" function int sptr_oe_m_state(input int session);
import "DPI-C" function int unsigned sptr_oe_m_snd_nxt(input int session);
import "DPI-C" function int unsigned sptr_oe_m_snd_una(input int session);
import "DPI-C" function int unsigned sptr_oe_m_rcv_nxt(input int session);
import "DPI-C" function int sptr_oe_m_messages();
import "DPI-C" function int sptr_oe_m_pending();
import "DPI-C" function int unsigned sptr_oe_m_count(input int outcome);
import "DPI-C" function int sptr_oe_m_owed();
import "DPI-C" function int unsigned sptr_oe_m_session_count(input int session, input int outcome);
import "DPI-C" function int unsigned sptr_oe_m_retransmits(input int session);
import "DPI-C" function void sptr_oe_m_drops(input int cause, output int unsigned least,
                                             output int unsigned most);
import "DPI-C" function void sptr_oe_m_counter(input int address, output int unsigned least,
                                               output int unsigned most);
import "DPI-C" function int sptr_oe_m_events_left();
import "DPI-C" function void sptr_oe_m_rto(input int session, output int least, output int most);
import "DPI-C" function int sptr_oe_errors();
import "DPI-C" function string sptr_oe_error(input int index);
import "DPI-C" function void sptr_oe_set_verbose(input int on);
import "DPI-C" function int sptr_oe_final(input longint unsigned cycle);

+incdir+rtl/include
rtl/sptr_rst_sync.v
rtl/sptr_ram_sp.v
rtl/sptr_ram_2p.v
rtl/sptr_rx_crc.v
rtl/sptr_rx.v
rtl/sptr_tx.v
rtl/sptr_tbl_bank.v
rtl/sptr_tbl.v
rtl/sptr_csr_cmd.v
rtl/sptr_csr_x.v
rtl/sptr_csr.v
rtl/sptr_date_daynum.v
rtl/sptr_date.v
rtl/sptr_delay.v
rtl/sptr_accr_mul.v
rtl/sptr_accr_cpa.v
rtl/sptr_accr_fix.v
rtl/sptr_accr_recip_rom.v
rtl/sptr_accr.v
rtl/sptr_expo_wbuf.v
rtl/sptr_expo_sel.v
rtl/sptr_expo_rsv.v
rtl/sptr_expo_report.v
rtl/sptr_expo.v
rtl/sptr_chk.v
rtl/sptr_core.v
rtl/sptr_gate.v

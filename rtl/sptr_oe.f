+incdir+rtl/include
rtl/sptr_rst_sync.v
rtl/sptr_ram_sp.v
rtl/sptr_ram_2p.v
rtl/sptr_oe_csr_cnt.v
rtl/sptr_oe_csr.v
rtl/sptr_oe_txin.v
rtl/sptr_oe_sbuf.v
rtl/sptr_oe_txsched_room.v
rtl/sptr_oe_txsched.v
rtl/sptr_oe_txfrm_hdr.v
rtl/sptr_oe_txfrm_pay.v
rtl/sptr_oe_txfrm_res.v
rtl/sptr_oe_txfrm_beat.v
rtl/sptr_oe_txfrm.v
rtl/sptr_oe_rx_opt.v
rtl/sptr_oe_rx.v
rtl/sptr_oe_rbuf.v
rtl/sptr_oe_rxdel.v
rtl/sptr_oe_hostrx.v
rtl/sptr_oe_hosttx.v
rtl/sptr_oe_ctl_tmr.v
rtl/sptr_oe_ctl_ack.v
rtl/sptr_oe_ctl_rule.v
rtl/sptr_oe_ctl_arb.v
rtl/sptr_oe_ctl_rcl.v
rtl/sptr_oe_rtx.v
rtl/sptr_oe_ctl.v
rtl/sptr_oe.v

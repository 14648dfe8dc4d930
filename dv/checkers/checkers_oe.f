dv/checkers/sptr_oe_csr_checker.sv
dv/checkers/sptr_oe_csr_cnt_checker.sv
dv/checkers/sptr_oe_csr_bind.sv
dv/checkers/sptr_oe_sbuf_checker.sv
dv/checkers/sptr_oe_sbuf_bind.sv
dv/checkers/sptr_oe_txin_checker.sv
dv/checkers/sptr_oe_txin_bind.sv
dv/checkers/sptr_oe_txsched_checker.sv
dv/checkers/sptr_oe_txsched_bind.sv
dv/checkers/sptr_oe_rx_checker.sv
dv/checkers/sptr_oe_rx_bind.sv
dv/checkers/sptr_oe_rbuf_checker.sv
dv/checkers/sptr_oe_rbuf_bind.sv
dv/checkers/sptr_oe_rxdel_checker.sv
dv/checkers/sptr_oe_rxdel_bind.sv
dv/checkers/sptr_oe_ctl_checker.sv
dv/checkers/sptr_oe_ctl_arb_checker.sv
dv/checkers/sptr_oe_ctl_rcl_checker.sv
dv/checkers/sptr_oe_ctl_bind.sv
dv/checkers/sptr_oe_txfrm_checker.sv
dv/checkers/sptr_oe_txfrm_pay_checker.sv
dv/checkers/sptr_oe_txfrm_res_checker.sv
dv/checkers/sptr_oe_txfrm_bind.sv
dv/checkers/sptr_oe_ctl_tmr_checker.sv
dv/checkers/sptr_oe_rtx_checker.sv
dv/checkers/sptr_oe_rtx_bind.sv
dv/checkers/sptr_oe_hostrx_checker.sv
dv/checkers/sptr_oe_hostrx_bind.sv
dv/checkers/sptr_oe_hosttx_checker.sv
dv/checkers/sptr_oe_hosttx_bind.sv

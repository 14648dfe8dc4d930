dv/checkers/sptr_rx_checker.sv
dv/checkers/sptr_tx_checker.sv
dv/checkers/sptr_tbl_checker.sv
dv/checkers/sptr_csr_checker.sv
dv/checkers/sptr_date_checker.sv
dv/checkers/sptr_accr_checker.sv
dv/checkers/sptr_expo_checker.sv
dv/checkers/sptr_chk_checker.sv
dv/checkers/sptr_rx_bind.sv
dv/checkers/sptr_tx_bind.sv
dv/checkers/sptr_tbl_bind.sv
dv/checkers/sptr_csr_bind.sv
dv/checkers/sptr_date_bind.sv
dv/checkers/sptr_accr_bind.sv
dv/checkers/sptr_expo_bind.sv
dv/checkers/sptr_chk_bind.sv

dv/checkers/sptr_oe_csr_checker.sv
dv/checkers/sptr_oe_csr_cnt_checker.sv
dv/checkers/sptr_oe_csr_bind.sv

-f dv/checkers/checkers.f
dv/checkers/sptr_xrx_checker.sv
dv/checkers/sptr_oot_checker.sv
dv/checkers/sptr_scheduler_checker.sv
dv/checkers/sptr_xrx_bind.sv
dv/checkers/sptr_oot_bind.sv
dv/checkers/sptr_scheduler_bind.sv

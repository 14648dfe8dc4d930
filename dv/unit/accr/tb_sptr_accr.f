+incdir+rtl/include
+incdir+dv/model
rtl/sptr_accr_recip_rom.v
rtl/sptr_accr_mul.v
rtl/sptr_accr_cpa.v
rtl/sptr_accr_fix.v
rtl/sptr_delay.v
rtl/sptr_accr.v
dv/checkers/sptr_accr_checker.sv
dv/checkers/sptr_accr_bind.sv
dv/unit/accr/tb_sptr_accr.sv

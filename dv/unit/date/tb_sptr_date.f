+incdir+rtl/include
+incdir+dv/model
rtl/sptr_date_daynum.v
rtl/sptr_delay.v
rtl/sptr_date.v
dv/checkers/sptr_date_checker.sv
dv/checkers/sptr_date_bind.sv
dv/unit/date/tb_sptr_date.sv

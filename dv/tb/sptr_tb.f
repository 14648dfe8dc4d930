+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
dv/tb/sptr_tb.sv

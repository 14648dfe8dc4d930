+incdir+rtl/include
+incdir+dv/oe/model
+incdir+dv/oe/tb
dv/oe/tb/sptr_oe_tb.sv

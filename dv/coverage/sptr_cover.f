+incdir+rtl/include
dv/coverage/sptr_cover.sv
dv/coverage/sptr_cover_bind.sv

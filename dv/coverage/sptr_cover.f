+incdir+rtl/include
dv/coverage/sptr_cover.sv
dv/coverage/sptr_cover_bind.sv
dv/coverage/sptr_cover_wbuf.sv
dv/coverage/sptr_cover_expo.sv
dv/coverage/sptr_cover_expo_bind.sv

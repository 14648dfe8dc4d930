+incdir+rtl/include
dv/coverage/sptr_cover_wbuf.sv
dv/coverage/sptr_cover_expo.sv
dv/coverage/sptr_cover_expo_bind.sv
dv/coverage/sptr_cover_oot.sv
dv/coverage/sptr_cover_sched.sv
dv/coverage/sptr_cover_x_bind.sv

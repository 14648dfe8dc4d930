+incdir+rtl/include
rtl/sptr_ram_sp.v
rtl/sptr_ram_2p.v
rtl/sptr_expo_sel.v
rtl/sptr_expo_rsv.v
rtl/sptr_expo_report.v
rtl/sptr_expo_wbuf.v
rtl/sptr_expo.v
dv/checkers/sptr_expo_checker.sv
dv/checkers/sptr_expo_bind.sv
dv/unit/expo/tb_sptr_expo.sv

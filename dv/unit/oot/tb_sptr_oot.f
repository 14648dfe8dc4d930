+incdir+rtl/include
rtl/sptr_ram_sp.v
rtl/sptr_rx_crc.v
rtl/sptr_xrx.v
rtl/sptr_expo_wbuf.v
rtl/sptr_oot_free.v
rtl/sptr_oot.v
dv/checkers/sptr_xrx_checker.sv
dv/checkers/sptr_xrx_bind.sv
dv/checkers/sptr_oot_checker.sv
dv/checkers/sptr_oot_bind.sv
dv/unit/oot/tb_sptr_oot.sv

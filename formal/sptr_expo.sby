[tasks]
prove
newest
cover

[options]
prove: mode prove
newest: mode prove
newest: depth 8
cover: mode cover
cover: depth 50
timeout 600

[engines]
prove: abc pdr
newest: smtbmc yices
cover: smtbmc boolector

[script]
~newest: read_slang -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
newest: read_slang -D NEWEST -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
prep -top sptr_expo_formal

[files]
rtl/include/sptr_msg.vh rtl/include/sptr_msg.vh
rtl/include/sptr_tbl.vh rtl/include/sptr_tbl.vh
rtl/include/sptr_stage.vh rtl/include/sptr_stage.vh
rtl/sptr_ram_sp.v rtl/sptr_ram_sp.v
rtl/sptr_expo_wbuf.v rtl/sptr_expo_wbuf.v
rtl/sptr_expo_sel.v rtl/sptr_expo_sel.v
rtl/sptr_expo.v rtl/sptr_expo.v
formal/sptr_expo_formal.sv formal/sptr_expo_formal.sv

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 50
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_sel.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
prep -top sptr_expo_formal

[files]
rtl/include/sptr_msg.vh rtl/include/sptr_msg.vh
rtl/include/sptr_tbl.vh rtl/include/sptr_tbl.vh
rtl/include/sptr_stage.vh rtl/include/sptr_stage.vh
rtl/sptr_ram_sp.v rtl/sptr_ram_sp.v
rtl/sptr_expo_sel.v rtl/sptr_expo_sel.v
rtl/sptr_expo.v rtl/sptr_expo.v
formal/sptr_expo_formal.sv formal/sptr_expo_formal.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 76
timeout 2700

[engines]
prove: smtbmc --nopresat bitwuzla
cover: btor btormc

[script]
prove: read_slang -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_oot_free.v rtl/sptr_oot.v formal/sptr_oot_formal.sv --top sptr_oot_formal
cover: read_slang -D COVER -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_oot_free.v rtl/sptr_oot.v formal/sptr_oot_formal.sv --top sptr_oot_formal
prep -top sptr_oot_formal
# The cover task starts from all-zero register and RAM contents, which only narrows the traces.
cover: memory_map
cover: setundef -zero -init

[files]
rtl/include/sptr_msg.vh rtl/include/sptr_msg.vh
rtl/include/sptr_reason.vh rtl/include/sptr_reason.vh
rtl/include/sptr_stage.vh rtl/include/sptr_stage.vh
rtl/include/sptr_tbl.vh rtl/include/sptr_tbl.vh
rtl/sptr_ram_sp.v rtl/sptr_ram_sp.v
rtl/sptr_expo_wbuf.v rtl/sptr_expo_wbuf.v
rtl/sptr_oot_free.v rtl/sptr_oot_free.v
rtl/sptr_oot.v rtl/sptr_oot.v
formal/sptr_oot_formal.sv formal/sptr_oot_formal.sv

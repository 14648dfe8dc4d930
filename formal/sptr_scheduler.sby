[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I rtl/include rtl/sptr_scheduler.v formal/sptr_scheduler_formal.sv --top sptr_scheduler_formal
cover: read_slang -D COVER -I rtl/include rtl/sptr_scheduler.v formal/sptr_scheduler_formal.sv --top sptr_scheduler_formal
prep -top sptr_scheduler_formal

[files]
rtl/include/sptr_msg.vh rtl/include/sptr_msg.vh
rtl/include/sptr_reason.vh rtl/include/sptr_reason.vh
rtl/include/sptr_stage.vh rtl/include/sptr_stage.vh
rtl/include/sptr_tbl.vh rtl/include/sptr_tbl.vh
rtl/sptr_scheduler.v rtl/sptr_scheduler.v
formal/sptr_scheduler_formal.sv formal/sptr_scheduler_formal.sv

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I rtl/include formal/sptr_tx_formal.sv rtl/sptr_tx.v --top sptr_tx_formal
prep -top sptr_tx_formal

[files]
rtl/include/sptr_msg.vh rtl/include/sptr_msg.vh
rtl/include/sptr_reason.vh rtl/include/sptr_reason.vh
rtl/include/sptr_stage.vh rtl/include/sptr_stage.vh
rtl/sptr_tx.v rtl/sptr_tx.v
formal/sptr_tx_formal.sv formal/sptr_tx_formal.sv

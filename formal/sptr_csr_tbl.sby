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
read_slang -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_tbl_bank.v rtl/sptr_tbl.v rtl/sptr_csr_cmd.v rtl/sptr_csr_x.v rtl/sptr_csr.v formal/sptr_csr_tbl_formal.sv --top sptr_csr_tbl_formal
prep -top sptr_csr_tbl_formal

[files]
rtl/include/sptr_msg.vh rtl/include/sptr_msg.vh
rtl/include/sptr_reason.vh rtl/include/sptr_reason.vh
rtl/include/sptr_regs.vh rtl/include/sptr_regs.vh
rtl/include/sptr_tbl.vh rtl/include/sptr_tbl.vh
rtl/include/sptr_stage.vh rtl/include/sptr_stage.vh
rtl/sptr_ram_sp.v rtl/sptr_ram_sp.v
rtl/sptr_tbl_bank.v rtl/sptr_tbl_bank.v
rtl/sptr_tbl.v rtl/sptr_tbl.v
rtl/sptr_csr_cmd.v rtl/sptr_csr_cmd.v
rtl/sptr_csr_x.v rtl/sptr_csr_x.v
rtl/sptr_csr.v rtl/sptr_csr.v
formal/sptr_csr_tbl_formal.sv formal/sptr_csr_tbl_formal.sv

[tasks]
prove
newest
cover
xprove
xnewest
xrsv
xcover

[options]
prove: mode prove
newest: mode prove
newest: depth 8
cover: mode cover
cover: depth 50
xprove: mode prove
xprove: depth 6
xnewest: mode prove
xnewest: depth 10
xrsv: mode prove
xrsv: depth 6
xcover: mode cover
xcover: depth 45
timeout 900

[engines]
prove: abc pdr
newest: smtbmc yices
cover: smtbmc boolector
xprove: smtbmc yices
xnewest: smtbmc yices
xrsv: smtbmc yices
xcover: smtbmc yices

[script]
prove: read_slang -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo_rsv.v rtl/sptr_expo_report.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
cover: read_slang -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo_rsv.v rtl/sptr_expo_report.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
newest: read_slang -D NEWEST -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo_rsv.v rtl/sptr_expo_report.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
xprove: read_slang -D GATEX -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo_rsv.v rtl/sptr_expo_report.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
xcover: read_slang -D GATEX -D COVERX -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo_rsv.v rtl/sptr_expo_report.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
xrsv: read_slang -D GATEX -D NEWEST -D RSV -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo_rsv.v rtl/sptr_expo_report.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
xnewest: read_slang -D GATEX -D NEWEST -I rtl/include rtl/sptr_ram_sp.v rtl/sptr_expo_wbuf.v rtl/sptr_expo_sel.v rtl/sptr_expo_rsv.v rtl/sptr_expo_report.v rtl/sptr_expo.v formal/sptr_expo_formal.sv --top sptr_expo_formal
prep -top sptr_expo_formal
# The Gate-X cover starts from all-zero registers and RAM contents, which only narrows the
# traces, and lets the constants of the harness reach the stored words.
xcover: memory_map
xcover: setundef -zero -init
xcover: opt -fast
# The Gate-X proofs free what they do not depend on, which only adds behaviours: the control
# proof the parity flags and limit results that steer the commits, the newest-value proofs
# the words of other tables and the arithmetic of the values written.
xprove: cutpoint w:pick_bad w:sel_acct_bad w:sel_iss_bad w:sel_fnet_bad w:sel_acct_ok w:sel_iss_ok
xnewest: cutpoint w:rpt_release w:rpt_price_ok w:rsv_perr w:rsv_xacc_ra w:rsv_xacc_perr
xrsv: cutpoint w:sel_acct_ok w:sel_iss_ok w:sel_acct_bad w:sel_iss_bad w:sel_fnet_bad w:dec_acct_new w:dec_iss_new w:dec_fnet_new w:next_word w:next_ra w:diff

[files]
rtl/include/sptr_msg.vh rtl/include/sptr_msg.vh
rtl/include/sptr_tbl.vh rtl/include/sptr_tbl.vh
rtl/include/sptr_stage.vh rtl/include/sptr_stage.vh
rtl/include/sptr_reason.vh rtl/include/sptr_reason.vh
rtl/sptr_ram_sp.v rtl/sptr_ram_sp.v
rtl/sptr_expo_wbuf.v rtl/sptr_expo_wbuf.v
rtl/sptr_expo_sel.v rtl/sptr_expo_sel.v
rtl/sptr_expo_rsv.v rtl/sptr_expo_rsv.v
rtl/sptr_expo_report.v rtl/sptr_expo_report.v
rtl/sptr_expo.v rtl/sptr_expo.v
formal/sptr_expo_formal.sv formal/sptr_expo_formal.sv

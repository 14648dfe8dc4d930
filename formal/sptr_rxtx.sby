[tasks]
rx
frame
due
cover

[options]
rx: mode prove
frame: mode bmc
frame: depth 55
due: mode bmc
due: depth 60
cover: mode cover
cover: depth 60
timeout 900

[engines]
rx: abc pdr
frame: abc bmc3
due: abc bmc3
cover: smtbmc boolector

[script]
rx: read_slang -D CHECK_RX -I rtl/include rtl/sptr_ram_2p.v syn/models/sptr_macros.v rtl/sptr_rx_crc.v rtl/sptr_rx.v rtl/sptr_tx.v formal/sptr_rxtx_formal.sv --top sptr_rxtx_formal
frame: read_slang -D CHECK_FRAME -I rtl/include rtl/sptr_ram_2p.v syn/models/sptr_macros.v rtl/sptr_rx_crc.v rtl/sptr_rx.v rtl/sptr_tx.v formal/sptr_rxtx_formal.sv --top sptr_rxtx_formal
cover: read_slang -I rtl/include rtl/sptr_ram_2p.v syn/models/sptr_macros.v rtl/sptr_rx_crc.v rtl/sptr_rx.v rtl/sptr_tx.v formal/sptr_rxtx_formal.sv --top sptr_rxtx_formal
due: read_slang -D READY_PORTS -I rtl/include rtl/sptr_ram_2p.v syn/models/sptr_macros.v rtl/sptr_rx_crc.v rtl/sptr_rx.v rtl/sptr_tx.v formal/sptr_rxtx_formal.sv --top sptr_rxtx_formal
prep -top sptr_rxtx_formal
# The CRC compare is left free: every property holds whatever its outcome.
cutpoint w:u_rx.crc_bad

[files]
rtl/include/sptr_msg.vh rtl/include/sptr_msg.vh
rtl/include/sptr_reason.vh rtl/include/sptr_reason.vh
rtl/include/sptr_stage.vh rtl/include/sptr_stage.vh
rtl/sptr_ram_2p.v rtl/sptr_ram_2p.v
syn/models/sptr_macros.v syn/models/sptr_macros.v
rtl/sptr_rx_crc.v rtl/sptr_rx_crc.v
rtl/sptr_rx.v rtl/sptr_rx.v
rtl/sptr_tx.v rtl/sptr_tx.v
formal/sptr_rxtx_formal.sv formal/sptr_rxtx_formal.sv

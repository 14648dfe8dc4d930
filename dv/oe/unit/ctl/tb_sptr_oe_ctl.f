+incdir+rtl/include
+incdir+dv/oe/unit/ctl
rtl/sptr_oe_ctl_ack.v
rtl/sptr_oe_ctl_arb.v
rtl/sptr_oe_ctl_rule.v
rtl/sptr_oe_ctl_tmr.v
rtl/sptr_oe_ctl_rcl.v
rtl/sptr_oe_ctl.v
dv/checkers/sptr_oe_ctl_checker.sv
dv/checkers/sptr_oe_ctl_arb_checker.sv
dv/checkers/sptr_oe_ctl_tmr_checker.sv
dv/checkers/sptr_oe_ctl_rcl_checker.sv
dv/checkers/sptr_oe_ctl_bind.sv
dv/oe/unit/ctl/tb_sptr_oe_ctl.sv

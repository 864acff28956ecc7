+incdir+rtl/include
rtl/common/yr_arb_rr.sv
rtl/common/yr_arb_prio.sv
dv/unit/common_arb/tb_common_arb.sv

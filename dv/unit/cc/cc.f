rtl/common/bmj_pkg.sv
rtl/ctx/bmj_ctx_pkg.sv
rtl/ctx/bmj_cc_pkg.sv
rtl/ctx/bmj_cc_cbrt_table.sv
rtl/ctx/bmj_cc_cubic_k.sv
rtl/ctx/bmj_cc_cubic_target.sv
rtl/ctx/bmj_cc_dctcp.sv
rtl/ctx/bmj_cc_dctcp_cut.sv
rtl/ctx/bmj_cc_side.sv
rtl/ctx/bmj_cc.sv
dv/unit/cc/tb_cc.sv

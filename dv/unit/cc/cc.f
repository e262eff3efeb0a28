rtl/common/bmj_pkg.sv
rtl/ctx/bmj_cc.sv
dv/unit/cc/tb_cc.sv

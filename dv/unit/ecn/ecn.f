rtl/common/bmj_pkg.sv
rtl/ctx/bmj_ctx_pkg.sv
rtl/ctx/bmj_rx_tcp_ecn.sv
dv/unit/ecn/tb_rx_tcp_ecn.sv

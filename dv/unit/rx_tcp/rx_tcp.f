rtl/common/bmj_pkg.sv
rtl/ctx/bmj_cc.sv
rtl/ctx/bmj_rx_tcp.sv
rtl/tx/bmj_tx_compute.sv
dv/unit/rx_tcp/tb_rx_tcp.sv

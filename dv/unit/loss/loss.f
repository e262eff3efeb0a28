rtl/common/bmj_pkg.sv
rtl/ctx/bmj_ctx_pkg.sv
rtl/ctx/bmj_rx_tcp_ack.sv
rtl/ctx/bmj_rx_tcp_sack.sv
rtl/tx/bmj_tx_compute_sack.sv
dv/unit/loss/loss_ref_pkg.sv
dv/unit/loss/tb_loss_sack.sv
dv/unit/loss/tb_loss_nextseg.sv

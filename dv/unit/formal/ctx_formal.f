rtl/common/bmj_pkg.sv
rtl/ctx/bmj_ctx_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/common/bmj_rr_arb.sv
rtl/ctx/bmj_ctx_fwd.sv
rtl/ctx/bmj_ctx.sv
formal/bmj_ctx_formal.sv
dv/unit/formal/tb_ctx_formal.sv

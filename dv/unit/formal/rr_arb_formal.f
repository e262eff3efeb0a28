rtl/common/bmj_rr_arb.sv
formal/bmj_rr_arb_formal.sv
dv/unit/formal/tb_rr_arb_formal.sv

rtl/common/bmj_pkg.sv
rtl/common/bmj_fifo.sv
rtl/common/bmj_rr_arb.sv
rtl/common/bmj_ram_1r1w.sv
rtl/dma/bmj_dma_align.sv
rtl/dma/bmj_dma_rd.sv
formal/bmj_dma_tag_formal.sv
dv/unit/formal/tb_dma_tag_formal.sv

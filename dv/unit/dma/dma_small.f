rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/common/bmj_rr_arb.sv
rtl/dma/bmj_dma_align.sv
rtl/dma/bmj_dma_rd.sv
rtl/dma/bmj_dma_wr.sv
rtl/dma/bmj_dma.sv
dv/unit/dma/tb_dma.sv
-GDATA_W=64
-GN_RTAG=16
-GN_WBURST=32

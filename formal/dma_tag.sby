[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 16
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang bmj_pkg.sv bmj_fifo.sv bmj_rr_arb.sv bmj_ram_1r1w.sv bmj_dma_align.sv bmj_dma_rd.sv bmj_dma_tag_formal.sv --top bmj_dma_tag_formal
prep -top bmj_dma_tag_formal
flatten
memory_nordff
opt -fast

[files]
../rtl/common/bmj_pkg.sv
../rtl/common/bmj_fifo.sv
../rtl/common/bmj_rr_arb.sv
../rtl/common/bmj_ram_1r1w.sv
../rtl/dma/bmj_dma_align.sv
../rtl/dma/bmj_dma_rd.sv
bmj_dma_tag_formal.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
timeout 1500
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang bmj_pkg.sv bmj_ctx_pkg.sv bmj_fifo.sv bmj_rr_arb.sv bmj_ram_1r1w.sv bmj_ctx_fwd.sv bmj_ctx.sv bmj_ctx_formal.sv --top bmj_ctx_formal
prep -top bmj_ctx_formal
flatten
memory_nordff
memory_map
opt_clean
splitcells
opt_clean
splitcells
opt_clean

[files]
../rtl/common/bmj_pkg.sv
../rtl/ctx/bmj_ctx_pkg.sv
../rtl/common/bmj_fifo.sv
../rtl/common/bmj_rr_arb.sv
../rtl/common/bmj_ram_1r1w.sv
../rtl/ctx/bmj_ctx_fwd.sv
../rtl/ctx/bmj_ctx.sv
bmj_ctx_formal.sv

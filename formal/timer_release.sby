[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang bmj_pkg.sv bmj_fifo.sv bmj_ram_1r1w.sv bmj_timer_release_entry.sv bmj_timer_release_out.sv bmj_timer_release.sv bmj_timer_release_formal.sv --top bmj_timer_release_formal
prep -top bmj_timer_release_formal
flatten
memory_nordff
memory_map
opt -fast

[files]
../rtl/common/bmj_pkg.sv
../rtl/common/bmj_fifo.sv
../rtl/common/bmj_ram_1r1w.sv
../rtl/timer/bmj_timer_release_entry.sv
../rtl/timer/bmj_timer_release_out.sv
../rtl/timer/bmj_timer_release.sv
bmj_timer_release_formal.sv

[tasks]
prove
cover

[options]
timeout 1500
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang bmj_pkg.sv bmj_ram_1r1w.sv bmj_conn_queue.sv bmj_conn_free.sv bmj_conn_free_formal.sv --top bmj_conn_free_formal
prep -top bmj_conn_free_formal
flatten
memory_nordff
memory_map
opt -fast

[files]
../rtl/common/bmj_pkg.sv
../rtl/common/bmj_ram_1r1w.sv
../rtl/ctx/bmj_conn_queue.sv
../rtl/ctx/bmj_conn_free.sv
bmj_conn_free_formal.sv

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
read_slang bmj_fifo.sv bmj_fifo_formal.sv --top bmj_fifo_formal
prep -top bmj_fifo_formal

[files]
../rtl/common/bmj_fifo.sv
bmj_fifo_formal.sv

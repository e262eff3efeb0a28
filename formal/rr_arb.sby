[tasks]
prove
cover

[options]
timeout 1500
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang bmj_rr_arb.sv bmj_rr_arb_formal.sv --top bmj_rr_arb_formal
prep -top bmj_rr_arb_formal

[files]
../rtl/common/bmj_rr_arb.sv
bmj_rr_arb_formal.sv

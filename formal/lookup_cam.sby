[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 1500

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang bmj_pkg.sv bmj_lookup_cam.sv bmj_lookup_cam_formal.sv --top bmj_lookup_cam_formal
prep -top bmj_lookup_cam_formal
flatten
memory_nordff
memory_map
opt -fast

[files]
../rtl/common/bmj_pkg.sv
../rtl/rx/bmj_lookup_cam.sv
bmj_lookup_cam_formal.sv

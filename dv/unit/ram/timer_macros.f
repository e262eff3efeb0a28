+define+BMJ_RAM_MACROS
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_32x46.sv
dv/unit/ram/tb_tile_cover_pkg.sv
dv/unit/ram/tb_tile_cover.sv
dv/unit/ram/tb_ram_port_cover.sv
-f dv/unit/timer/tb_timer.f
// The tile run is short, so its larger model keeps the runner's -O1
--MAKEFLAGS OPT_FAST=-O1

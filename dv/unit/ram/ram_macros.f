+define+BMJ_RAM_MACROS
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
dv/unit/ram/tb_ram_check.sv
dv/unit/ram/tb_fifo_check.sv
dv/unit/ram/tb_ram_macros.sv

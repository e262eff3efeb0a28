-GDATA_W=64
rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/host/bmj_exc.sv
dv/unit/exc/tb_exc.sv

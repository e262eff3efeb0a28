rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_hash.sv
rtl/rx/bmj_lookup_cam.sv
rtl/rx/bmj_lookup_listen.sv
rtl/rx/bmj_lookup_engine.sv
rtl/rx/bmj_lookup.sv
dv/unit/lookup/bmj_lookup_tb_if.sv
dv/unit/lookup/bmj_lookup_tb_pkg.sv
dv/unit/lookup/tb_bmj_lookup.sv

rtl/common/bmj_pkg.sv
rtl/rx/bmj_lookup_cam.sv
formal/bmj_lookup_cam_formal.sv
dv/unit/formal/tb_lookup_cam_formal.sv

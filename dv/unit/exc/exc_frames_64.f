-GDATA_W=64
+incdir+dv/cases
rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/common/bmj_csum_tree.sv
rtl/rx/bmj_rx_parse_pkg.sv
rtl/rx/bmj_rx_parse_csum.sv
rtl/rx/bmj_rx_parse_hdr.sv
rtl/rx/bmj_rx_parse_opts.sv
rtl/rx/bmj_rx_parse.sv
rtl/host/bmj_exc.sv
dv/unit/exc/tb_exc_frames.sv

rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/rx/bmj_rx_place_pkg.sv
rtl/rx/bmj_rx_place_idq.sv
rtl/rx/bmj_rx_place_split.sv
rtl/rx/bmj_rx_place_wr.sv
rtl/rx/bmj_rx_place_bar.sv
rtl/rx/bmj_rx_place_word.sv
rtl/rx/bmj_rx_place_cpl.sv
rtl/rx/bmj_rx_place.sv
dv/unit/rx_place/tb_rx_place.sv

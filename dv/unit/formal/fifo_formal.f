rtl/common/bmj_fifo.sv
formal/bmj_fifo_formal.sv
dv/unit/formal/tb_fifo_formal.sv

../../rtl/nsn_pkg.sv
../../rtl/nsn_fifo.sv
../../rtl/nsn_secded.sv
../../rtl/nsn_gld_div.sv
../../rtl/nsn_gld_port.sv
../../rtl/nsn_gld.sv
fifo_order_sva.sv
gld_port_sva.sv
gld_order_sva.sv
tb_gld_order_sva.sv

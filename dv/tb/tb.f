-I ../../rtl/pkg
-F ../../rtl/ep_bc.f
tb_ep_bc.sv

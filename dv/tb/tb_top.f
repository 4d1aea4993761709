dv/bfm/dmn_axi_mem.sv
dv/bfm/dmn_apb_master.sv
dv/tb/tb_top.sv

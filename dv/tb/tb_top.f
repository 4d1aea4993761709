+incdir+dv/tb
dv/bfm/dmn_axi_mem.sv
dv/bfm/dmn_apb_master.sv
dv/bfm/dmn_stream_src.sv
dv/tb/tb_top.sv

rtl/ym_pkg.sv
dv/tb/ym_tb_pkg.sv
dv/tb/ym_tb_axi_mem.sv
dv/tb/ym_tb_axil_drv.sv
dv/tb/ym_tb_stream_src.sv
dv/tb/ym_tb_axi_check.sv
dv/unit/tb_models/tb_models_tb.sv

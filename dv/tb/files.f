-f rtl/ym.f
-f rtl/lib/macros/models.f
dv/tb/ym_tb_pkg.sv
dv/tb/ym_tb_enc_pkg.sv
dv/tb/ym_tb_axi_mem.sv
dv/tb/ym_tb_axil_drv.sv
dv/tb/ym_tb_stream_src.sv
dv/tb/ym_tb_axi_check.sv
dv/tb/ym_tb_checker.sv
dv/tb/ym_tb_soft_check.sv
dv/tb/ym_tb_cover.sv
dv/tb/ym_tb_cover_cores.sv
dv/tb/ym_tb_cover_budget.sv
dv/tb/ym_tb_cover_soft.sv
dv/tb/ym_tb_cover_enc.sv
dv/tb/ym_tb_cover_part.sv
dv/tb/ym_tb_part.sv
dv/tb/ym_tb_enc_check.sv
dv/tb/ym_tb_enc.sv
dv/tb/ym_tb.sv

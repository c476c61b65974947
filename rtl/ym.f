rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/ym_ram_1rw.sv
rtl/ym_top.sv

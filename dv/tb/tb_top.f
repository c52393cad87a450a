+incdir+dv/tb
dv/tb/fb_tb_if.sv
dv/tb/fb_tb_pkg.sv
dv/tb/fb_tb_checks.sv
dv/tb/fb_cover.sv
dv/tb/tb_top.sv

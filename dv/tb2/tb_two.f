+incdir+dv/tb
+incdir+dv/tb2
dv/tb/fb_tb_if.sv
dv/tb/fb_tb_pkg.sv
dv/tb/fb_tb_checks.sv
dv/tb2/fb_link_if.sv
dv/tb2/fb_two_pkg.sv
dv/tb2/fb_link_checks.sv
dv/tb2/tb_two_slice.sv

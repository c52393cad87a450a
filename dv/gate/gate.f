+define+FB_GATE_LEVEL
rtl/fb_pkg.sv
rtl/fb_secded_pkg.sv
-f rtl/fb_macros_sim.f
-f dv/tb/tb_top.f
dv/gate/fb_gate_checks.sv
dv/model/fb_ref_model.c

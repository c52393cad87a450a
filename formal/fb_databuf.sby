[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions -D FB_BUILD_SMALL fb_pkg.sv fb_fifo.sv fakeram7_64x256.sv fb_ram_sp.sv fb_databuf_banks.sv fb_databuf.sv fb_databuf_small.sv --top fb_databuf_small
read_slang -D FORMAL -D FB_BUILD_SMALL fb_pkg.sv fb_credit_check.sv fb_databuf_props.sv --top fb_databuf_props
prep -top fb_databuf_props

[files]
rtl/fb_pkg.sv
rtl/fb_fifo.sv
rtl/macros/fakeram7_64x256.sv
rtl/fb_ram_sp.sv
rtl/fb_databuf_banks.sv
rtl/fb_databuf.sv
formal/fb_databuf_small.sv
formal/fb_credit_check.sv
formal/fb_databuf_props.sv

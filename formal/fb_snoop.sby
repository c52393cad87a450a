[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions -D FB_BUILD_SMALL fb_pkg.sv fb_sharer_enc.sv fb_fifo.sv fb_rr_arb.sv fb_snoop.sv fb_snoop_small.sv --top fb_snoop_small
read_slang -D FORMAL -D FB_BUILD_SMALL fb_pkg.sv fb_credit_check.sv fb_snoop_props.sv --top fb_snoop_props
prep -top fb_snoop_props

[files]
rtl/fb_pkg.sv
rtl/fb_sharer_enc.sv
rtl/fb_fifo.sv
rtl/fb_rr_arb.sv
rtl/fb_snoop.sv
formal/fb_snoop_small.sv
formal/fb_credit_check.sv
formal/fb_snoop_props.sv

[tasks]
large
small

[options]
mode prove

[engines]
abc pdr

[script]
large: read_slang -D FORMAL fb_pkg.sv fb_sharer_enc.sv fb_sharer_enc_props.sv --top fb_sharer_enc_props
small: read_slang -D FORMAL -D FB_BUILD_SMALL fb_pkg.sv fb_sharer_enc.sv fb_sharer_enc_props.sv --top fb_sharer_enc_props
prep -top fb_sharer_enc_props

[files]
rtl/fb_pkg.sv
rtl/fb_sharer_enc.sv
formal/fb_sharer_enc_props.sv

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL fb_pkg.sv fb_migratory.sv fb_migratory_props.sv --top fb_migratory_props
prep -top fb_migratory_props

[files]
rtl/fb_pkg.sv
rtl/fb_migratory.sv
formal/fb_migratory_props.sv

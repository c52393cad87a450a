[tasks]
width24
width34
width39

[options]
# The wrapper holds no state, so a single step covers every data word and flip
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- sed -f onehot.sed fb_secded_dec.sv > fb_secded_dec_proof.sv
width24: read_slang -D FORMAL -G DataW=24 fb_pkg.sv fb_secded_pkg.sv fb_secded_enc.sv fb_secded_dec_proof.sv fb_secded_props.sv --top fb_secded_props
width34: read_slang -D FORMAL -G DataW=34 fb_pkg.sv fb_secded_pkg.sv fb_secded_enc.sv fb_secded_dec_proof.sv fb_secded_props.sv --top fb_secded_props
width39: read_slang -D FORMAL -G DataW=39 fb_pkg.sv fb_secded_pkg.sv fb_secded_enc.sv fb_secded_dec_proof.sv fb_secded_props.sv --top fb_secded_props
prep -top fb_secded_props

[files]
rtl/fb_pkg.sv
rtl/fb_secded_pkg.sv
rtl/fb_secded_enc.sv
rtl/fb_secded_dec.sv
formal/fb_secded_props.sv
formal/onehot.sed

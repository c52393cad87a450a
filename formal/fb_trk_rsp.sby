[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions fb_pkg.sv fb_trk_rsp.sv fb_trk_rsp_small.sv --top fb_trk_rsp_small
read_slang -D FORMAL fb_pkg.sv fb_credit_check.sv fb_trk_rsp_props.sv --top fb_trk_rsp_props
prep -top fb_trk_rsp_props

[files]
rtl/fb_pkg.sv
rtl/fb_trk_rsp.sv
formal/fb_trk_rsp_small.sv
formal/fb_credit_check.sv
formal/fb_trk_rsp_props.sv

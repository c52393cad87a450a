[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions fb_rr_arb.sv fb_rr_arb_small.sv --top fb_rr_arb_small
read_slang -D FORMAL fb_rr_arb_props.sv --top fb_rr_arb_props
prep -top fb_rr_arb_props

[files]
rtl/fb_rr_arb.sv
formal/fb_rr_arb_small.sv
formal/fb_rr_arb_props.sv

[tasks]
prove_depth3 prove depth3
prove_depth4 prove depth4
cover_depth3 cover depth3

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang -D FB_FIFO_DEPTH=3 --ignore-assertions fb_pkg.sv fb_fifo.sv fb_fifo_small.sv --top fb_fifo_small
depth3: read_slang -D FB_FIFO_DEPTH=3 -D FORMAL fb_fifo_props.sv --top fb_fifo_props
depth4: read_slang -D FB_FIFO_DEPTH=4 --ignore-assertions fb_pkg.sv fb_fifo.sv fb_fifo_small.sv --top fb_fifo_small
depth4: read_slang -D FB_FIFO_DEPTH=4 -D FORMAL fb_fifo_props.sv --top fb_fifo_props
prep -top fb_fifo_props

[files]
rtl/fb_pkg.sv
rtl/fb_fifo.sv
formal/fb_fifo_small.sv
formal/fb_fifo_props.sv

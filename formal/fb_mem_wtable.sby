[tasks]
bmc
cover

[options]
# The table holds 128 lines of 42 bits, too many for an unbounded proof, so this run is bounded
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --no-synthesis-define fb_pkg.sv fb_fifo.sv fb_rr_arb.sv fb_mem_wtable.sv fb_mem_wtable_small.sv --top fb_mem_wtable_small
read_slang -D FORMAL fb_pkg.sv fb_mem_wtable_props.sv --top fb_mem_wtable_props
prep -top fb_mem_wtable_props

[files]
rtl/fb_pkg.sv
rtl/fb_fifo.sv
rtl/fb_rr_arb.sv
rtl/fb_mem_wtable.sv
formal/fb_mem_wtable_small.sv
formal/fb_mem_wtable_props.sv

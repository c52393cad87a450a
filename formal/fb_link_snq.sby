[tasks]
prove_entries6 prove entries6
prove_entries8 prove entries8
cover_entries6 cover entries6

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
entries6: read_slang -D FB_SNQ_ENTRIES=6 --ignore-assertions fb_pkg.sv fb_fifo.sv fb_ram_sp.sv fb_link_snq.sv fb_link_snq_small.sv --top fb_link_snq_small
entries6: read_slang -D FB_SNQ_ENTRIES=6 -D FORMAL fb_link_snq_props.sv --top fb_link_snq_props
entries8: read_slang -D FB_SNQ_ENTRIES=8 --ignore-assertions fb_pkg.sv fb_fifo.sv fb_ram_sp.sv fb_link_snq.sv fb_link_snq_small.sv --top fb_link_snq_small
entries8: read_slang -D FB_SNQ_ENTRIES=8 -D FORMAL fb_link_snq_props.sv --top fb_link_snq_props
prep -top fb_link_snq_props

[files]
rtl/fb_pkg.sv
rtl/fb_fifo.sv
rtl/fb_ram_sp.sv
rtl/fb_link_snq.sv
formal/fb_link_snq_small.sv
formal/fb_link_snq_props.sv

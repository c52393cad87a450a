# Run from the top of the tree after make mutants has applied M58:
#   eqy -f dv/mutants/M58.eqy -d build/mutants/M58_eqy
# The reader flattens fb_sf_decide, so the stash, sharer and migratory blocks are compared too.

[gold]
read_slang -D SYNTHESIS rtl/fb_pkg.sv rtl/fb_sharer_enc.sv rtl/fb_migratory.sv rtl/fb_sf_stash.sv rtl/fb_sf_decide.sv --top fb_sf_decide
prep -top fb_sf_decide

[gate]
read_slang -D SYNTHESIS rtl/fb_pkg.sv rtl/fb_sharer_enc.sv rtl/fb_migratory.sv rtl/fb_sf_stash.sv build/mutants/M58/rtl/fb_sf_decide.sv --top fb_sf_decide
prep -top fb_sf_decide

[strategy sat]
use sat
depth 1

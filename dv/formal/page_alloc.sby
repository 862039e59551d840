# =============================================================================
# page_alloc.sby : page allocator and page return, four pages
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top fv_page_alloc spb_pkg.sv spb_core_pkg.sv spb_page_return.sv spb_page_alloc.sv fv_page_alloc.sv
prep -top fv_page_alloc

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_core_pkg.sv
../../rtl/spb_page_return.sv
../../rtl/spb_page_alloc.sv
fv_page_alloc.sv

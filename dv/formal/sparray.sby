# L2 superpage array clears, eight entries (one in each partition group) and
# 16 context numbers

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
!mkdir -p small && sed -e 's/^localparam L2_SP_ENTRIES = 32;/localparam L2_SP_ENTRIES = 8;/' -e 's/^localparam CTXN_W = 7;/localparam CTXN_W = 4;/' include/skh_defs.vh >small/skh_defs.vh && grep -q '^localparam L2_SP_ENTRIES = 8;' small/skh_defs.vh && grep -q '^localparam CTXN_W = 4;' small/skh_defs.vh
read_slang -I small -I include skh_l2tlb_sparray.v sparray_prop.sv --top skh_l2tlb_sparray
prep -top skh_l2tlb_sparray
memory_map
opt -fast

[files]
include ../../rtl/include
../../rtl/skh_l2tlb_sparray.v
sparray_prop.sv

# Walk caches cleared in the apply cycle, two walkers and eight entries in
# each cache, one in each partition group

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
!mkdir -p small && sed -e 's/^localparam WC_S1_ENTRIES = 64;/localparam WC_S1_ENTRIES = 8;/' -e 's/^localparam WC_G_ENTRIES = 64;/localparam WC_G_ENTRIES = 8;/' include/skh_defs.vh >small/skh_defs.vh && grep -q '^localparam WC_S1_ENTRIES = 8;' small/skh_defs.vh && grep -q '^localparam WC_G_ENTRIES = 8;' small/skh_defs.vh
read_slang -I small -I include -G WALKERS=2 skh_rr_arb.v skh_wcache_array.v skh_wcache.v wcache_prop.sv --top skh_wcache
prep -top skh_wcache
memory_map
opt -fast

[files]
include ../../rtl/include
../../rtl/skh_rr_arb.v
../../rtl/skh_wcache_array.v
../../rtl/skh_wcache.v
wcache_prop.sv

# Synthesis only, read after skh_top.sdc

# The synchronized reset reaches every flop unbuffered until placement builds
# its tree, so we time data pins alone here and leave recovery to the router.
set_false_path -to [all_registers -async_pins]

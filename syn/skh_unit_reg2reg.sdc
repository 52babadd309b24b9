# Register-to-register view of one unit
# A unit's ports carry the full chip's port delays although most of them are
# driven by other units' registers, so this view leaves port paths untimed.
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]

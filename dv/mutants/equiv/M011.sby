# M011: the default of retired_num in skh_l2tlb_ctxtab, against the context
# table alone. The scrub number is registered as scrub_num_q and compared only
# under scrub valid. Inside the table it is used under scrub valid
# (rtl/skh_l2tlb_ctxtab.v:207 and 243), and its other readers, the banks and
# the superpage array, match it only together with scrub valid
# (rtl/skh_l2tlb_bank.v:379, rtl/skh_l2tlb_sparray.v:177). Every other output
# and register is compared unmasked.

[options]
mode bmc
depth 3

[engines]
smtbmc yices

[script]
read_verilog -formal equiv/equiv_assert.v
proc
design -stash equivmap

read_slang -I gold/include gold/skh_l2tlb_ctxtab.v equiv/equiv_reset.sv equiv/M011.sv --top equiv_m011
hierarchy -top equiv_m011
proc
flatten
memory_map
opt -keepdc -nodffe -nosdff
async2sync
rename equiv_m011 gold
design -stash gold

read_slang -I gate/include gate/skh_l2tlb_ctxtab.v equiv/equiv_reset.sv equiv/M011.sv --top equiv_m011
hierarchy -top equiv_m011
proc
flatten
memory_map
opt -keepdc -nodffe -nosdff
async2sync
rename equiv_m011 gate
design -stash gate

# Signals matched by name, identical logic shared
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist equiv/M011.names gold gate equiv
hierarchy -top equiv
opt -keepdc -nodffe -nosdff
equiv_simple -seq 1
design -save matched

# Induction step
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert

# Base case from reset, checked by the bounded run on the signals that need
# more than one cycle of history. The others hold from the first cycle after
# reset because their logic one register back is the same on both sides.
design -load matched
equiv_remove
techmap -map %equivmap t:$equiv
chformal -assert -skip 1

[files]
gold gold/rtl
gate gate/rtl
equiv gold/dv/mutants/equiv

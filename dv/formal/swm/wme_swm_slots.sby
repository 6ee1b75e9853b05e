# Slot reuse of the window memory: task bmc is a bounded model check of 20 cycles,
# task cover shows within 14 cycles that a released slot is refilled, that a
# filled pointer moves and that a chained fill of ring 2 starts while ring 0's pair
# holds one, as alternating window sets do. Task prove is the k-induction over the harness's
# invariants. It has not finished yet (see the README), so it is not a default task.
[tasks]
bmc default
cover default
prove

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 14
prove: mode prove
prove: depth 2

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: smtbmc bitwuzla

[script]
~prove: read_slang -DSYNTHESIS wme_pkg.sv wme_swm_pkg.sv wme_swm_slots.sv wme_swm_slots_formal.sv --top wme_swm_slots_formal
prove: read_slang -DSYNTHESIS -DSLOT_INVARIANTS wme_pkg.sv wme_swm_pkg.sv wme_swm_slots.sv wme_swm_slots_formal.sv --top wme_swm_slots_formal
prep -top wme_swm_slots_formal

[files]
../../../rtl/wme_pkg.sv
../../../rtl/swm/wme_swm_pkg.sv
../../../rtl/swm/wme_swm_slots.sv
wme_swm_slots_formal.sv

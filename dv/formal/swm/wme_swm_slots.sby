# Slot reuse of the window memory: task bmc is a bounded model check of 20 cycles,
# task cover shows within 14 cycles that a released slot is refilled and that a
# filled pointer moves. An unbounded proof by PDR did not finish within an hour.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 14

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS wme_pkg.sv wme_swm_pkg.sv wme_swm_slots.sv wme_swm_slots_formal.sv --top wme_swm_slots_formal
prep -top wme_swm_slots_formal

[files]
../../../rtl/wme_pkg.sv
../../../rtl/swm/wme_swm_pkg.sv
../../../rtl/swm/wme_swm_slots.sv
wme_swm_slots_formal.sv

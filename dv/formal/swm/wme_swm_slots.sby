# Slot reuse of the window memory. The bounded model checks of 20 cycles are split by
# assertion: bmc_reuse takes the refill and placement checks, bmc_bank0 to bmc_bank3 the
# filled pointer check of one bank of eight slots each, so they can run side by side
# (see the README). Task cover shows within 14 cycles that a released slot is refilled,
# that a filled pointer moves and that a chained fill of ring 2 starts while ring 0's
# pair holds one, as alternating window sets do. Task prove is the k-induction over the
# harness's invariants. It has not finished yet (see the README), so it is not a default
# task.
[tasks]
bmc_reuse bmc default
bmc_bank0 bmc default
bmc_bank1 bmc default
bmc_bank2 bmc default
bmc_bank3 bmc default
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

# Each bounded task drops the other assertions by name and counts what is left, so a
# renamed or added assertion stops the task instead of going unchecked. In a pattern
# ? stands for the brackets of the generate block.
bmc_reuse: chformal -assert -remove c:gen_bank?*?.filled_not_past_incomplete
bmc_reuse: select -assert-count 2 t:$check r:FLAVOR=assert %i
bmc_bank0: chformal -assert -remove c:no_refill_while_held c:slot_by_number c:gen_bank?[123]?.*
bmc_bank1: chformal -assert -remove c:no_refill_while_held c:slot_by_number c:gen_bank?[023]?.*
bmc_bank2: chformal -assert -remove c:no_refill_while_held c:slot_by_number c:gen_bank?[013]?.*
bmc_bank3: chformal -assert -remove c:no_refill_while_held c:slot_by_number c:gen_bank?[012]?.*
bmc_bank0: select -assert-count 1 t:$check r:FLAVOR=assert %i
bmc_bank0: select -assert-count 1 t:$check c:gen_bank?0?.* %i
bmc_bank1: select -assert-count 1 t:$check r:FLAVOR=assert %i
bmc_bank1: select -assert-count 1 t:$check c:gen_bank?1?.* %i
bmc_bank2: select -assert-count 1 t:$check r:FLAVOR=assert %i
bmc_bank2: select -assert-count 1 t:$check c:gen_bank?2?.* %i
bmc_bank3: select -assert-count 1 t:$check r:FLAVOR=assert %i
bmc_bank3: select -assert-count 1 t:$check c:gen_bank?3?.* %i

[files]
../../../rtl/wme_pkg.sv
../../../rtl/swm/wme_swm_pkg.sv
../../../rtl/swm/wme_swm_slots.sv
wme_swm_slots_formal.sv

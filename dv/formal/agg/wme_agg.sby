# Record closes and emission of wme_agg on pictures of up to five by five blocks. Task
# prove is the k-induction of depth 2 over the harness with its invariants, task cover
# shows within 48 cycles a record of a second area, a job's last record, a full order
# queue and a record after an abort. The map data path is cut: the area results are
# zero and the map banks' busy flags free, which idle_o then over-approximates. yices
# gave no answer on the induction step in five minutes, and bitwuzla proves it in
# 279 to 378 s of processor time.
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DAGG_INVARIANTS wme_pkg.sv wme_fifo.sv wme_ram_1r1w.sv wme_agg_pkg.sv wme_agg_front.sv wme_agg_cost.sv wme_agg_bank.sv wme_agg_merge.sv wme_agg_close.sv wme_agg_area.sv wme_agg.sv wme_agg_formal.sv --top wme_agg_formal
cover: read_slang -DSYNTHESIS wme_pkg.sv wme_fifo.sv wme_ram_1r1w.sv wme_agg_pkg.sv wme_agg_front.sv wme_agg_cost.sv wme_agg_bank.sv wme_agg_merge.sv wme_agg_close.sv wme_agg_area.sv wme_agg.sv wme_agg_formal.sv --top wme_agg_formal
cutpoint -undef w:u_dut.u_area.results
cutpoint w:u_dut.bank_busy
setundef -zero -undriven
prep -top wme_agg_formal
memory_map
opt -fast

[files]
../../../rtl/wme_pkg.sv
../../../rtl/common/wme_fifo.sv
../../../rtl/common/wme_ram_1r1w.sv
../../../rtl/agg/wme_agg_pkg.sv
../../../rtl/agg/wme_agg_front.sv
../../../rtl/agg/wme_agg_cost.sv
../../../rtl/agg/wme_agg_bank.sv
../../../rtl/agg/wme_agg_merge.sv
../../../rtl/agg/wme_agg_close.sv
../../../rtl/agg/wme_agg_area.sv
../../../rtl/agg/wme_agg.sv
wme_agg_formal.sv

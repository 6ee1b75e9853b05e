# Sum writes of wme_wdma for jobs with table searches: their shape, their place
# between the passes' block records, and job_done only after their responses.
# Task bmc is bounded: it checks the first 16 cycles from reset, in which a job with
# table sums can finish (step 14 of the cover). Task cover shows a job of two passes
# with sums finishing at step 22. No abort is driven.
[tasks]
bmc default
cover default

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS wme_pkg.sv wme_fifo.sv wme_ram_1r1w.sv wme_wdma.sv wme_wdma_formal.sv --top wme_wdma_formal
prep -top wme_wdma_formal
memory_map
opt -full

[files]
../../../rtl/wme_pkg.sv
../../../rtl/common/wme_fifo.sv
../../../rtl/common/wme_ram_1r1w.sv
../../../rtl/wdma/wme_wdma.sv
wme_wdma_formal.sv

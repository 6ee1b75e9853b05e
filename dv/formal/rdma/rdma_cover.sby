# Reachability of the cases that the wme_rdma proof relies on, within 20 cycles.
# Run from the repository root.
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS wme_pkg.sv wme_fifo.sv wme_rr_arbiter.sv wme_rdma.sv wme_rdma_formal.sv --top wme_rdma_formal
prep -top wme_rdma_formal

[files]
rtl/wme_pkg.sv
rtl/common/wme_fifo.sv
rtl/common/wme_rr_arbiter.sv
rtl/rdma/wme_rdma.sv
dv/formal/rdma/wme_rdma_formal.sv

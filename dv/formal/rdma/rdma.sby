# Burst tracking and delivery of wme_rdma at four bursts in flight, proved by
# k-induction of depth 4. Run from the repository root; rdma_cover.sby checks that
# the interesting cases are reachable.
[options]
mode prove
depth 4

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

-f rtl/common/files.f
-f rtl/rdma/files.f
dv/unit/rdma/tb_wme_rdma.sv
dv/formal/rdma/wme_rdma_sva.sv

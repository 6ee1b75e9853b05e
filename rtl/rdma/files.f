rtl/rdma/wme_rdma.sv

# Documentation build settings

project = "Bassano-RDMA"
master_doc = "index"
exclude_patterns = ["_build"]

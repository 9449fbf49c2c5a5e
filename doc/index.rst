Bassano-RDMA
============

Bassano-RDMA is a RoCEv2 reliable-connection transport engine. Start with the
interface specification if you integrate the block, and with the design
description if you work on it.

.. toctree::
   :maxdepth: 1

   interface
   design
   design/qpc
   design/dma
   design/csr
   design/sched
   design/req_tx
   design/encap
   design/parse
   design/resp_rx
   design/resp_rd
   design/req_comp
   design/mpt
   design/cq
   design/timer
   design/cc
   model_check
   design_review
   test_plan
   testbench
   verification
   formal
   mutants
   synthesis
   known_issues

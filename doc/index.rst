Rona-HN
=======

Rona-HN is one directory home slice of a sixteen-cluster coherent fabric, with
a 64-entry transaction tracker, an inclusive snoop filter, direct memory and
direct cache transfer, and online reconfiguration of snoop domains and filter
ways. The specification gives everything that is seen at its ports and
registers, and the unit chapters describe how each part is built.

The repository also holds the cluster cache ``rhn_l2_top``, the 512 KiB
private L2 of one caching cluster and the requester side of the slice's
protocol. It has its own specification and unit chapter.

.. toctree::
   :maxdepth: 2

   interface
   design/ingress
   design/hazard
   design/sf
   design/flow
   design/snoop
   design/dbuf
   design/mem
   design/mem_axi
   design/cfg
   l2_interface
   design/l2
   design/l2_req
   design/l2_pipe
   design/l2_link
   design/l2_data
   design/l2_mshr
   design/l2_snoop
   design/l2_cfg
   design/l2_wb
   l2_models
   l2_test_plan
   test_plan
   system_test
   models
   formal
   mutants
   design_review
   known_issues

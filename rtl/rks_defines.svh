// Rakvere-SMT build defines

`ifndef RKS_DEFINES_SVH
`define RKS_DEFINES_SVH

// FP rename, queue and ports exist only in the full build
`ifndef RKS_BUILD_MGMT
`ifndef RKS_BUILD_FORMAL
`define RKS_FP
`endif
`endif

`endif

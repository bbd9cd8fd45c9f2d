// Rakvere-SMT run length of the register-bound programs

#ifndef RKS_RUN_H
#define RKS_RUN_H

// The ALU and ILP programs of the register-bound mixes loop until mcycle
// reaches this count, so they end together and outlast the measurement
// interval of the suspension tests (cycles 16,384 to 139,264).
#define RKS_RUN_CYCLES 141000

#endif

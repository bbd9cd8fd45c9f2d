# Independent integer work for the length of the long starvation program

#define STEADY_ROUNDS 6600
#include "alumem_steady.S"

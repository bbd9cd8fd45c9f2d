# Missing loads beside integer stores, conversions from integer registers and ALU streams

#define WITH_FP
#include "fill_hold.S"

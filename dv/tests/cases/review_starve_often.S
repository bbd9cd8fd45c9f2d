# Branches behind a divide with a long mispredicted path, for recovery tests of a starved thread

#define LONG_WRONG_PATH
#define ROUNDS 1200
#include "review_starve.S"

#define PRA_TB_REDUCED
#include "../pra_precode/main.cpp"

/* Exit status for the operand memory testbench */
#include <stdio.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C"
#endif
void lkb_opmem_exit(int code) {
  fflush(stdout);
  exit(code);
}

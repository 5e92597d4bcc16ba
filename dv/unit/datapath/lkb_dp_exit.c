/* Exit status for the datapath testbench */
#include <stdio.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C"
#endif
void lkb_dp_exit(int code) {
  fflush(stdout);
  exit(code);
}

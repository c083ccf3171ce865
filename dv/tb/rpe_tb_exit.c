#include <stdio.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C"
#endif
void rpe_tb_exit(int code) {
  fflush(stdout);
  exit(code);
}

// Wall-clock seconds for the testbench's run-time report
#include <time.h>

// One simulator builds this file as C++, so the name keeps C linkage
#ifdef __cplusplus
extern "C" {
#endif

double grd_wall_seconds(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (double)now.tv_sec + 1.0e-9 * (double)now.tv_nsec;
}

#ifdef __cplusplus
}
#endif

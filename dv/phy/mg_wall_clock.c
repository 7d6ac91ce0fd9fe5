/* Wall-clock seconds for testbench progress lines */
#include <time.h>

long long mg_wall_seconds(void) { return (long long)time(NULL); }

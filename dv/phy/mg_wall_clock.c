/* Wall-clock seconds for testbench progress lines */
#include <time.h>

/* C linkage also where the file is built as C++, as the coverage simulator does */
#ifdef __cplusplus
extern "C" {
#endif

long long mg_wall_seconds(void) { return (long long)time(NULL); }

#ifdef __cplusplus
}
#endif

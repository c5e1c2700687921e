#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* No upsets: every read returns the row as written. */
int tk_ram_upset(const char *name, int row, int width)
{
    (void)name;
    (void)row;
    (void)width;
    return -1;
}

#ifdef __cplusplus
}
#endif

/* stream_nofence: the companion of stream_fence without the fence (see that kernel). */
#define NO_FENCE
#include "../stream_fence/kernel.c"

/* The model's own tests of test_dh_model.c, as a DPI function of the cmodel bench */
#include "svdpi.h"

#define main dh_dpi_self_test
#include "test_dh_model.c"

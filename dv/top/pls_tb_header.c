#include "../../include/pls_ldpc_regs.h"

/* Verilator compiles this file as C++, so the DPI name must not be mangled */
#ifdef __cplusplus
extern "C" unsigned pls_tb_header_id(void);
#endif

/* ID register value as the software register header gives it */
unsigned pls_tb_header_id(void)
{
    return PLS_ID_VALUE;
}

#include "../../include/pls_ldpc_regs.h"

/* ID register value as the software register header gives it */
unsigned pls_tb_header_id(void)
{
    return PLS_ID_VALUE;
}

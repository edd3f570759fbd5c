`ifndef PLS_STATS_DPI_SVH
`define PLS_STATS_DPI_SVH

// STATISTICS REGISTERS
/* verilator lint_off UNUSEDPARAM */
localparam int PLS_STATS_CONTROL = 'h800;
localparam int PLS_STATS_SEQUENCE = 'h804;
localparam int PLS_STATS_COUNT = 'h808;
localparam int PLS_STATS_MIN = 'h80C;
localparam int PLS_STATS_MAX = 'h810;
localparam int PLS_STATS_SUM = 'h814;
localparam int PLS_STATS_MEAN = 'h818;
localparam int PLS_STATS_RAW_BER = 'h81C;
localparam int PLS_STATS_HIST_BASE = 'h840;
localparam int PLS_STATS_BINS = 16;
localparam int PLS_STATS_CONTROL_RESET = 'h0000_0A02;
/* verilator lint_on UNUSEDPARAM */

// STATISTICS REFERENCE
import "DPI-C" function void pls_stats_reset();
import "DPI-C" function void pls_stats_control(input int value);
import "DPI-C" function int pls_stats_count(input int weight);
import "DPI-C" function int pls_stats_count_format(input int weight, input int format);
import "DPI-C" function int pls_stats_read(input int address);
import "DPI-C" function int pls_stats_running_count();
import "DPI-C" function void pls_stats_save();
import "DPI-C" function void pls_stats_restore();
import "DPI-C" function void pls_stats_set_z(input int z);
import "DPI-C" function int unsigned pls_stats_mean(input int unsigned sum, input int unsigned count);
import "DPI-C" function int unsigned pls_stats_raw_ber(input int unsigned sum,
                                                      input int unsigned count, input int z);

// CODEWORDS COUNTED BY THE LADDER
import "DPI-C" function int pls_policy_get_read_flips(input int index);

`endif

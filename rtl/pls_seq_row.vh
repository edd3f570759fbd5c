// State row, event kinds and read-ID commands of the recovery sequencer.

`ifndef PLS_SEQ_ROW_VH
`define PLS_SEQ_ROW_VH

// EVENT KINDS
`define PLS_EV_NEW 3'd0
`define PLS_EV_RESULT 3'd1
`define PLS_EV_DECODE 3'd2
`define PLS_EV_RELEASE 3'd3
`define PLS_EV_TIMER 3'd4  // timeout or malformed packet
`define PLS_EV_GRANT 3'd5  // soft wait queue head
`define PLS_EV_RBDONE 3'd6
`define PLS_EV_MSTART 3'd7

// JOB PHASES
`define PLS_PH_IDLE 3'd0
`define PLS_PH_READ 3'd1
`define PLS_PH_DECODE 3'd2
`define PLS_PH_RELEASE 3'd3
`define PLS_PH_WAIT 3'd4  // in a soft wait queue
`define PLS_PH_REBUILD 3'd5  // waiting for a member start or the rebuild's end

// READ-ID COMMANDS
`define PLS_CMD_ISSUE 2'd0
`define PLS_CMD_ABANDON 2'd1
`define PLS_CMD_CLEAR_FAIL 2'd2

// ROW FIELDS
`define PLS_ROW_PHASE 0
`define PLS_ROW_STEP 3
`define PLS_ROW_DIE 5  // member die while a member runs
`define PLS_ROW_CLASS 10
`define PLS_ROW_ENTRY 12
`define PLS_ROW_WALK 17
`define PLS_ROW_READS 22
`define PLS_ROW_SLOT 33
`define PLS_ROW_CORE 36
`define PLS_ROW_HALF 38
`define PLS_ROW_GEN 39
`define PLS_ROW_BEST_WEIGHT 41
`define PLS_ROW_BEST_ENTRY 57
`define PLS_ROW_SOFT 62
`define PLS_ROW_SET 63
`define PLS_ROW_MEMBER 64
`define PLS_ROW_MEMBER_READ 65  // a member ladder was started
`define PLS_ROW_S0_ERASED 66  // sense 0 of the soft read
`define PLS_ROW_S0_ZERO 67
`define PLS_ROW_S0_CRC_OK 68
`define PLS_ROW_MODE 69  // cell mode of the job, kept for its members
`define PLS_ROW_FMT 70  // codeword format of the job, kept for its members
`define PLS_ROW_W 71

`endif

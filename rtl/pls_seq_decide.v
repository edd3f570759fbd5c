// E1 decision of the recovery sequencer: the next state row and the actions of one event.

`include "pls_defs.vh"
`include "pls_seq_row.vh"

module pls_seq_decide (
    // CONFIGURATION
    input wire                    cfg_soft_en,
    input wire                    cfg_rebuild_en,
    input wire [`PLS_ENTRY_W-1:0] cfg_retry_limit,

    // EVENT IN E1
    input wire [              2:0] kind,
    input wire [   `PLS_GEN_W-1:0] gen,
    input wire [ `PLS_SENSE_W-1:0] res_sense,
    input wire                     res_good,
    input wire [  `PLS_SLOT_W-1:0] res_slot,
    input wire                     res_erased,
    input wire                     res_zero,
    input wire                     res_crc_ok,
    input wire                     res_above,
    input wire                     res_erased_2k,
    input wire                     res_above_2k,
    input wire [`PLS_WEIGHT_W-1:0] res_weight,
    input wire [  `PLS_CORE_W-1:0] dd_core,
    input wire                     dd_half,
    input wire                     dd_converged,
    input wire                     rdone_pass,
    input wire [ `PLS_FLIPS_W-1:0] rdone_flips,
    input wire [`PLS_STATUS_W-1:0] rb_status,
    input wire [ `PLS_FLIPS_W-1:0] rb_flips,
    input wire [   `PLS_DIE_W-1:0] new_die,
    input wire [ `PLS_CLASS_W-1:0] new_class,
    input wire                     new_mode,
    input wire                     new_fmt,
    input wire [ `PLS_ENTRY_W-1:0] new_sticky_tlc,
    input wire [ `PLS_ENTRY_W-1:0] new_sticky_qlc,
    input wire [  `PLS_SLOT_W-1:0] grant_slot,
    input wire                     grant_set,
    input wire [   `PLS_ROW_W-1:0] job_cur,

    // READ-ID VIEW
    input wire                  view_outstanding,
    input wire [`PLS_GEN_W-1:0] view_gen,
    input wire                  view_fail,
    input wire                  view_stale,
    input wire                  view_issue_ok,
    input wire [`PLS_GEN_W-1:0] view_issue_gen,

    // NEXT ROW AND ACTIONS
    output reg [   `PLS_ROW_W-1:0] nx_job,
    output reg                     nx_we,
    output reg                     fin_push,
    output reg [`PLS_STATUS_W-1:0] fin_status,
    output reg [  `PLS_STEP_W-1:0] fin_step,
    output reg [ `PLS_FLIPS_W-1:0] fin_flips,
    output reg                     mdone_push,
    output reg [`PLS_STATUS_W-1:0] end_status,
    output reg [ `PLS_FLIPS_W-1:0] end_flips,
    output reg                     read_push,
    output reg                     dec_push,
    output reg                     rel_push,
    output reg                     rel_bypass,
    output reg                     discard,
    output reg                     sticky_write,
    output reg                     no_read_id,
    output reg                     wait_push,
    output reg                     rbreq_push,
    output reg                     grant_alloc,
    output reg                     grant_done,
    output reg                     rid_cmd_valid,
    output reg [              1:0] rid_cmd_op,
    output reg                     result_done,
    output reg                     slot_release,
    output reg [  `PLS_SLOT_W-1:0] slot_release_slot
);

  // BUILD
`ifdef PLS_NO_SOFT
  localparam SOFT_BUILT = 1'b0;
`else
  localparam SOFT_BUILT = 1'b1;
`endif
`ifdef PLS_NO_REBUILD
  localparam REBUILD_BUILT = 1'b0;
`else
  localparam REBUILD_BUILT = 1'b1;
`endif

  localparam [`PLS_SENSE_W-1:0] FIRST_SENSE = 3'd0;
  localparam [`PLS_SENSE_W-1:0] LAST_SENSE = 3'd6;

  // CURRENT ROW
  wire [2:0] cur_phase = job_cur[`PLS_ROW_PHASE+:3];
  wire [`PLS_STEP_W-1:0] cur_step = job_cur[`PLS_ROW_STEP+:`PLS_STEP_W];
  wire [`PLS_ENTRY_W-1:0] cur_entry = job_cur[`PLS_ROW_ENTRY+:`PLS_ENTRY_W];
  wire [`PLS_ENTRY_W-1:0] cur_walk = job_cur[`PLS_ROW_WALK+:`PLS_ENTRY_W];
  wire [`PLS_SLOT_W-1:0] cur_slot = job_cur[`PLS_ROW_SLOT+:`PLS_SLOT_W];
  wire [`PLS_GEN_W-1:0] cur_gen = job_cur[`PLS_ROW_GEN+:`PLS_GEN_W];
  wire [`PLS_WEIGHT_W-1:0] cur_best_weight = job_cur[`PLS_ROW_BEST_WEIGHT+:`PLS_WEIGHT_W];
  wire cur_soft = job_cur[`PLS_ROW_SOFT];
  wire cur_member = job_cur[`PLS_ROW_MEMBER];
  wire cur_member_read = job_cur[`PLS_ROW_MEMBER_READ];
  wire s0_erased = job_cur[`PLS_ROW_S0_ERASED];
  wire s0_zero = job_cur[`PLS_ROW_S0_ZERO];
  wire s0_crc_ok = job_cur[`PLS_ROW_S0_CRC_OK];
  wire cur_mode = job_cur[`PLS_ROW_MODE];
  wire cur_fmt = job_cur[`PLS_ROW_FMT];

  // THRESHOLDS OF THE JOB'S FORMAT
  wire fmt_erased = (cur_fmt == `PLS_FMT_2K) ? res_erased_2k : res_erased;
  wire fmt_above = (cur_fmt == `PLS_FMT_2K) ? res_above_2k : res_above;

  // START ENTRY
  // A new job starts from the sticky table of the mode it was accepted with, and a member from
  // the member die's entry in the table of its parent's mode.
  wire start_mode = (kind == `PLS_EV_NEW) ? new_mode : cur_mode;
  wire [`PLS_ENTRY_W-1:0] new_sticky = start_mode ? new_sticky_qlc : new_sticky_tlc;

  wire read_live = (cur_phase == `PLS_PH_READ) && (cur_gen == gen);
  wire id_live = view_outstanding && (view_gen == gen);
  wire walk_step = (cur_step == `PLS_STEP_STICKY) || (cur_step == `PLS_STEP_RETRY);

  // Steps that end the ladder report through these, and the job or the member ends below.
  reg ladder_end;
  reg start_read;
  reg step_failed;

  always @* begin
    nx_job            = job_cur;
    nx_we             = 1'b0;
    fin_push          = 1'b0;
    fin_status        = `PLS_ST_OK;
    fin_step          = cur_step;
    fin_flips         = {`PLS_FLIPS_W{1'b0}};
    mdone_push        = 1'b0;
    read_push         = 1'b0;
    dec_push          = 1'b0;
    rel_push          = 1'b0;
    rel_bypass        = 1'b0;
    discard           = 1'b0;
    sticky_write      = 1'b0;
    no_read_id        = 1'b0;
    wait_push         = 1'b0;
    rbreq_push        = 1'b0;
    grant_alloc       = 1'b0;
    grant_done        = 1'b0;
    rid_cmd_valid     = 1'b0;
    rid_cmd_op        = `PLS_CMD_ISSUE;
    result_done       = 1'b0;
    slot_release      = 1'b0;
    slot_release_slot = cur_slot;
    ladder_end        = 1'b0;
    end_status        = `PLS_ST_OK;
    end_flips         = {`PLS_FLIPS_W{1'b0}};
    start_read        = 1'b0;
    step_failed       = 1'b0;

    // The eight event kinds fill the selector and every output is set above, so the case needs
    // no default item.
    case (kind)
      `PLS_EV_NEW: begin
        nx_we = 1'b1;
        nx_job = {`PLS_ROW_W{1'b0}};
        nx_job[`PLS_ROW_STEP+:`PLS_STEP_W] = `PLS_STEP_STICKY;
        nx_job[`PLS_ROW_DIE+:`PLS_DIE_W] = new_die;
        nx_job[`PLS_ROW_CLASS+:`PLS_CLASS_W] = new_class;
        nx_job[`PLS_ROW_MODE] = new_mode;
        nx_job[`PLS_ROW_FMT] = new_fmt;
        nx_job[`PLS_ROW_ENTRY+:`PLS_ENTRY_W] = new_sticky;
        nx_job[`PLS_ROW_BEST_WEIGHT+:`PLS_WEIGHT_W] = {`PLS_WEIGHT_W{1'b1}};
        nx_job[`PLS_ROW_BEST_ENTRY+:`PLS_ENTRY_W] = new_sticky;
        start_read = 1'b1;
      end

      // A member ladder starts at the member die with its own sticky entry and keeps the
      // job's class and reads count.
      `PLS_EV_MSTART: begin
        nx_we = 1'b1;
        nx_job[`PLS_ROW_STEP+:`PLS_STEP_W] = `PLS_STEP_STICKY;
        nx_job[`PLS_ROW_DIE+:`PLS_DIE_W] = new_die;
        nx_job[`PLS_ROW_ENTRY+:`PLS_ENTRY_W] = new_sticky;
        nx_job[`PLS_ROW_WALK+:`PLS_ENTRY_W] = {`PLS_ENTRY_W{1'b0}};
        nx_job[`PLS_ROW_BEST_WEIGHT+:`PLS_WEIGHT_W] = {`PLS_WEIGHT_W{1'b1}};
        nx_job[`PLS_ROW_BEST_ENTRY+:`PLS_ENTRY_W] = new_sticky;
        nx_job[`PLS_ROW_SOFT] = 1'b0;
        nx_job[`PLS_ROW_MEMBER] = 1'b1;
        nx_job[`PLS_ROW_MEMBER_READ] = 1'b1;
        start_read = 1'b1;
      end

      `PLS_EV_RBDONE: begin
        nx_we = 1'b1;
        fin_push = 1'b1;
        fin_status = rb_status;
        fin_flips = (rb_status == `PLS_ST_OK) ? rb_flips : {`PLS_FLIPS_W{1'b0}};
        fin_step = cur_member_read ? `PLS_STEP_REBUILD : cur_step;
        nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_IDLE;
      end

      `PLS_EV_GRANT: begin
        nx_we = 1'b1;
        grant_done = 1'b1;
        start_read = 1'b1;
        grant_alloc = view_issue_ok;
        nx_job[`PLS_ROW_SOFT] = 1'b1;
        nx_job[`PLS_ROW_SET] = grant_set;
        nx_job[`PLS_ROW_SLOT+:`PLS_SLOT_W] = grant_slot;
      end

      `PLS_EV_RESULT: begin
        result_done = 1'b1;
        slot_release_slot = res_slot;
        if (!read_live || view_stale) begin
          // Result of a read that has ended or been replaced: its slot goes back once drained.
          slot_release = 1'b1;
        end else if (!res_good) begin
          nx_we = 1'b1;
          slot_release = 1'b1;
          ladder_end = 1'b1;
          end_status = `PLS_ST_READ_ERROR;
          if (id_live) begin
            rid_cmd_valid = 1'b1;
            rid_cmd_op = `PLS_CMD_ABANDON;
          end
        end else if (cur_soft && res_sense == FIRST_SENSE) begin
          // The soft read is decided on sense 6 from what sense 0 gave.
          nx_we = 1'b1;
          nx_job[`PLS_ROW_S0_ERASED] = fmt_erased;
          nx_job[`PLS_ROW_S0_ZERO] = res_zero;
          nx_job[`PLS_ROW_S0_CRC_OK] = res_crc_ok;
        end else if (cur_soft && res_sense != LAST_SENSE) begin
          nx_we = 1'b0;
        end else if (cur_soft) begin
          nx_we = 1'b1;
          if (s0_erased) begin
            slot_release = 1'b1;
            ladder_end   = 1'b1;
            end_status   = `PLS_ST_ERASED;
          end else if (s0_zero && s0_crc_ok) begin
            rel_push = 1'b1;
            rel_bypass = 1'b1;
            nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_RELEASE;
          end else if (s0_zero) begin
            slot_release = 1'b1;
            step_failed  = 1'b1;
          end else begin
            dec_push = 1'b1;
            nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_DECODE;
          end
        end else begin
          nx_we = 1'b1;
          nx_job[`PLS_ROW_SLOT+:`PLS_SLOT_W] = res_slot;
          if (fmt_erased) begin
            slot_release = 1'b1;
            ladder_end   = 1'b1;
            end_status   = `PLS_ST_ERASED;
          end else begin
            if (res_weight < cur_best_weight) begin
              nx_job[`PLS_ROW_BEST_WEIGHT+:`PLS_WEIGHT_W] = res_weight;
              nx_job[`PLS_ROW_BEST_ENTRY+:`PLS_ENTRY_W]   = cur_entry;
            end
            if (res_zero && res_crc_ok) begin
              rel_push = 1'b1;
              rel_bypass = 1'b1;
              nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_RELEASE;
            end else if (res_zero || fmt_above) begin
              slot_release = 1'b1;
              step_failed  = 1'b1;
            end else begin
              dec_push = 1'b1;
              nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_DECODE;
            end
          end
        end
      end

      `PLS_EV_DECODE: begin
        nx_we = 1'b1;
        nx_job[`PLS_ROW_CORE+:`PLS_CORE_W] = dd_core;
        nx_job[`PLS_ROW_HALF] = dd_half;
        if (dd_converged) begin
          rel_push = 1'b1;
          nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_RELEASE;
        end else begin
          discard = 1'b1;
          slot_release = 1'b1;
          step_failed = 1'b1;
        end
      end

      // A member that passes was added to the accumulator by the release checker. A passing
      // bit-flipping result comes here straight from the decode phase, with no decode result.
      `PLS_EV_RELEASE: begin
        nx_we = 1'b1;
        slot_release = 1'b1;
        if (rdone_pass) begin
          ladder_end = 1'b1;
          end_status = `PLS_ST_OK;
          end_flips = rdone_flips;
          sticky_write = 1'b1;
        end else begin
          step_failed = 1'b1;
        end
      end

      // A soft read that times out gives back its slot and set once its packets are drained.
      `PLS_EV_TIMER: begin
        if (view_fail && view_gen == gen) begin
          rid_cmd_valid = 1'b1;
          rid_cmd_op = `PLS_CMD_CLEAR_FAIL;
          // A bad-length result taken just ahead of this event may have ended the read, and
          // then only the failure is cleared.
          if (read_live) begin
            nx_we = 1'b1;
            ladder_end = 1'b1;
            end_status = `PLS_ST_READ_ERROR;
            slot_release = cur_soft;
          end
        end else if (id_live && read_live) begin
          rid_cmd_valid = 1'b1;
          rid_cmd_op = `PLS_CMD_ABANDON;
          nx_we = 1'b1;
          ladder_end = 1'b1;
          end_status = `PLS_ST_READ_ERROR;
          slot_release = cur_soft;
        end
      end
    endcase

    // NEXT LADDER STEP
    if (step_failed) begin
      if (walk_step && cur_walk < cfg_retry_limit) begin
        nx_job[`PLS_ROW_STEP+:`PLS_STEP_W] = `PLS_STEP_RETRY;
        nx_job[`PLS_ROW_ENTRY+:`PLS_ENTRY_W] = cur_entry + 1'b1;
        nx_job[`PLS_ROW_WALK+:`PLS_ENTRY_W] = cur_walk + 1'b1;
        start_read = 1'b1;
      end else if (walk_step && SOFT_BUILT && cfg_soft_en) begin
        nx_job[`PLS_ROW_STEP+:`PLS_STEP_W] = `PLS_STEP_SOFT;
        nx_job[`PLS_ROW_ENTRY+:`PLS_ENTRY_W] = nx_job[`PLS_ROW_BEST_ENTRY+:`PLS_ENTRY_W];
        nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_WAIT;
        wait_push = 1'b1;
      end else if (!cur_member && REBUILD_BUILT && cfg_rebuild_en) begin
        nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_REBUILD;
        rbreq_push = 1'b1;
      end else begin
        ladder_end = 1'b1;
        end_status = `PLS_ST_UNCORRECTABLE;
      end
    end

    // READ ISSUE
    if (start_read) begin
      if (view_issue_ok) begin
        rid_cmd_valid = 1'b1;
        rid_cmd_op = `PLS_CMD_ISSUE;
        read_push = 1'b1;
        nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_READ;
        nx_job[`PLS_ROW_GEN+:`PLS_GEN_W] = view_issue_gen;
        nx_job[`PLS_ROW_READS+:`PLS_READS_W] = nx_job[`PLS_ROW_READS+:`PLS_READS_W] + 1'b1;
      end else begin
        no_read_id = 1'b1;
        ladder_end = 1'b1;
        end_status = `PLS_ST_READ_ERROR;
      end
    end

    // END OF THE LADDER
    // A member reports to the rebuild unit and waits for the next member or the rebuild's end.
    if (ladder_end) begin
      if (nx_job[`PLS_ROW_MEMBER]) begin
        mdone_push = 1'b1;
        nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_REBUILD;
      end else begin
        fin_push = 1'b1;
        fin_status = end_status;
        fin_flips = end_flips;
        fin_step = nx_job[`PLS_ROW_STEP+:`PLS_STEP_W];
        nx_job[`PLS_ROW_PHASE+:3] = `PLS_PH_IDLE;
      end
    end
  end

endmodule

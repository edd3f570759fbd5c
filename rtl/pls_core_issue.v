// Phase-1 schedule sequencer with the pending-column hazard check.

`include "pls_defs.vh"

module pls_core_issue #(
    parameter integer Z          = 256,
    parameter integer APP_COPIES = 4     // read enable and address copies per APP array
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   start,
    input  wire                                   start_fmt,
    input  wire                                   kill,
    input  wire [                `PLS_ITER_W-1:0] max_iter,
    // phase-2 write-back due in the next cycle
    input  wire                                   clear_next_en_a,
    input  wire [           `PLS_BANK_ADDR_W-1:0] clear_next_addr_a,
    input  wire                                   clear_next_en_b,
    input  wire [           `PLS_BANK_ADDR_W-1:0] clear_next_addr_b,
    // channel read, answered two cycles later
    output wire                                   ch_rd_en,
    output wire [           `PLS_BANK_ADDR_W-1:0] ch_rd_addr_a,
    output wire [           `PLS_BANK_ADDR_W-1:0] ch_rd_addr_b,
    output wire                                   hazard_stall,
    // issued pair, one cycle after issue
    output reg                                    s1_valid,
    output reg                                    s1_iter1,
    output reg                                    s1_first,
    output reg                                    s1_last,
    output reg  [                            3:0] s1_layer,
    output reg  [                            4:0] s1_pair,
    output reg  [                            8:0] s1_index,
    output reg                                    s1_valid_a,
    output reg                                    s1_valid_b,
    output reg                                    s1_init_a,
    output reg                                    s1_init_b,
    output reg  [                            7:0] s1_shift_a,
    output reg  [                            7:0] s1_shift_b,
    output reg  [           `PLS_BANK_ADDR_W-1:0] s1_addr_a,
    output reg  [           `PLS_BANK_ADDR_W-1:0] s1_addr_b,
    // APP array reads of the issued pair, one copy per tile group
    output reg  [                 APP_COPIES-1:0] s1_app_rd_en_a,
    output reg  [                 APP_COPIES-1:0] s1_app_rd_en_b,
    output reg  [APP_COPIES*`PLS_BANK_ADDR_W-1:0] s1_app_rd_addr_a,
    output reg  [APP_COPIES*`PLS_BANK_ADDR_W-1:0] s1_app_rd_addr_b
);

  /* verilator lint_off UNUSEDPARAM */  // the table serves every unit, not every entry is used here
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [0:0] Z64 = (Z == 64);
  localparam integer ENTRY_W = 41;
  localparam integer LAST_INDEX_INT = PLS_SCHED_LEN - 1;
  localparam integer LAST_INDEX_2K_INT = PLS_SCHED_LEN_2K - 1;
  localparam integer BEFORE_LAST_INT = PLS_SCHED_LEN - 2;
  localparam integer BEFORE_LAST_2K_INT = PLS_SCHED_LEN_2K - 2;
  localparam [8:0] LAST_INDEX = LAST_INDEX_INT[8:0];
  localparam [8:0] LAST_INDEX_2K = LAST_INDEX_2K_INT[8:0];
  localparam [8:0] BEFORE_LAST = BEFORE_LAST_INT[8:0];
  localparam [8:0] BEFORE_LAST_2K = BEFORE_LAST_2K_INT[8:0];

  // ENTRY FIELDS
  localparam integer F_ADDR_B = 0;
  localparam integer F_ADDR_A = 7;
  localparam integer F_SHIFT_B = 14;
  localparam integer F_SHIFT_A = 22;
  localparam integer F_INIT_B = 30;
  localparam integer F_INIT_A = 31;
  localparam integer F_VALID_B = 32;
  localparam integer F_VALID_A = 33;
  localparam integer F_LAST = 34;
  localparam integer F_FIRST = 35;
  localparam integer F_LAYER = 36;
  localparam integer F_END = 40;
  localparam integer LOOK_W = ENTRY_W - F_SHIFT_B + 16;  // addresses still as columns

  // The two schedules form one table, addressed by the format and the index, so the format
  // adds an address bit and no select after the table. The column-to-address table is applied
  // one stage after the schedule table.
  function automatic [LOOK_W-1:0] sched_look;
    input table_fmt;
    input [8:0] index;
    begin
      if (table_fmt == `PLS_FMT_2K) begin
        sched_look = {
          index == LAST_INDEX_2K,
          pls_sched_layer_2k(index),
          pls_sched_first_pair_2k(index),
          pls_sched_last_pair_2k(index),
          pls_sched_valid_a_2k(index),
          pls_sched_valid_b_2k(index),
          pls_sched_init_a_2k(index),
          pls_sched_init_b_2k(index),
          pls_sched_shift_a_2k(index, Z64),
          pls_sched_shift_b_2k(index, Z64),
          pls_sched_col_a_2k(index),
          pls_sched_col_b_2k(index)
        };
      end else begin
        sched_look = {
          index == LAST_INDEX,
          pls_sched_layer(index),
          pls_sched_first_pair(index),
          pls_sched_last_pair(index),
          pls_sched_valid_a(index),
          pls_sched_valid_b(index),
          pls_sched_init_a(index),
          pls_sched_init_b(index),
          pls_sched_shift_a(index, Z64),
          pls_sched_shift_b(index, Z64),
          pls_sched_col_a(index),
          pls_sched_col_b(index)
        };
      end
    end
  endfunction

  function automatic [ENTRY_W-1:0] look_entry;
    input [LOOK_W-1:0] look;
    begin
      look_entry = {look[LOOK_W-1:16], pls_col_addr(look[15:8]), pls_col_addr(look[7:0])};
    end
  endfunction

  reg                         active_reg;
  reg                         fmt_reg;
  reg  [     `PLS_ITER_W-1:0] iter_reg;
  reg  [                 4:0] pair_reg;

  // SCHEDULE PREFETCH
  reg  [                 8:0] fetch_index_reg;
  reg                         fetch_last_reg;  // fetch index at the last entry
  reg  [                49:0] fetch_copy_reg;  // format and index, one copy per group of fields
  wire [                 8:0] fetch_index_next;
  wire                        fetch_last_next;
  /* verilator lint_off UNUSEDSIGNAL */  // each copy reads its own part of the entry
  wire [          LOOK_W-1:0] look_flags;
  wire [          LOOK_W-1:0] look_shift_a;
  wire [          LOOK_W-1:0] look_shift_b;
  wire [          LOOK_W-1:0] look_col_a;
  wire [          LOOK_W-1:0] look_col_b;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                         look_valid_reg;
  reg  [                 8:0] look_index_reg;
  reg  [          LOOK_W-1:0] look_reg;
  reg                         next_valid_reg;
  reg  [                 8:0] next_index_reg;
  reg  [         ENTRY_W-1:0] next_entry_reg;
  reg                         entry_valid_reg;
  reg  [                 8:0] entry_index_reg;
  reg  [         ENTRY_W-1:0] entry_reg;

  // PENDING COLUMNS PER BANK
  reg  [  `PLS_BANK_COLS-1:0] pending_a_reg;
  reg  [  `PLS_BANK_COLS-1:0] pending_b_reg;
  reg                         hazard_a_reg;
  reg                         hazard_b_reg;

  wire [`PLS_BANK_ADDR_W-1:0] entry_addr_a;
  wire [`PLS_BANK_ADDR_W-1:0] entry_addr_b;
  wire                        entry_valid_a;
  wire                        entry_valid_b;
  wire                        entry_first;
  wire                        entry_end;
  wire                        stall;
  wire                        issue;
  wire                        advance_entry;
  wire                        advance_next;
  wire                        advance_look;
  wire [     `PLS_ITER_W-1:0] iter_limit;
  wire [                 4:0] pair_now;
  wire                        iter1;

  assign entry_addr_a = entry_reg[F_ADDR_A+:`PLS_BANK_ADDR_W];
  assign entry_addr_b = entry_reg[F_ADDR_B+:`PLS_BANK_ADDR_W];
  assign entry_valid_a = entry_reg[F_VALID_A];
  assign entry_valid_b = entry_reg[F_VALID_B];
  assign entry_first = entry_reg[F_FIRST];
  assign entry_end = entry_reg[F_END];

  // HAZARD DECISION
  assign stall = active_reg && entry_valid_reg && (hazard_a_reg || hazard_b_reg);
  assign issue = active_reg && entry_valid_reg && !hazard_a_reg && !hazard_b_reg;
  assign hazard_stall = stall;

  assign advance_entry = issue || !entry_valid_reg;
  assign advance_next = active_reg && (advance_entry || !next_valid_reg);
  assign advance_look = active_reg && (advance_next || !look_valid_reg);

  assign iter_limit = (max_iter == {`PLS_ITER_W{1'b0}}) ? {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1} : max_iter;
  assign pair_now = entry_first ? 5'd0 : pair_reg;
  assign iter1 = iter_reg == {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1};

  // CHANNEL READ
  // The read repeats while the pair is stalled, so the answer always matches the issue cycle.
  assign ch_rd_en = active_reg && entry_valid_reg && iter_reg == {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1}
      && (entry_reg[F_INIT_A] || entry_reg[F_INIT_B]);
  assign ch_rd_addr_a = entry_addr_a;
  assign ch_rd_addr_b = entry_addr_b;

  // SEQUENCE CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      fmt_reg <= `PLS_FMT_4K;
    end else if (start) begin
      fmt_reg <= start_fmt;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      active_reg      <= 1'b0;
      iter_reg        <= {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1};
      pair_reg        <= 5'd0;
      fetch_index_reg <= 9'd0;
      fetch_last_reg  <= 1'b0;
      next_valid_reg  <= 1'b0;
      entry_valid_reg <= 1'b0;
    end else if (start) begin
      active_reg      <= 1'b1;
      iter_reg        <= {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1};
      pair_reg        <= 5'd0;
      fetch_index_reg <= 9'd3;
      fetch_last_reg  <= 1'b0;
      next_valid_reg  <= 1'b1;
      entry_valid_reg <= 1'b1;
    end else begin
      if (advance_look) begin
        fetch_index_reg <= fetch_index_next;
        fetch_last_reg  <= fetch_last_next;
      end

      if (advance_next) begin
        next_valid_reg <= look_valid_reg;
      end

      if (advance_entry) begin
        entry_valid_reg <= next_valid_reg;
      end

      if (issue) begin
        pair_reg <= pair_now + 5'd1;
        if (entry_end) begin
          if (iter_reg == iter_limit) begin
            active_reg <= 1'b0;
          end else begin
            iter_reg <= iter_reg + 1'b1;
          end
        end
      end
    end
  end

  // SCHEDULE TABLE INDEX COPIES
  // The table is read through five kept copies of the format and fetch index, one per group of
  // fields (flags, shifts and columns of each side), because a single index register drove the
  // whole table and the format doubled it. The wrap is taken from a
  // flag set one entry ahead, so the format adds nothing to the index path.
  assign fetch_index_next = fetch_last_reg ? 9'd0 : fetch_index_reg + 9'd1;
  assign fetch_last_next = !fetch_last_reg
      && fetch_index_reg == ((fmt_reg == `PLS_FMT_2K) ? BEFORE_LAST_2K : BEFORE_LAST);
  assign look_flags = sched_look(fetch_copy_reg[49], fetch_copy_reg[40+:9]);
  assign look_shift_a = sched_look(fetch_copy_reg[39], fetch_copy_reg[30+:9]);
  assign look_shift_b = sched_look(fetch_copy_reg[29], fetch_copy_reg[20+:9]);
  assign look_col_a = sched_look(fetch_copy_reg[19], fetch_copy_reg[10+:9]);
  assign look_col_b = sched_look(fetch_copy_reg[9], fetch_copy_reg[0+:9]);

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      fetch_copy_reg <= {5{`PLS_FMT_4K, 9'd0}};
    end else if (start) begin
      fetch_copy_reg <= {5{start_fmt, 9'd3}};
    end else if (advance_look) begin
      fetch_copy_reg <= {5{fmt_reg, fetch_index_next}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      look_valid_reg <= 1'b0;
    end else if (start || advance_look) begin
      look_valid_reg <= 1'b1;
    end
  end

  // The first three entries are constants, so a codeword issues its first pair right after the request.
  always @(posedge clk) begin
    if (start) begin
      look_index_reg  <= 9'd2;
      look_reg        <= sched_look(start_fmt, 9'd2);
      next_index_reg  <= 9'd1;
      next_entry_reg  <= look_entry(sched_look(start_fmt, 9'd1));
      entry_index_reg <= 9'd0;
      entry_reg       <= look_entry(sched_look(start_fmt, 9'd0));
    end else begin
      if (advance_look) begin
        look_index_reg <= fetch_index_reg;
        look_reg <= {
          look_flags[LOOK_W-1:32],
          look_shift_a[31:24],
          look_shift_b[23:16],
          look_col_a[15:8],
          look_col_b[7:0]
        };
      end

      if (advance_next) begin
        next_index_reg <= look_index_reg;
        next_entry_reg <= look_entry(look_reg);
      end

      if (advance_entry) begin
        entry_index_reg <= next_index_reg;
        entry_reg       <= next_entry_reg;
      end
    end
  end

  // PENDING MASK
  // The write-back arrives one cycle ahead and is decoded into a registered clear mask, so that the
  // hazard decision for the next cycle starts from local flops. A copy of the write-back address
  // would be merged with the RAM address register by synthesis and inherit its fan-out.
  function automatic [`PLS_BANK_COLS-1:0] column_bit;
    input [`PLS_BANK_ADDR_W-1:0] address;
    begin
      column_bit = {{(`PLS_BANK_COLS - 1) {1'b0}}, 1'b1} << address;
    end
  endfunction

  reg [`PLS_BANK_COLS-1:0] clear_a_reg;
  reg [`PLS_BANK_COLS-1:0] clear_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_a_reg <= {`PLS_BANK_COLS{1'b0}};
      clear_b_reg <= {`PLS_BANK_COLS{1'b0}};
    end else begin
      clear_a_reg <= clear_next_en_a ? column_bit(clear_next_addr_a) : {`PLS_BANK_COLS{1'b0}};
      clear_b_reg <= clear_next_en_b ? column_bit(clear_next_addr_b) : {`PLS_BANK_COLS{1'b0}};
    end
  end

  wire [`PLS_BANK_COLS-1:0] set_a;
  wire [`PLS_BANK_COLS-1:0] set_b;
  wire [`PLS_BANK_COLS-1:0] kept_a;
  wire [`PLS_BANK_COLS-1:0] kept_b;

  assign set_a  = (issue && entry_valid_a) ? column_bit(entry_addr_a) : {`PLS_BANK_COLS{1'b0}};
  assign set_b  = (issue && entry_valid_b) ? column_bit(entry_addr_b) : {`PLS_BANK_COLS{1'b0}};
  assign kept_a = pending_a_reg & ~clear_a_reg;
  assign kept_b = pending_b_reg & ~clear_b_reg;

  always @(posedge clk) begin
    if (!rst_n || kill || start) begin
      pending_a_reg <= {`PLS_BANK_COLS{1'b0}};
      pending_b_reg <= {`PLS_BANK_COLS{1'b0}};
    end else begin
      pending_a_reg <= kept_a | set_a;
      pending_b_reg <= kept_b | set_b;
    end
  end

  // NEXT HAZARD
  // A column written back in one cycle may be read from the next cycle on. The decision for the
  // next cycle is made for both candidate entries, the one held and the one that follows, and
  // issue only picks between them. A pair that issues now makes its own columns pending.
  function automatic column_pending;
    input [`PLS_BANK_COLS-1:0] mask;
    input [`PLS_BANK_ADDR_W-1:0] address;
    reg [127:0] padded;  // every 7-bit address reads a defined bit
    begin
      padded = {{(128 - `PLS_BANK_COLS) {1'b0}}, mask};
      column_pending = padded[address];
    end
  endfunction

  wire [`PLS_BANK_ADDR_W-1:0] next_addr_a;
  wire [`PLS_BANK_ADDR_W-1:0] next_addr_b;
  wire                        next_valid_a;
  wire                        next_valid_b;
  wire                        hold_pending_a;
  wire                        hold_pending_b;
  wire                        hold_cleared_a;
  wire                        hold_cleared_b;
  wire                        move_kept_a;
  wire                        move_kept_b;
  wire                        move_same_a;
  wire                        move_same_b;
  wire                        move_cleared_a;
  wire                        move_cleared_b;
  wire                        hold_hazard_a;
  wire                        hold_hazard_b;
  wire                        move_hazard_a;
  wire                        move_hazard_b;

  assign next_addr_a = next_entry_reg[F_ADDR_A+:`PLS_BANK_ADDR_W];
  assign next_addr_b = next_entry_reg[F_ADDR_B+:`PLS_BANK_ADDR_W];
  assign next_valid_a = next_entry_reg[F_VALID_A];
  assign next_valid_b = next_entry_reg[F_VALID_B];

  assign hold_pending_a = column_pending(kept_a, entry_addr_a);
  assign hold_pending_b = column_pending(kept_b, entry_addr_b);
  assign hold_cleared_a = clear_next_en_a && clear_next_addr_a == entry_addr_a;
  assign hold_cleared_b = clear_next_en_b && clear_next_addr_b == entry_addr_b;
  assign hold_hazard_a = entry_valid_a && hold_pending_a && !hold_cleared_a;
  assign hold_hazard_b = entry_valid_b && hold_pending_b && !hold_cleared_b;

  assign move_kept_a = column_pending(kept_a, next_addr_a);
  assign move_kept_b = column_pending(kept_b, next_addr_b);
  assign move_same_a = entry_valid_reg && entry_valid_a && entry_addr_a == next_addr_a;
  assign move_same_b = entry_valid_reg && entry_valid_b && entry_addr_b == next_addr_b;
  assign move_cleared_a = clear_next_en_a && clear_next_addr_a == next_addr_a;
  assign move_cleared_b = clear_next_en_b && clear_next_addr_b == next_addr_b;
  assign move_hazard_a = next_valid_a && (move_kept_a || move_same_a) && !move_cleared_a;
  assign move_hazard_b = next_valid_b && (move_kept_b || move_same_b) && !move_cleared_b;

  // The decision is held at zero while idle, because the schedule registers are not reset.
  always @(posedge clk) begin
    if (!rst_n || kill || start || !active_reg) begin
      hazard_a_reg <= 1'b0;
      hazard_b_reg <= 1'b0;
    end else begin
      hazard_a_reg <= advance_entry ? move_hazard_a : hold_hazard_a;
      hazard_b_reg <= advance_entry ? move_hazard_b : hold_hazard_b;
    end
  end

  // ISSUED PAIR
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always @(posedge clk) begin
    s1_iter1   <= iter1;
    s1_first   <= entry_first;
    s1_last    <= entry_reg[F_LAST];
    s1_layer   <= entry_reg[F_LAYER+:4];
    s1_pair    <= pair_now;
    s1_index   <= entry_index_reg;
    s1_valid_a <= entry_valid_a;
    s1_valid_b <= entry_valid_b;
    s1_init_a  <= entry_reg[F_INIT_A];
    s1_init_b  <= entry_reg[F_INIT_B];
    s1_shift_a <= entry_reg[F_SHIFT_A+:8];
    s1_shift_b <= entry_reg[F_SHIFT_B+:8];
    s1_addr_a  <= entry_addr_a;
    s1_addr_b  <= entry_addr_b;
  end

  // APP READ COPIES
  // The APP reads are decided here at issue, in a kept register per tile group, because the
  // first-iteration flag and the address registers above drove every APP tile. A pair whose
  // column starts from the channel in the first iteration reads nothing.
  wire app_rd_a;
  wire app_rd_b;

  assign app_rd_a = issue && entry_valid_a && !(iter1 && entry_reg[F_INIT_A]);
  assign app_rd_b = issue && entry_valid_b && !(iter1 && entry_reg[F_INIT_B]);

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      s1_app_rd_en_a <= {APP_COPIES{1'b0}};
      s1_app_rd_en_b <= {APP_COPIES{1'b0}};
    end else begin
      s1_app_rd_en_a <= {APP_COPIES{app_rd_a}};
      s1_app_rd_en_b <= {APP_COPIES{app_rd_b}};
    end
  end

  (* keep *)
  always @(posedge clk) begin
    s1_app_rd_addr_a <= {APP_COPIES{entry_addr_a}};
    s1_app_rd_addr_b <= {APP_COPIES{entry_addr_b}};
  end

endmodule

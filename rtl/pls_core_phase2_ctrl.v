// Phase-2 schedule and control pipeline from the finished layer to the write-back.

`include "pls_defs.vh"

module pls_core_phase2_ctrl #(
    parameter integer Z = 256
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        accept,
    input  wire                        accept_fmt,
    input  wire                        kill,
    input  wire                        running,
    // finished layer of phase 1
    input  wire                        d_load,
    // issue of a pair, and of the pair in the next cycle
    output wire                        issue,
    output wire                        issue_next,
    output wire                        load,              // the layer is taken with its first pair
    output wire                        issue_first,
    output wire [                 4:0] issue_pair,
    // stored messages at stage A
    output wire                        a_valid_a,
    output wire                        a_valid_b,
    // edge signs and restoring rotation at stage B
    input  wire                        parity_zero,
    output wire                        sign_wr_en_a,
    output wire                        sign_wr_en_b,
    output wire [                 8:0] sign_wr_index,
    output wire [                 7:0] b_shift_a,
    output wire [                 7:0] b_shift_b,
    // layer decision at stage C
    output wire                        pair_valid,
    output wire                        pair_last,
    output wire                        pair_iter_end,
    output wire                        pair_parity_zero,
    // write-back, announced one cycle ahead at stage C and done at stage D
    output wire                        wr_next_a,
    output wire                        wr_next_b,
    output wire [`PLS_BANK_ADDR_W-1:0] wr_next_addr_a,
    output wire [`PLS_BANK_ADDR_W-1:0] wr_next_addr_b,
    output wire                        wr_en_a,
    output wire                        wr_en_b,
    output wire [`PLS_BANK_ADDR_W-1:0] wr_addr_a,
    output wire [`PLS_BANK_ADDR_W-1:0] wr_addr_b
);

  /* verilator lint_off UNUSEDPARAM */  // the table serves every unit, not every entry is used here
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [0:0] Z64 = (Z == 64);
  localparam integer BA = `PLS_BANK_ADDR_W;
  localparam integer LAST_LAYER_INT = `PLS_LAYERS - 1;
  localparam integer LAST_LAYER_2K_INT = `PLS_LAYERS_2K - 1;
  localparam integer BEFORE_LAST_INT = PLS_SCHED_LEN - 2;
  localparam integer BEFORE_LAST_2K_INT = PLS_SCHED_LEN_2K - 2;
  localparam [3:0] LAST_LAYER = LAST_LAYER_INT[3:0];
  localparam [3:0] LAST_LAYER_2K = LAST_LAYER_2K_INT[3:0];
  localparam [8:0] BEFORE_LAST = BEFORE_LAST_INT[8:0];
  localparam [8:0] BEFORE_LAST_2K = BEFORE_LAST_2K_INT[8:0];

  // FINISHED LAYERS WAITING FOR PHASE 2
  reg  d_valid_reg;
  wire p2_issue;
  wire p2_load;
  wire d_valid_next;

  assign d_valid_next = !kill && (d_load || (d_valid_reg && !p2_load));

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= d_valid_next;
    end
  end

  // PHASE 2 SEQUENCE
  localparam integer P2_ENTRY_W = 34;
  localparam integer P2_ADDR_B = 0;
  localparam integer P2_ADDR_A = 7;
  localparam integer P2_SHIFT_B = 14;
  localparam integer P2_SHIFT_A = 22;
  localparam integer P2_VALID_B = 30;
  localparam integer P2_VALID_A = 31;
  localparam integer P2_LAST = 32;
  localparam integer P2_LAST_LAYER = 33;

  localparam integer P2_LOOK_W = P2_ENTRY_W - 2 * BA + 16;  // addresses still as columns

  // One table for both schedules, addressed by the format and the index. The column-to-address
  // table is applied one stage after the schedule table.
  function automatic [P2_LOOK_W-1:0] p2_look;
    input table_fmt;
    input [8:0] index;
    begin
      if (table_fmt == `PLS_FMT_2K) begin
        p2_look = {
          pls_sched_layer_2k(index) == LAST_LAYER_2K,
          pls_sched_last_pair_2k(index),
          pls_sched_valid_a_2k(index),
          pls_sched_valid_b_2k(index),
          pls_sched_shift_a_2k(index, Z64),
          pls_sched_shift_b_2k(index, Z64),
          pls_sched_col_a_2k(index),
          pls_sched_col_b_2k(index)
        };
      end else begin
        p2_look = {
          pls_sched_layer(index) == LAST_LAYER,
          pls_sched_last_pair(index),
          pls_sched_valid_a(index),
          pls_sched_valid_b(index),
          pls_sched_shift_a(index, Z64),
          pls_sched_shift_b(index, Z64),
          pls_sched_col_a(index),
          pls_sched_col_b(index)
        };
      end
    end
  endfunction

  function automatic [P2_ENTRY_W-1:0] p2_look_entry;
    input [P2_LOOK_W-1:0] look;
    begin
      p2_look_entry = {look[P2_LOOK_W-1:16], pls_col_addr(look[15:8]), pls_col_addr(look[7:0])};
    end
  endfunction

  function automatic [P2_ENTRY_W-1:0] p2_entry;
    input table_fmt;
    input [8:0] index;
    begin
      p2_entry = p2_look_entry(p2_look(table_fmt, index));
    end
  endfunction

  // The entry of the issuing pair and the next one are held in registers, the columns of the
  // one after them too, and the table is read three entries ahead, so that no table lookup lies
  // on the issue path and the two tables sit in separate stages.
  reg                   fmt_reg;
  reg  [           8:0] p2_index_reg;
  reg  [           8:0] p2_fetch_index_reg;  // three entries after p2_index_reg
  reg                   p2_fetch_last_reg;  // fetch index at the last entry
  reg  [           4:0] p2_pair_reg;
  reg                   p2_in_layer_reg;
  reg  [P2_ENTRY_W-1:0] p2_now_reg;
  reg  [P2_ENTRY_W-1:0] p2_ahead_reg;
  reg  [ P2_LOOK_W-1:0] p2_look_reg;
  reg  [          49:0] p2_fetch_copy_reg;  // format and index, one copy per group of fields
  /* verilator lint_off UNUSEDSIGNAL */  // each copy reads its own part of the entry
  wire [ P2_LOOK_W-1:0] p2_look_flags;
  wire [ P2_LOOK_W-1:0] p2_look_shift_a;
  wire [ P2_LOOK_W-1:0] p2_look_shift_b;
  wire [ P2_LOOK_W-1:0] p2_look_col_a;
  wire [ P2_LOOK_W-1:0] p2_look_col_b;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [P2_ENTRY_W-1:0] p2_now;
  wire                  p2_now_end;
  wire [           8:0] p2_fetch_index_next;
  wire                  p2_fetch_last_next;
  wire                  load_fmt;
  wire                  p2_in_layer_next;

  assign p2_now = p2_now_reg;
  assign p2_now_end = p2_now[P2_LAST_LAYER] && p2_now[P2_LAST];
  assign p2_issue = running && (p2_in_layer_reg || d_valid_reg);
  assign p2_load = p2_issue && !p2_in_layer_reg;
  assign p2_in_layer_next = !accept && !kill && (p2_issue ? !p2_now[P2_LAST] : p2_in_layer_reg);

  // FORMAT OF THE DECODE
  // A kill reloads the start entries in the format held, so the prefetched entries stay those
  // of the index. Reset loads the 4 KiB entries of the reset format, because in a reset of one
  // cycle fmt_reg still holds its power-up value.
  assign load_fmt = !rst_n ? `PLS_FMT_4K : (accept ? accept_fmt : fmt_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      fmt_reg <= `PLS_FMT_4K;
    end else if (accept) begin
      fmt_reg <= accept_fmt;
    end
  end

  // The index wraps after the entry that ends the last layer, and the fetch index on a flag set
  // one entry ahead, so the format adds nothing to either index path.
  assign p2_fetch_index_next = p2_fetch_last_reg ? 9'd0 : p2_fetch_index_reg + 9'd1;
  assign p2_fetch_last_next = !p2_fetch_last_reg
      && p2_fetch_index_reg == ((fmt_reg == `PLS_FMT_2K) ? BEFORE_LAST_2K : BEFORE_LAST);

  always @(posedge clk) begin
    if (!rst_n || accept || kill) begin
      p2_index_reg       <= 9'd0;
      p2_fetch_index_reg <= 9'd3;
      p2_fetch_last_reg  <= 1'b0;
      p2_pair_reg        <= 5'd0;
      p2_now_reg         <= p2_entry(load_fmt, 9'd0);
      p2_ahead_reg       <= p2_entry(load_fmt, 9'd1);
      p2_look_reg        <= p2_look(load_fmt, 9'd2);
    end else if (p2_issue) begin
      p2_index_reg <= p2_now_end ? 9'd0 : p2_index_reg + 9'd1;
      p2_fetch_index_reg <= p2_fetch_index_next;
      p2_fetch_last_reg <= p2_fetch_last_next;
      p2_pair_reg <= p2_now[P2_LAST] ? 5'd0 : p2_pair_reg + 5'd1;
      p2_now_reg <= p2_ahead_reg;
      p2_ahead_reg <= p2_look_entry(p2_look_reg);
      p2_look_reg <= {
        p2_look_flags[P2_LOOK_W-1:32],
        p2_look_shift_a[31:24],
        p2_look_shift_b[23:16],
        p2_look_col_a[15:8],
        p2_look_col_b[7:0]
      };
    end
  end

  // The table is read through five kept copies of the format and fetch index, one per group of
  // fields (flags, shifts and columns of each side), because a single index register drove the
  // whole table and the format doubled it.
  assign p2_look_flags   = p2_look(p2_fetch_copy_reg[49], p2_fetch_copy_reg[40+:9]);
  assign p2_look_shift_a = p2_look(p2_fetch_copy_reg[39], p2_fetch_copy_reg[30+:9]);
  assign p2_look_shift_b = p2_look(p2_fetch_copy_reg[29], p2_fetch_copy_reg[20+:9]);
  assign p2_look_col_a   = p2_look(p2_fetch_copy_reg[19], p2_fetch_copy_reg[10+:9]);
  assign p2_look_col_b   = p2_look(p2_fetch_copy_reg[9], p2_fetch_copy_reg[0+:9]);

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || accept || kill) begin
      p2_fetch_copy_reg <= {5{load_fmt, 9'd3}};
    end else if (p2_issue) begin
      p2_fetch_copy_reg <= {5{fmt_reg, p2_fetch_index_next}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_in_layer_reg <= 1'b0;
    end else begin
      p2_in_layer_reg <= p2_in_layer_next;
    end
  end

  assign issue = p2_issue;
  assign issue_next = (accept || (running && !kill)) && (p2_in_layer_next || d_valid_next);
  assign load = p2_load;
  assign issue_first = !p2_in_layer_reg;
  assign issue_pair = p2_pair_reg;

  // PHASE 2 CONTROL PIPELINE
  reg          p2a_valid_reg;
  reg          p2a_last_reg;
  reg          p2a_iter_end_reg;
  reg          p2a_valid_a_reg;
  reg          p2a_valid_b_reg;
  reg [   8:0] p2a_index_reg;
  reg [   7:0] p2a_shift_a_reg;
  reg [   7:0] p2a_shift_b_reg;
  reg [BA-1:0] p2a_addr_a_reg;
  reg [BA-1:0] p2a_addr_b_reg;

  reg          p2b_valid_reg;
  reg          p2b_last_reg;
  reg          p2b_iter_end_reg;
  reg          p2b_parity_zero_reg;
  reg          p2b_valid_a_reg;
  reg          p2b_valid_b_reg;
  reg [   8:0] p2b_index_reg;
  reg [   7:0] p2b_shift_a_reg;
  reg [   7:0] p2b_shift_b_reg;
  reg [BA-1:0] p2b_addr_a_reg;
  reg [BA-1:0] p2b_addr_b_reg;

  reg          p2c_valid_reg;
  reg          p2c_last_reg;
  reg          p2c_iter_end_reg;
  reg          p2c_parity_zero_reg;
  reg          p2c_valid_a_reg;
  reg          p2c_valid_b_reg;
  reg [BA-1:0] p2c_addr_a_reg;
  reg [BA-1:0] p2c_addr_b_reg;

  reg          p2d_valid_reg;
  reg          p2d_valid_a_reg;
  reg          p2d_valid_b_reg;
  reg [BA-1:0] p2d_addr_a_reg;
  reg [BA-1:0] p2d_addr_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2a_valid_reg <= 1'b0;
      p2b_valid_reg <= 1'b0;
      p2c_valid_reg <= 1'b0;
      p2d_valid_reg <= 1'b0;
    end else begin
      // The pair that decided the stop still writes back, and every later pair is dropped.
      p2a_valid_reg <= p2_issue && !kill;
      p2b_valid_reg <= p2a_valid_reg && !kill;
      p2c_valid_reg <= p2b_valid_reg && !kill;
      p2d_valid_reg <= p2c_valid_reg;
    end
  end

  always @(posedge clk) begin
    p2a_last_reg        <= p2_now[P2_LAST];
    p2a_iter_end_reg    <= p2_now_end;
    p2a_valid_a_reg     <= p2_now[P2_VALID_A];
    p2a_valid_b_reg     <= p2_now[P2_VALID_B];
    p2a_index_reg       <= p2_index_reg;
    p2a_shift_a_reg     <= p2_now[P2_SHIFT_A+:8];
    p2a_shift_b_reg     <= p2_now[P2_SHIFT_B+:8];
    p2a_addr_a_reg      <= p2_now[P2_ADDR_A+:BA];
    p2a_addr_b_reg      <= p2_now[P2_ADDR_B+:BA];

    p2b_last_reg        <= p2a_last_reg;
    p2b_iter_end_reg    <= p2a_iter_end_reg;
    p2b_parity_zero_reg <= parity_zero;
    p2b_valid_a_reg     <= p2a_valid_a_reg;
    p2b_valid_b_reg     <= p2a_valid_b_reg;
    p2b_index_reg       <= p2a_index_reg;
    p2b_shift_a_reg     <= p2a_shift_a_reg;
    p2b_shift_b_reg     <= p2a_shift_b_reg;
    p2b_addr_a_reg      <= p2a_addr_a_reg;
    p2b_addr_b_reg      <= p2a_addr_b_reg;

    p2c_last_reg        <= p2b_last_reg;
    p2c_iter_end_reg    <= p2b_iter_end_reg;
    p2c_parity_zero_reg <= p2b_parity_zero_reg;
    p2c_valid_a_reg     <= p2b_valid_a_reg;
    p2c_valid_b_reg     <= p2b_valid_b_reg;
    p2c_addr_a_reg      <= p2b_addr_a_reg;
    p2c_addr_b_reg      <= p2b_addr_b_reg;

    p2d_valid_a_reg     <= p2c_valid_a_reg;
    p2d_valid_b_reg     <= p2c_valid_b_reg;
    p2d_addr_a_reg      <= p2c_addr_a_reg;
    p2d_addr_b_reg      <= p2c_addr_b_reg;
  end

  // STAGE OUTPUTS
  // The issue sequencer and the APP arrays get each write-back one cycle early.
  assign a_valid_a        = p2a_valid_reg && p2a_valid_a_reg;
  assign a_valid_b        = p2a_valid_reg && p2a_valid_b_reg;
  assign sign_wr_en_a     = p2b_valid_reg && p2b_valid_a_reg;
  assign sign_wr_en_b     = p2b_valid_reg && p2b_valid_b_reg;
  assign sign_wr_index    = p2b_index_reg;
  assign b_shift_a        = p2b_shift_a_reg;
  assign b_shift_b        = p2b_shift_b_reg;
  assign pair_valid       = p2c_valid_reg;
  assign pair_last        = p2c_last_reg;
  assign pair_iter_end    = p2c_iter_end_reg;
  assign pair_parity_zero = p2c_parity_zero_reg;
  assign wr_next_a        = p2c_valid_reg && p2c_valid_a_reg;
  assign wr_next_b        = p2c_valid_reg && p2c_valid_b_reg;
  assign wr_next_addr_a   = p2c_addr_a_reg;
  assign wr_next_addr_b   = p2c_addr_b_reg;
  assign wr_en_a          = rst_n && p2d_valid_reg && p2d_valid_a_reg;
  assign wr_en_b          = rst_n && p2d_valid_reg && p2d_valid_b_reg;
  assign wr_addr_a        = p2d_addr_a_reg;
  assign wr_addr_b        = p2d_addr_b_reg;

endmodule

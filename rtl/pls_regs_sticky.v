// Sticky retry entries per die, one table for TLC jobs and one for QLC jobs.

`include "pls_defs.vh"

module pls_regs_sticky (
    input wire clk,
    input wire rst_n,

    // FIRMWARE WRITE
    input wire                    fw_wr_en,
    input wire                    fw_wr_mode,
    input wire [  `PLS_DIE_W-1:0] fw_wr_die,
    input wire [`PLS_ENTRY_W-1:0] fw_wr_entry,

    // SEQUENCER WRITE
    input wire                    hw_wr_en,
    input wire                    hw_wr_mode,
    input wire [  `PLS_DIE_W-1:0] hw_wr_die,
    input wire [`PLS_ENTRY_W-1:0] hw_wr_entry,

    // TABLES
    output wire [`PLS_DIES*`PLS_ENTRY_W-1:0] tlc_table_stored,
    output wire [`PLS_DIES*`PLS_ENTRY_W-1:0] qlc_table_stored,
    output wire [`PLS_DIES*`PLS_ENTRY_W-1:0] tlc_table_written,
    output wire [`PLS_DIES*`PLS_ENTRY_W-1:0] qlc_table_written
);

  localparam integer TABLE_W = `PLS_DIES * `PLS_ENTRY_W;
  localparam integer MODES = 2;

  // Tables by mode, TLC first
  wire [MODES*TABLE_W-1:0] stored;
  wire [MODES*TABLE_W-1:0] written;

  genvar mode;
  generate
    for (mode = 0; mode < MODES; mode = mode + 1) begin : g_table
      localparam [0:0] MODE = mode;

      wire               fw_write = fw_wr_en && (fw_wr_mode == MODE);
      wire               hw_write = hw_wr_en && (hw_wr_mode == MODE);
      reg  [TABLE_W-1:0] table_reg;
      reg  [TABLE_W-1:0] table_written;

      // The sequencer's write comes last, so it wins a firmware write of the same die in its own
      // table. A firmware write to the other table in that cycle still takes effect.
      always @(posedge clk) begin
        if (!rst_n) begin
          table_reg <= {TABLE_W{1'b0}};
        end else begin
          if (fw_write) begin
            table_reg[fw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] <= fw_wr_entry;
          end
          if (hw_write) begin
            table_reg[hw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] <= hw_wr_entry;
          end
        end
      end

      // The sequencer samples the start entry in the cycle of its event, so a firmware write
      // shows in the cycle in which it takes effect.
      always @(*) begin
        table_written = table_reg;
        if (fw_write) begin
          table_written[fw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] = fw_wr_entry;
        end
      end

      assign stored[mode*TABLE_W+:TABLE_W]  = table_reg;
      assign written[mode*TABLE_W+:TABLE_W] = table_written;
    end
  endgenerate

  assign tlc_table_stored  = stored[`PLS_MODE_TLC*TABLE_W+:TABLE_W];
  assign qlc_table_stored  = stored[`PLS_MODE_QLC*TABLE_W+:TABLE_W];
  assign tlc_table_written = written[`PLS_MODE_TLC*TABLE_W+:TABLE_W];
  assign qlc_table_written = written[`PLS_MODE_QLC*TABLE_W+:TABLE_W];

endmodule
